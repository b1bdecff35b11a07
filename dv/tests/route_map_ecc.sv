// Uncorrectable allocator map words of a route pool: every superblock holding live arrays
// gets a double-bit error; route churn keeps completing with no OUT_OF_MEMORY and right
// answers, frees into those superblocks change nothing, the error is logged with RAM id
// 27 + pool, FREE_WORDS no longer counts a superblock once it is out of use, and
// ROUTE_RECLAIM makes FREE_WORDS exact again.
package route_map_ecc_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_route_tb_pkg::*;

  class route_map_ecc_test extends ilx_route_ecc_test;
    int unsigned pool;
    int unsigned held_at_flip[int unsigned];  // words of live arrays per bad superblock
    live_block_t flipped_blocks[$];  // live arrays of the pool at the flip
    logic [VRF_W-1:0] vrfs[$];
    localparam int unsigned CMD_LIMIT = 40_000;  // cycles a command may take here

    function new(string name, int unsigned pool);
      super.new(name);
      this.pool = pool;
      max_cycles = 2_000_000;
      vrfs = '{0, 1};
    endfunction

    // One command of the churn mix (new route, next-hop change, delete), waited for within
    // CMD_LIMIT cycles.
    task churn(int unsigned n);
      for (int i = 0; i < n && !tb_stop_request; i++) begin
        int unsigned r = tb_rand(0, 99);
        bit af = tb_chance(30);
        logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
        int unsigned lens[$];
        logic [63:0] prefixes[$];
        logic [NH_W-1:0] hops[$];
        ilx_cmd c;
        longint unsigned start;
        if (r >= 50) env.model.routes_of(vrf, af, lens, prefixes, hops);
        if (r < 50 || lens.size() == 0) begin
          int unsigned len = pick_len(af);
          logic [63:0] p = pick_prefix(af, len);
          env.keys.gen.add_target(vrf, af, len, p);
          c = env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
        end else begin
          int unsigned k = tb_rand(0, lens.size() - 1);
          if (r < 65) c = env.host.insert(vrf, af, lens[k], prefixes[k], hops[k] ^ 20'h3);
          else c = env.host.delete(vrf, af, lens[k], prefixes[k]);
          env.keys.gen.push_under(vrf, af, lens[k], prefixes[k], 2);
        end
        start = tb_cycle;
        while (!c.done && tb_cycle - start < CMD_LIMIT) @(posedge env.vif.clk);
        if (!c.done) begin
          tb_error($sformatf("%s: no completion within %0d cycles", c.describe(), CMD_LIMIT));
          tb_stop_request = 1;
        end else note_time(c);
      end
    endtask

    bit out_of_use[int unsigned];  // bad superblocks an access has read (named in the log)

    // Scratch words of the pool in superblock s.
    function int unsigned scratch_in(int unsigned s);
      int unsigned base, size, n;
      base = (pool == POOL_RESULT) ? TB_RESULT_DEPTH - 32 : TB_NODE_DEPTH - 64;
      size = (pool == POOL_RESULT) ? 32 : 64;
      n = 0;
      for (int unsigned w = s * SUPERBLOCK; w < (s + 1) * SUPERBLOCK; w++)
      if (w >= base && w < base + size) n++;
      return n;
    endfunction

    // FREE_WORDS while superblocks are out of use: a superblock out of use counts no free
    // word, whatever was freed into it since; the others are exact.
    task expect_held_free_words(string where);
      live_block_t blocks[$];
      int unsigned held[NUM_LPM_POOLS];
      int unsigned live_in_bad = 0;
      int unsigned live_in_out = 0;
      int unsigned at_flip = 0;
      int unsigned out_words = 0;
      env.quiesce();
      live_blocks(blocks);
      foreach (blocks[i])
        if (blocks[i].pool == pool && held_at_flip.exists(blocks[i].base / SUPERBLOCK)) begin
          bit was_there = 0;
          foreach (flipped_blocks[k])
          if (flipped_blocks[k].base == blocks[i].base && flipped_blocks[k].words == blocks[i].words)
            was_there = 1;
          if (!was_there)
            tb_error($sformatf(
                     "%s: pool %0d block %0d (%0d words) allocated in superblock %0d, whose map word is unreadable",
                     where,
                     pool,
                     blocks[i].base,
                     blocks[i].words,
                     blocks[i].base / SUPERBLOCK
                     ));
          live_in_bad += blocks[i].words;
          if (out_of_use.exists(blocks[i].base / SUPERBLOCK)) live_in_out += blocks[i].words;
        end
      foreach (held_at_flip[s]) at_flip += held_at_flip[s];
      foreach (out_of_use[s]) out_words += SUPERBLOCK - scratch_in(s);
      foreach (held[p]) held[p] = 0;
      held[pool] = out_words - live_in_out;
      tb_info($sformatf(
              "%s: %0d words in bad superblocks at the flip, %0d still live; %0d superblocks out of use",
              where,
              at_flip,
              live_in_bad,
              out_of_use.num()
              ));
      expect_route_free(held, where);
    endtask

    virtual task run();
      live_block_t blocks[$];
      string ram;
      logic [31:0] u0, u1, u2;
      int unsigned ids[$], addrs[$];
      env.keys.gen.vrfs = vrfs;
      env.keys.gap_pct  = 60;
      load_table(150, 60, vrfs);
      env.check_free_words("loaded");
      // Double-bit errors in the map word of every superblock of the pool that holds arrays.
      ram = map_ram(pool);
      env.quiesce();
      live_blocks(blocks);
      foreach (blocks[i])
        if (blocks[i].pool == pool) begin
          int unsigned s = blocks[i].base / SUPERBLOCK;
          if (!held_at_flip.exists(s)) held_at_flip[s] = 0;
          held_at_flip[s] += blocks[i].words;
          flipped_blocks.push_back(blocks[i]);
        end
      if (held_at_flip.num() == 0) tb_error($sformatf("no live array in pool %0d", pool));
      env.apb.rd(REG_ECC_UNCORR_COUNT, u0);
      foreach (held_at_flip[s]) begin
        tb_info($sformatf(
                "pool %0d superblock %0d (%0d words held): map word made uncorrectable",
                pool,
                s,
                held_at_flip[s]
                ));
        flip2(ram, s, 3, 70);
        ids.push_back(RAM_ID_MAP0 + pool);
        addrs.push_back(s);
      end
      // Churn under saturating lookups with gaps: allocations go elsewhere, nothing hangs.
      env.keys.gap_pct = 20;
      churn(80);
      env.apb.rd(REG_ECC_UNCORR_COUNT, u1);
      if (u1 <= u0) tb_error("ECC_UNCORR_COUNT did not move after the map words went bad");
      expect_ue_records(ids, addrs, -1, "allocator map words");
      foreach (last_ue[i])
        if (last_ue[i].ram_id == RAM_ID_MAP0 + pool) out_of_use[last_ue[i].addr] = 1;
      expect_held_free_words("out-of-use superblocks");
      out_of_use.delete();
      // ROUTE_RECLAIM rebuilds the maps: FREE_WORDS exact, every superblock in use again.
      reclaim_checked("reclaim after map errors");
      env.apb.rd(REG_ECC_UNCORR_COUNT, u1);
      churn(60);
      env.check_free_words("churn after the reclaim");
      env.apb.rd(REG_ECC_UNCORR_COUNT, u2);
      if (u2 != u1)
        tb_error($sformatf(
                 "ECC_UNCORR_COUNT moved (%0d -> %0d) after the reclaim rewrote the maps", u1, u2));
      report_cmd_times("_map_ecc", 0);
    endtask
  endclass

  route_map_ecc_test route_map_ecc_inst = new("route_map_ecc", 3);
  route_map_ecc_test route_map_ecc_result_inst = new("route_map_ecc_result", POOL_RESULT);
endpackage
