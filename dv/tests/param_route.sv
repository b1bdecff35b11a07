// Route tests at the corners of the build parameters: VRFs at the top of VRF_COUNT, routes
// through every level of both families, and node banks filled to OUT_OF_MEMORY. Bank depths
// come only from route_pool_depth().
package param_route_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_route_tb_pkg::*;

  virtual class param_route_test extends ilx_route_ecc_test;
    bit occupied[NUM_LPM_POOLS][int unsigned];  // words in use, from the shadow of the tables

    function new(string name);
      super.new(name);
    endfunction

    // PARAM_* as built, and every pool as after init.
    task check_build();
      env.check_param_regs();
      env.check_free_words("after init");
    endtask

    // Words in use per route pool: every array the live tries reach, and the scratch block
    // at the top of each bank. Every array must lie inside its bank.
    function void map_occupied();
      live_block_t blocks[$];
      foreach (occupied[p]) occupied[p].delete();
      live_blocks(blocks);
      foreach (blocks[i]) begin
        if (blocks[i].base + blocks[i].words > route_pool_depth(blocks[i].pool))
          tb_error($sformatf(
                   "pool %0d: array at %0d (%0d words) past the bank's %0d words",
                   blocks[i].pool,
                   blocks[i].base,
                   blocks[i].words,
                   route_pool_depth(
                       blocks[i].pool
                   )
                   ));
        for (int unsigned w = 0; w < blocks[i].words; w++) begin
          if (occupied[blocks[i].pool].exists(blocks[i].base + w))
            tb_error($sformatf(
                     "pool %0d word %0d reached by two live arrays", blocks[i].pool, blocks[i].base + w
                     ));
          occupied[blocks[i].pool][blocks[i].base+w] = 1;
        end
      end
      for (int p = 0; p < NUM_LPM_POOLS; p++)
      for (int unsigned a = route_scratch_base(p); a < route_pool_depth(p); a++) occupied[p][a] = 1;
    endfunction

    // A free block of `size` words aligned to its size (buddy blocks).
    function bit has_free_block(int unsigned pool, int unsigned size);
      for (int unsigned b = 0; b + size <= route_pool_depth(pool); b += size) begin
        bit free = 1;
        for (int unsigned w = 0; w < size && free; w++) if (occupied[pool].exists(b + w)) free = 0;
        if (free) return 1;
      end
      return 0;
    endfunction

    // Arrays an insert of a new route builds before its visible write (copy-on-write: the
    // live arrays stay in place), from the layout of the model's table: the grown child array
    // of the deepest existing node and a 1-word array per new node below it, or the grown
    // result array when the route's node exists.
    function void insert_needs(logic [VRF_W-1:0] vrf, bit af, int unsigned len,
                               logic [63:0] prefix, ref int unsigned pools[$],
                               ref int unsigned sizes[$]);
      ilx_table_layout lay = new();
      logic [12:0] t = ilx_ref_route::tkey(vrf, af);
      int unsigned level = (len + STRIDE - 1) / STRIDE - 1;
      int first_new = -1;
      pools.delete();
      sizes.delete();
      if (env.model.live.exists(t))
        foreach (env.model.live[t].nh[k]) lay.add(vrf, af, int'(k[70:64]), k[63:0]);
      for (int l = 0; l <= int'(level); l++)
      if (!lay.node_prefixes.exists(ilx_table_layout::node_key(vrf, af, l, prefix))) begin
        first_new = l;
        break;
      end
      if (first_new < 0) begin
        int unsigned m = lay.node_prefixes[ilx_table_layout::node_key(vrf, af, level, prefix)];
        pools.push_back(POOL_RESULT);
        sizes.push_back(pow2_ceil((m + 1 + LANES - 1) / LANES));
        return;
      end
      pools.push_back(first_new);
      if (first_new == 0) sizes.push_back(1);
      else
        sizes.push_back(pow2_ceil(
                        lay.node_children[ilx_table_layout::node_key(vrf, af, first_new - 1, prefix)] + 1
                        ));
      for (int l = first_new + 1; l <= int'(level); l++) begin
        pools.push_back(l);
        sizes.push_back(1);
      end
      pools.push_back(POOL_RESULT);
      sizes.push_back(1);
    endfunction

    // Insert at a quiescent point. OUT_OF_MEMORY must leave every pool as it was and is
    // right only when an array the insert needs has no free aligned block in its bank; an
    // insert that succeeds must have had room for all of them.
    task try_insert(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                    logic [NH_W-1:0] nh, output ilx_cmd c);
      int unsigned fw_before[NUM_POOLS];
      int unsigned pools[$];
      int unsigned sizes[$];
      string needs = "";
      bit short = 0;
      quiet_free_words(fw_before);
      map_occupied();
      insert_needs(vrf, af, len, prefix, pools, sizes);
      foreach (pools[i]) begin
        needs = {needs, $sformatf(" %0d in pool %0d", sizes[i], pools[i])};
        if (!has_free_block(pools[i], sizes[i])) begin
          needs = {needs, " (no room)"};
          short = 1;
        end
      end
      c = env.host.insert(vrf, af, len, prefix, nh);
      c.allow_oom = 1;
      env.keys.gen.add_target(vrf, af, len, prefix);
      env.host.wait_done(c);
      note_time(c);
      if (c.status == ST_OUT_OF_MEMORY) begin
        tb_info($sformatf("%s: OUT_OF_MEMORY; needs%s", c.describe(), needs));
        if (!short)
          tb_error($sformatf(
                   "%s: OUT_OF_MEMORY while every array it needs has a free block:%s",
                   c.describe(),
                   needs
                   ));
        expect_free_words(fw_before, {"after OUT_OF_MEMORY of ", c.describe()});
      end else if (c.status == ST_OK && short) begin
        tb_error($sformatf("%s: OK though an array it needs has no room:%s", c.describe(), needs));
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // VRFs at the top of VRF_COUNT: routes and defaults in VRF_COUNT-1 and its neighbours,
  // isolation between them, flush, ROUTE_RECLAIM over all 2 x VRF_COUNT entries, and bad_vrf
  // / BAD_VRF from VRF_COUNT up (none exists at VRF_COUNT 4096).
  // ---------------------------------------------------------------------------------------
  class param_vrf_top_test extends param_route_test;
    function new(string name);
      super.new(name);
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      logic [VRF_W-1:0] top = VRF_W'(TB_VRF_COUNT - 1);
      logic [VRF_W-1:0] vrfs[$];
      logic [63:0] same[2];
      ilx_cmd c;
      int unsigned w[NUM_LPM_POOLS];
      vrfs = '{0, 1, VRF_W'(TB_VRF_COUNT / 2), top - 1, top};
      same[0] = v4(10, 20, 30, 40);
      same[1] = v6(16'h2001, 16'h0db8, 16'hbeef, 16'h0001);
      // Random keys also go to empty VRFs across the range: every entry was swept at init.
      env.keys.gen.vrfs = vrfs;
      repeat (8) env.keys.gen.vrfs.push_back(VRF_W'(tb_rand(2, TB_VRF_COUNT - 3)));
      env.keys.gen.random_pct = 30;
      env.keys.gen.bad_vrf_pct = 3;
      check_build();
      // The same prefixes in every VRF with their own next hops, a default, and a chain of
      // lengths of the VRF's own.
      foreach (vrfs[i]) begin
        for (int af = 0; af < 2; af++) begin
          logic [63:0] own = prefix_mask(tb_rand64(), 64);
          int unsigned maxl = max_route_len(af);
          ins_expect(vrfs[i], af, 0, '0, NH_W'({vrfs[i], 1'(af), 7'h00} + 1), ST_OK);
          for (int len = 8; len <= maxl; len += 8)
          ins_expect(vrfs[i], af, len, same[af], NH_W'({vrfs[i], 1'(af), 7'(len)} + 1), ST_OK);
          for (int len = 3; len <= maxl; len += 7)
          ins_expect(vrfs[i], af, len, own, NH_W'({vrfs[i], 1'(af), 7'(len | 64)} + 1), ST_OK);
        end
      end
      settle(2000);
      env.check_free_words("routes in the top VRFs");
      // Replace and delete in the top VRF only; its neighbours keep theirs.
      ins_expect(top, 0, 24, same[0], 20'hABCDE, ST_REPLACED);
      ins_expect(top, 1, 48, same[1], 20'hBCDEF, ST_REPLACED);
      del_expect(top, 0, 16, same[0], ST_OK);
      del_expect(top, 1, 64, same[1], ST_OK);
      del_expect(top, 1, 64, same[1], ST_NOT_FOUND);
      del_expect(top - 1, 0, 0, '0, ST_OK);
      settle(2000);
      // Flush of the top VRF's IPv6 table with a new default.
      flush_expect(top, 1, 1, 20'h6F6F6, ST_OK);
      env.keys.gen.push_under(top, 1, 16, same[1], 32);
      settle(2000);
      env.check_free_words("top VRF flushed");
      // Commands from VRF_COUNT up are BAD_VRF and change nothing.
      if (TB_VRF_COUNT < (1 << VRF_W)) begin
        ins_expect(VRF_W'(TB_VRF_COUNT), 0, 24, same[0], 20'h0BAD1, ST_BAD_VRF);
        ins_expect(VRF_W'(TB_VRF_COUNT), 1, 0, '0, 20'h0BAD2, ST_BAD_VRF);
        del_expect(VRF_W'(TB_VRF_COUNT), 0, 24, same[0], ST_BAD_VRF);
        flush_expect(VRF_W'(TB_VRF_COUNT), 1, 1, 20'h0BAD3, ST_BAD_VRF);
        ins_expect(12'hFFF, 1, 48, same[1], 20'h0BAD4, ST_BAD_VRF);
        settle(2000);
        env.check_free_words("BAD_VRF commands");
      end
      // ROUTE_RECLAIM reads every VRF entry up to 2 x VRF_COUNT - 1 and finds every trie.
      env.quiesce();
      layout_words(w);
      env.keys.gap_pct = 30;  // idle slots: at 1 in 64 a 4096-VRF walk takes 0.5M cycles
      c = env.host.reclaim();
      env.host.wait_done(c);
      env.keys.gap_pct = 0;
      tb_metric("reclaim_cycles", c.duration(), "info");
      if (c.data != sum_words(w))
        tb_error($sformatf("ROUTE_RECLAIM data %0d, the live tries hold %0d words", c.data,
                           sum_words(w)));
      env.check_free_words("after ROUTE_RECLAIM");
      // The top table still takes routes after the reclaim.
      ins_expect(top, 1, 64, same[1], 20'h64646, ST_OK);
      ins_expect(top, 0, 32, same[0] ^ 64'h0000_0001_0000_0000, 20'h32323, ST_OK);
      settle(2000);
      env.check_free_words("end");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // Every level of both families at the build's node bank depth: nested prefixes of every
  // length on one path and a branch off it at every level, in VRF 0 and VRF_COUNT-1; then
  // deletes in random order and a flush, FREE_WORDS checked against the layout model.
  // ---------------------------------------------------------------------------------------
  class param_levels_test extends param_route_test;
    function new(string name);
      super.new(name);
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      logic [VRF_W-1:0] vrfs[$];
      logic [VRF_W-1:0] r_vrf[$];
      bit r_af[$];
      int unsigned r_len[$];
      logic [63:0] r_prefix[$];
      vrfs = '{0, VRF_W'(TB_VRF_COUNT - 1)};
      env.keys.gen.vrfs = vrfs;
      check_build();
      foreach (vrfs[i]) begin
        for (int af = 0; af < 2; af++) begin
          logic [63:0] path = tb_rand64();
          int unsigned maxl = max_route_len(af);
          int unsigned levels = af ? LEVELS : V4_LEVELS;
          for (int len = 1; len <= maxl; len++) begin
            ins_expect(vrfs[i], af, len, path, NH_W'(tb_rand(1, 20'hFFFFF)), ST_OK);
            r_vrf.push_back(vrfs[i]);
            r_af.push_back(af);
            r_len.push_back(len);
            r_prefix.push_back(prefix_mask(path, len));
          end
          // Off the path at the last bit of chunk k: a second child at level k+1 and a new
          // chain to the deepest level (k = last: a second prefix in the deepest node).
          for (int k = 0; k < int'(levels); k++) begin
            int unsigned last_bit = STRIDE * k + STRIDE - 1;
            logic [63:0] q;
            if (last_bit >= maxl) last_bit = maxl - 1;  // the deepest node is cut short
            q = path ^ (64'h1 << (63 - last_bit));
            ins_expect(vrfs[i], af, maxl, q, NH_W'(tb_rand(1, 20'hFFFFF)), ST_OK);
            r_vrf.push_back(vrfs[i]);
            r_af.push_back(af);
            r_len.push_back(maxl);
            r_prefix.push_back(prefix_mask(q, maxl));
          end
        end
      end
      settle(2000);
      env.check_free_words("every level loaded");
      begin
        live_block_t blocks[$];
        int unsigned deepest[2];
        live_blocks(blocks);
        foreach (blocks[i])
        if (blocks[i].pool < POOL_RESULT && blocks[i].pool > deepest[blocks[i].owner[0]])
          deepest[blocks[i].owner[0]] = blocks[i].pool;
        if (deepest[0] != V4_LEVELS - 1 || deepest[1] != LEVELS - 1)
          tb_error($sformatf(
                   "deepest node bank reached: IPv4 %0d, IPv6 %0d", deepest[0], deepest[1]));
        map_occupied();
      end
      // Deletes in random order, half of them; then a flush of one table.
      for (int n = r_len.size() / 2; n > 0; n--) begin
        int unsigned k = tb_rand(0, r_len.size() - 1);
        del_expect(r_vrf[k], r_af[k], r_len[k], r_prefix[k], ST_OK);
        r_vrf.delete(k);
        r_af.delete(k);
        r_len.delete(k);
        r_prefix.delete(k);
      end
      settle(2000);
      env.check_free_words("half deleted");
      flush_expect(vrfs[$], 1, 1, 20'h0F1F1, ST_OK);
      for (int k = r_len.size() - 1; k >= 0; k--)
      if (!(r_vrf[k] == vrfs[$] && r_af[k])) del_expect(r_vrf[k], r_af[k], r_len[k], r_prefix[k], ST_OK);
      settle(2000);
      env.check_free_words("all deleted");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // One node bank filled: IPv4 /32 routes fill bank 5, IPv6 /64 routes bank 10. Groups of 33
  // routes under one node of the level above take a 64-word block each. To OUT_OF_MEMORY
  // (then single-route groups take the last words; every OUT_OF_MEMORY is checked against
  // the free blocks of the banks, and a delete from the full bank must build its array in the
  // scratch block at the top of the bank), or past half the bank (deep banks: pointers with
  // the top bit set). Pools are checked against the layout model; a flush gives all back.
  // ---------------------------------------------------------------------------------------
  class param_fill_test extends param_route_test;
    bit af;
    bit half;  // stop once more than half of the bank is in use
    int unsigned bank;
    int unsigned len;
    localparam int unsigned MEMBERS = 33;
    localparam int unsigned MAX_GROUPS = 64 * 64;
    localparam int unsigned GROUP_WORDS = 64;  // 33 children: one 64-word block

    function new(string name, bit af, bit half = 0);
      super.new(name);
      this.af = af;
      this.half = half;
      bank = af ? LEVELS - 1 : V4_LEVELS - 1;
      len = max_route_len(af);
      max_cycles = half ? 20_000_000 : 4_000_000;
    endfunction

    // Group g: a node at level bank-1 (64 of them under each node of level bank-2); member
    // m: its child at level `bank`, holding this route only.
    function logic [63:0] fill_route(int unsigned g, int unsigned m);
      if (af) return {36'h2001_0db8_0, 6'd5, 6'(g / 64 + 1), 6'(g % 64), 6'(m), 4'h5};
      return {6'd1, 6'd2, 6'(g / 64 + 3), 6'(g % 64), 6'(m), 2'd1, 32'h0};
    endfunction

    task load_group(int unsigned g, logic [VRF_W-1:0] vrf = 0);
      ilx_cmd q[$];
      for (int j = 0; j < MEMBERS; j++) begin
        q.push_back(env.host.insert(vrf, af, len, fill_route(g, j), NH_W'({g, 8'(j)} + 1)));
        if (j % 4 == 0) env.keys.gen.add_target(vrf, af, len, fill_route(g, j));
        if (q.size() >= 8) env.expect_status(q.pop_front(), ST_OK);
      end
      foreach (q[i]) env.expect_status(q[i], ST_OK);
    endtask

    // Past half the bank: the arrays in its top half are read by lookups from then on. Group
    // g goes to VRF g mod VRF_COUNT, so that no single table is large (the write monitor walks
    // a table again after each of its visible writes).
    task fill_half();
      int unsigned fw[NUM_POOLS];
      int unsigned g = 0;
      int unsigned top_addr = 0;
      int unsigned n_vrfs;
      int unsigned half_mark = route_pool_depth(bank) / 2 + SUPERBLOCK;
      live_block_t blocks[$];
      env.keys.gen.vrfs.delete();
      for (int v = 0; v < int'(TB_VRF_COUNT); v++) env.keys.gen.vrfs.push_back(VRF_W'(v));
      quiet_free_words(fw);
      // Groups in batches that stay below the mark (a group's array is one 64-word block of
      // the bank), FREE_WORDS read after each: the fill stops at the first group past it.
      while (route_pool_depth(bank) - route_scratch_words(bank) - fw[bank] <= half_mark &&
             g < MAX_GROUPS * TB_VRF_COUNT) begin
        int unsigned batch;
        batch = (half_mark + 1 - (route_pool_depth(bank) - route_scratch_words(bank) - fw[bank])) /
            GROUP_WORDS;
        if (batch == 0) batch = 1;
        for (int k = 0; k < int'(batch) && g < MAX_GROUPS * TB_VRF_COUNT; k++) begin
          load_group(g / TB_VRF_COUNT, VRF_W'(g % TB_VRF_COUNT));
          g++;
        end
        quiet_free_words(fw);
        tb_info($sformatf("%0d groups loaded, bank %0d has %0d free words", g, bank, fw[bank]));
      end
      n_vrfs = (g < TB_VRF_COUNT) ? g : TB_VRF_COUNT;
      tb_metric({"fill_routes_", af_name(af)}, g * MEMBERS, "info");
      env.check_free_words("bank past half");
      map_occupied();
      live_blocks(blocks);
      foreach (blocks[i])
      if (blocks[i].pool == bank && blocks[i].base > top_addr) top_addr = blocks[i].base;
      tb_metric({"fill_top_array_", af_name(af)}, top_addr, "info");
      if (top_addr < route_pool_depth(bank) / 2)
        tb_info($sformatf("bank %0d: no array in the top half (highest at %0d)", bank, top_addr));
      settle(5000);
      del_expect(VRF_W'((g - 1) % TB_VRF_COUNT), af, len, fill_route((g - 1) / TB_VRF_COUNT, 3), ST_OK);
      del_expect(0, af, len, fill_route(0, 3), ST_OK);
      settle(2000);
      env.check_free_words("deletes");
      for (int v = 0; v < int'(n_vrfs); v++) flush_expect(VRF_W'(v), af, 0, 0, ST_OK);
      settle(500);
      env.check_free_words("after the flush");
    endtask

    virtual task run();
      ilx_cmd c;
      int unsigned fw[NUM_POOLS];
      int unsigned g = 0;
      int unsigned m = 0;
      int unsigned groups_full;
      int unsigned n_loaded = 0;
      env.keys.gen.vrfs = '{0};
      env.keys.gap_pct = 80;  // update slots are plenty while filling
      env.sink.stall_pct = 5;
      check_build();
      if (half) begin
        fill_half();
        return;
      end
      // Whole groups while two free superblocks remain, then one insert at a time.
      forever begin
        quiet_free_words(fw);
        if (g >= MAX_GROUPS) begin
          tb_error($sformatf("bank %0d (%0d words) never ran out of memory", bank,
                             route_pool_depth(bank)));
          return;
        end
        if (m == 0 && fw[bank] >= 2 * SUPERBLOCK) begin
          load_group(g);
          n_loaded += MEMBERS;
          g++;
          continue;
        end
        env.keys.gap_pct = 0;  // the failing insert runs under saturating lookups
        try_insert(0, af, len, fill_route(g, m), NH_W'({g, 8'(m)} + 1), c);
        env.keys.gap_pct = 80;
        if (c.status == ST_OUT_OF_MEMORY) break;
        if (c.status != ST_OK) return;
        n_loaded++;
        if (++m == MEMBERS) begin
          m = 0;
          g++;
        end
      end
      groups_full = g;
      tb_metric({"fill_routes_", af_name(af)}, n_loaded, "info");
      env.check_free_words("first OUT_OF_MEMORY");
      // Single-route groups for the words that are left, to the next OUT_OF_MEMORY.
      for (int unsigned gg = g + 1; gg < g + 1 + 2 * SUPERBLOCK; gg++) begin
        try_insert(0, af, len, fill_route(gg, 0), NH_W'({gg, 8'h0} + 1), c);
        if (c.status == ST_OUT_OF_MEMORY) break;
        if (c.status != ST_OK) return;
        n_loaded++;
      end
      quiet_free_words(fw);
      tb_metric({"fill_free_words_", af_name(af)}, fw[bank], "info");
      env.check_free_words("bank full");
      // A delete from a full group of the full bank: its 32-word array goes to scratch.
      map_occupied();
      if (groups_full == 0 || has_free_block(bank, SUPERBLOCK / 2)) begin
        tb_error($sformatf("bank %0d still has a free 32-word block; the fill did not fill it",
                           bank));
      end else begin
        env.mem.watch_bank = int'(bank);
        env.mem.watch_lo = route_scratch_base(bank);
        env.mem.watch_hi = route_pool_depth(bank) - 1;
        env.mem.watch_addr.delete();
        del_expect(0, af, len, fill_route(0, 5), ST_OK);
        env.quiesce();
        if (env.mem.watch_addr.size() == 0)
          tb_error($sformatf(
                   "delete from the full bank %0d wrote no word of its scratch block (%0d..%0d)",
                   bank,
                   env.mem.watch_lo,
                   env.mem.watch_hi
                   ));
        else tb_info($sformatf("scratch writes in bank %0d: %0d", bank, env.mem.watch_addr.size()));
        env.mem.watch_bank = -1;
        map_occupied();
        env.check_free_words("delete from the full bank");
      end
      del_expect(0, af, len, fill_route(1, 7), ST_OK);
      del_expect(0, af, len, fill_route(g, 0), ST_OK);
      settle(500);
      env.check_free_words("deletes");
      flush_expect(0, af, 0, 0, ST_OK);
      settle(500);
      env.check_free_words("after the flush");
    endtask
  endclass

  // Short run on any build: PARAM_* and FREE_WORDS after init, then a route at the top VRF
  // reaching the deepest level of each family.
  class param_regs_test extends param_route_test;
    function new(string name);
      super.new(name);
      max_cycles = 200_000;
    endfunction

    virtual task run();
      logic [VRF_W-1:0] top = VRF_W'(TB_VRF_COUNT - 1);
      bit err;
      env.keys.gen.vrfs = '{0, top};
      check_build();
      env.apb.write(REG_PARAM_NODE, 32'h1, err);
      if (!err) tb_error("write to PARAM_NODE gave no pslverr");
      env.check_param_regs();
      ins_expect(top, 0, 32, v4(198, 51, 100, 7), 20'h00032, ST_OK);
      ins_expect(top, 1, 64, v6(16'h2001, 16'h0db8, 16'h1234, 16'h5678), 20'h00064, ST_OK);
      ins_expect(0, 1, 0, '0, 20'h00D0F, ST_OK);
      settle(1000);
      env.check_free_words("deepest routes at the top VRF");
    endtask
  endclass

  param_vrf_top_test param_vrf_top_inst = new("param_vrf_top");
  param_vrf_top_test param_vrf_top_vrf4k_inst = new("param_vrf_top_vrf4k");
  param_levels_test param_levels_inst = new("param_levels");
  param_levels_test param_levels_node16k_inst = new("param_levels_node16k");
  param_levels_test param_levels_vrf4k_inst = new("param_levels_vrf4k");
  param_fill_test param_fill_v4_inst = new("param_fill_v4", 0);
  param_fill_test param_fill_v6_inst = new("param_fill_v6", 1);
  param_fill_test param_fill_half_node16k_inst = new("param_fill_half_node16k", 0, 1);
  param_regs_test param_regs_inst = new("param_regs");
  param_regs_test param_regs_acl4_inst = new("param_regs_acl4");
  param_regs_test param_regs_node2k_inst = new("param_regs_node2k");
  param_regs_test param_regs_vrf4k_inst = new("param_regs_vrf4k");
  param_regs_test param_regs_node16k_inst = new("param_regs_node16k");
  param_regs_test param_regs_full_inst = new("param_regs_full");
endpackage
