// ACL allocator repair under full-rate lookups (Ilex-LPM interface, ACL commands:
// ACL_REBUILD and ACL_CLAIM): a double-bit error in a cut pool's map word takes the
// superblock out of use, ACL_REBUILD start / ACL_CLAIM of the host's live blocks / end give
// it back, every BAD_BLOCK and BAD_COMMAND case changes nothing, and later allocations never
// return a claimed block. ecc_acl_rebuild_free runs the start right behind a table
// replacement whose frees are still on the deferred-free list.
package ecc_rebuild_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import ecc_inject_pkg::*;

  localparam int unsigned SUPERBLOCKS = TB_CUT_DEPTH / SUPERBLOCK;

  class ecc_acl_rebuild_test extends ecc_inject_test;
    int unsigned pool;  // ACL pool under repair (a cut bank)
    string map_ram;
    bit out_of_use[int unsigned];  // superblocks the block has taken out of use
    ilx_rule_t rules[$];

    function new(string name = "ecc_acl_rebuild");
      super.new(name);
      max_cycles = 2_500_000;
    endfunction

    // ---- commands -----------------------------------------------------------------------
    // A packet whose status the test checks itself (the host's ACL checks are skipped).
    task cmd(logic [AXIS_W-1:0] beat, output ilx_cmd c);
      c = env.host.packet('{beat}, '{1}, 1);
      acl.wait_cmd(c);
    endtask

    task expect_cmd(string what, logic [AXIS_W-1:0] beat, ilx_status_e want, output ilx_cmd c);
      cmd(beat, c);
      if (c.status != want)
        tb_error($sformatf("%s: %s, expected %s", what, c.status.name(), want.name()));
    endtask

    // A command that must change nothing: FREE_WORDS of every pool and the epoch stay.
    task expect_no_change(string what, logic [AXIS_W-1:0] beat, ilx_status_e want);
      int unsigned fw0[NUM_POOLS], fw1[NUM_POOLS];
      logic [31:0] e0, e1;
      ilx_cmd c;
      wait_for_quiet(200);
      env.read_free_words(fw0);
      env.apb.rd(REG_EPOCH, e0);
      expect_cmd(what, beat, want, c);
      if (c.data != 0 && want != ST_OK)
        tb_error($sformatf("%s: data %0d on a refused command", what, c.data));
      wait_for_quiet(200);
      env.read_free_words(fw1);
      env.apb.rd(REG_EPOCH, e1);
      foreach (fw0[p])
        if (fw1[p] != fw0[p])
          tb_error($sformatf("%s: FREE_WORDS[%0d] %0d -> %0d", what, p, fw0[p], fw1[p]));
      // Route churn may move the epoch; this test sends none while checking.
      if (e1 != e0) tb_error($sformatf("%s: epoch %0d -> %0d", what, e0, e1));
    endtask

    task rebuild_expect(bit phase_end, ilx_status_e want, int want_data, string what);
      ilx_cmd c;
      string  phase;
      phase = phase_end ? "end" : "start";
      acl.rebuild(pool, phase_end, c);
      acl.wait_cmd(c);
      if (c.status != want)
        tb_error($sformatf(
                 "%s: ACL_REBUILD %s pool %0d: %s, expected %s",
                 what,
                 phase,
                 pool,
                 c.status.name(),
                 want.name()
                 ));
      else if (want_data >= 0 && c.data != want_data)
        tb_error($sformatf(
                 "%s: ACL_REBUILD %s pool %0d: data %0d, expected %0d",
                 what,
                 phase,
                 pool,
                 c.data,
                 want_data
                 ));
    endtask

    task claim_expect(int unsigned p, int unsigned base, int unsigned order, ilx_status_e want,
                      string what);
      ilx_cmd c;
      acl.claim(p, base, order, c);
      acl.wait_cmd(c);
      if (c.status != want)
        tb_error($sformatf(
                 "%s: ACL_CLAIM pool %0d base %0d order %0d: %s, expected %s",
                 what,
                 p,
                 base,
                 order,
                 c.status.name(),
                 want.name()
                 ));
    endtask

    // ---- expected counts --------------------------------------------------------------
    function int unsigned held_in(int unsigned sb);
      return acl.held_in_superblock(pool, sb);
    endfunction

    // FREE_WORDS of the pool: the free words of every superblock in use.
    function int unsigned expected_free();
      int unsigned n;
      n = 0;
      for (int unsigned s = 0; s < SUPERBLOCKS; s++)
      if (!out_of_use.exists(s)) n += SUPERBLOCK - held_in(s);
      return n;
    endfunction

    task check_free(string where);
      logic [31:0] fw;
      int unsigned want[NUM_POOLS];
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + pool), fw);
      if (fw != expected_free())
        tb_error($sformatf(
                 "%s: FREE_WORDS[%0d] = %0d, expected %0d (%0d superblocks out of use)",
                 where,
                 POOL_CUT0 + pool,
                 fw,
                 expected_free(),
                 out_of_use.num()
                 ));
      // The other ACL pools follow the rows the host holds.
      acl_free_prediction(want);
      for (int p = POOL_CUT0; p < NUM_POOLS; p++) begin
        logic [31:0] v;
        if (p == POOL_CUT0 + pool) continue;
        env.apb.rd(reg_free_words(p), v);
        if (v != want[p])
          tb_error($sformatf("%s: FREE_WORDS[%0d] = %0d, expected %0d", where, p, v, want[p]));
      end
    endtask

    // A word of superblock sb that no held block covers, or -1.
    function int free_word_in(int unsigned sb);
      for (int unsigned w = sb * SUPERBLOCK; w < (sb + 1) * SUPERBLOCK; w++)
      if (acl.held_overlap(pool, w, 0) < 0) return int'(w);
      return -1;
    endfunction

    // Held blocks of the pool in superblock sb.
    function void blocks_in(int unsigned sb, ref acl_held_block_t out[$]);
      int unsigned blocks[int unsigned];
      out.delete();
      blocks = acl.held_order[pool];
      foreach (blocks[b])
      if (b / SUPERBLOCK == sb) out.push_back('{pool: pool, base: b, order: blocks[b]});
    endfunction

    // Allocation that must succeed outside the superblocks out of use (the host's overlap
    // check runs in acl.alloc).
    task alloc_ok(int unsigned p, int unsigned order, output int unsigned base);
      ilx_status_e st;
      acl.alloc(p, order, st, base);
      if (st != ST_OK) tb_error($sformatf("ACL_ALLOC pool %0d order %0d: %s", p, order, st.name()));
      else if (p == pool && out_of_use.exists(base / SUPERBLOCK))
        tb_error($sformatf(
                 "ACL_ALLOC pool %0d order %0d: base %0d in superblock %0d, out of use",
                 p,
                 order,
                 base,
                 base / SUPERBLOCK
                 ));
    endtask

    // Double-bit error in the map word of sb (bits of both halves of the word).
    function void break_map(int unsigned sb, int unsigned salt);
      flip_bits(map_ram, sb, '{(3 + salt) % 64, 64 + (7 * salt) % 64});
    endfunction

    // The superblock goes out of use when a free into it reads the bad word: an ACL_FREE of
    // one free word answers ECC_ERROR and changes nothing.
    task detect_by_free(int unsigned sb, string what);
      ilx_cmd c;
      int w;
      w = free_word_in(sb);
      if (w < 0) begin
        tb_error($sformatf("%s: superblock %0d has no free word", what, sb));
        return;
      end
      expect_cmd($sformatf("%s: ACL_FREE of free word %0d", what, w), free_beat(pool, w, 0),
                 ST_ECC_ERROR, c);
      out_of_use[sb] = 1;
    endtask

    // UE records: every one names the pool's map (RAM id 39 + pool) at a superblock in `sbs`.
    task expect_map_records(int unsigned sbs[$], string what, bit need_one = 1);
      ecc_site_t sites[$];
      foreach (sbs[i]) sites.push_back(site(RAM_ID_MAP0 + POOL_CUT0 + pool, sbs[i]));
      drain_log(sites, 1, what, need_one);
    endtask

    // ---- setup --------------------------------------------------------------------------
    task setup();
      ilx_status_e st;
      ilx_cmd fc;
      int unsigned best;
      ram_paths_all = ilx_sram_fault_pkg::ram_paths();
      fork
        port_monitor();
      join_none
      acl.track_blocks  = 1;
      env.keys.gen.vrfs = '{0, 1};
      add_route(0, 0, 0, '0, 20'hD0);
      add_route(0, 0, 8, 64'h0A00_0000_0000_0000, 20'hA);
      add_route(0, 0, 24, 64'h0A01_0200_0000_0000, 20'hC);
      add_route(0, 1, 32, 64'h2001_0DB8_0000_0000, 20'h61);
      add_route(1, 0, 16, 64'hC0A8_0000_0000_0000, 20'h81);
      acl_table = 4;
      make_rules(44, 200, rules);
      acl.replace(acl_table, rules, 16'h4444, st, fc);
      if (st != ST_OK) tb_error($sformatf("table load: %s", st.name()));
      acl_keys.aim(acl_table, rules);
      // The cut pool with the most live blocks whose map is a macro.
      best = 0;
      pool = CUT_LEVELS;
      for (int p = 0; p < CUT_LEVELS; p++) begin
        if (find_one("u_alloc", "", POOL_CUT0 + p) == "") continue;
        if (pool == CUT_LEVELS || acl.held_order[p].num() > best) begin
          pool = p;
          best = acl.held_order[p].num();
        end
      end
      if (pool == CUT_LEVELS) begin
        tb_error("no cut pool's allocator map is a macro in this build");
        return;
      end
      map_ram = find_one("u_alloc", "", POOL_CUT0 + pool);
      tb_info($sformatf(
              "repairing pool %0d (%0d live blocks of table %0d), map %s",
              pool,
              best,
              acl_table,
              map_ram
              ));
      env.wait_cycles(500);
    endtask

    // Superblock of a live block that has a free word, preferring the largest live share.
    function int pick_live_superblock(int unsigned skip[$]);
      int best;
      int unsigned best_held;
      best = -1;
      best_held = 0;
      for (int unsigned s = 0; s < SUPERBLOCKS; s++) begin
        bit skipped;
        skipped = 0;
        foreach (skip[i]) if (skip[i] == s) skipped = 1;
        if (skipped || held_in(s) == 0 || free_word_in(s) < 0) continue;
        if (best < 0 || held_in(s) > best_held) begin
          best = s;
          best_held = held_in(s);
        end
      end
      return best;
    endfunction

    // Allocates everything the pool has left (largest orders first): nothing may overlap a
    // held block; the words taken must equal FREE_WORDS; then frees them all.
    task fill_and_free(string where);
      acl_held_block_t taken[$];
      int unsigned total, base;
      logic [31:0] fw;
      ilx_status_e st;
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + pool), fw);
      total = 0;
      for (int order = MAX_ORDER; order >= 0; order--)
        forever begin
          acl.alloc(pool, order, st, base);
          if (st != ST_OK) break;
          if (out_of_use.exists(base / SUPERBLOCK))
            tb_error($sformatf(
                     "%s: ACL_ALLOC returned base %0d in superblock %0d, out of use",
                     where,
                     base,
                     base / SUPERBLOCK
                     ));
          taken.push_back('{pool: pool, base: base, order: order});
          total += 1 << order;
          if (tb_stop_request) return;
        end
      if (total != fw)
        tb_error(
            $sformatf(
            "%s: allocated %0d words until OUT_OF_MEMORY, FREE_WORDS said %0d", where, total, fw));
      tb_info($sformatf(
              "%s: %0d blocks, %0d words allocated before OUT_OF_MEMORY", where, taken.size(), total
              ));
      acl.free_blocks(taken);
    endtask

    // ---- the repair ---------------------------------------------------------------------
    virtual task run();
      int unsigned s0, s1, base;
      int pick;
      acl_held_block_t in_s0[$], in_s1[$];
      acl_held_block_t extra[$];
      acl_held_block_t claimed[$];
      int unsigned none[$];
      int unsigned skip[$];
      logic [31:0] u0, u1, c0;
      ilx_cmd c;
      setup();
      if (tb_errors != 0) return;
      // A few blocks of the host's own besides the live tree.
      for (int i = 0; i < 12; i++) begin
        alloc_ok(pool, i % 3, base);
        extra.push_back('{pool: pool, base: base, order: i % 3});
      end
      check_free("before any error");
      clear_filters();
      // BAD_COMMAND and BAD_BLOCK with no rebuild open: nothing changes.
      expect_no_change("end without start", rebuild_beat(pool, 1), ST_BAD_COMMAND);
      expect_no_change("start of pool 7", rebuild_beat(7, 0), ST_BAD_COMMAND);
      expect_no_change("end of pool 7", rebuild_beat(7, 1), ST_BAD_COMMAND);
      expect_no_change("claim with no rebuild open", claim_beat(pool, extra[0].base, extra[0].order
                       ), ST_BAD_BLOCK);
      // First superblock: live blocks of the table, found bad by a free.
      pick = pick_live_superblock(none);
      if (pick < 0) begin
        tb_error("no superblock of the pool holds a live block and a free word");
        return;
      end
      s0 = pick;
      blocks_in(s0, in_s0);
      tb_info($sformatf("superblock %0d: %0d blocks, %0d words held", s0, in_s0.size(), held_in(s0)
              ));
      read_counts(c0, u0);
      break_map(s0, 0);
      detect_by_free(s0, "first bad map word");
      read_counts(c0, u1);
      if (u1 <= u0) tb_error("ECC_UNCORR_COUNT did not move after a free read a bad map word");
      expect_map_records('{s0}, "first bad map word");
      check_free("first superblock out of use");
      // Allocations go elsewhere; lookups of the live tree are unaffected.
      for (int i = 0; i < 6; i++) begin
        alloc_ok(pool, i % 4, base);
        extra.push_back('{pool: pool, base: base, order: i % 4});
      end
      // Second superblock: a block the host gives up, its free refused (ECC_ERROR); the host
      // does not claim it, so its words come back free.
      skip.push_back(s0);
      pick = pick_live_superblock(skip);
      if (pick < 0) begin
        alloc_ok(pool, 6, base);
        extra.push_back('{pool: pool, base: base, order: 6});
        pick = base / SUPERBLOCK;
      end
      s1 = pick;
      blocks_in(s1, in_s1);
      break_map(s1, 1);
      if (in_s1.size() != 0) begin
        acl.free(pool, in_s1[0].base, in_s1[0].order, c);
        acl.wait_cmd(c);
        if (c.status != ST_ECC_ERROR)
          tb_error($sformatf(
                   "free of held block %0d in bad superblock %0d: %s, expected ECC_ERROR",
                   in_s1[0].base,
                   s1,
                   c.status.name()
                   ));
        // The host no longer uses it: keep it out of the table's block list.
        begin
          acl_held_block_t live[$];
          live = acl.live_blocks[acl_table];
          foreach (live[i])
          if (live[i].pool == pool && live[i].base == in_s1[0].base) begin
            live.delete(i);
            break;
          end
          acl.live_blocks[acl_table] = live;
        end
        out_of_use[s1] = 1;
        tb_info($sformatf(
                "superblock %0d: gave up block %0d (order %0d)", s1, in_s1[0].base, in_s1[0].order
                ));
      end else detect_by_free(s1, "second bad map word");
      expect_map_records('{s0, s1}, "second bad map word");
      check_free("two superblocks out of use");
      // Start: both superblocks taken in, still out of use; a second start is refused.
      rebuild_expect(0, ST_OK, 2, "start");
      check_free("rebuild open");
      expect_no_change("start while open", rebuild_beat(pool, 0), ST_BAD_COMMAND);
      // Allocations while the rebuild is open come from superblocks in use.
      for (int i = 0; i < 4; i++) begin
        alloc_ok(pool, i % 2, base);
        extra.push_back('{pool: pool, base: base, order: i % 2});
      end
      // Claims refused, nothing changes.
      blocks_in(s0, in_s0);
      blocks_in(s1, in_s1);
      foreach (extra[i])
        if (!out_of_use.exists(
                extra[i].base / SUPERBLOCK
            ) && acl.held_order[pool].exists(
                extra[i].base
            )) begin
          expect_no_change("claim in a superblock in use", claim_beat(
                           pool, extra[i].base, extra[i].order), ST_BAD_BLOCK);
          break;
        end
      expect_no_change("claim not aligned", claim_beat(pool, s0 * SUPERBLOCK + 1, 1), ST_BAD_BLOCK);
      expect_no_change("claim in a pool with no rebuild open", claim_beat(
                       (pool + 1) % CUT_LEVELS, 0, 0), ST_BAD_BLOCK);
      expect_no_change("claim of pool 7", claim_beat(7, s0 * SUPERBLOCK, 0), ST_BAD_COMMAND);
      expect_no_change("claim of order 7", claim_beat(pool, s0 * SUPERBLOCK, 7), ST_BAD_COMMAND);
      // Claim every block the host holds in s0; overlaps of a claimed block are refused.
      read_counts(c0, u0);
      foreach (in_s0[i]) begin
        claim_expect(pool, in_s0[i].base, in_s0[i].order, ST_OK, "live block in s0");
        claimed.push_back(in_s0[i]);
      end
      if (claimed.size() != 0) begin
        acl_held_block_t b;
        b = claimed[0];
        claim_expect(pool, b.base, b.order, ST_BAD_BLOCK, "the same block again");
        if (b.order < MAX_ORDER)
          claim_expect(pool, b.base & ~((2 << b.order) - 1), b.order + 1, ST_BAD_BLOCK,
                       "the block's parent");
        if (b.order > 0) claim_expect(pool, b.base, b.order - 1, ST_BAD_BLOCK, "half the block");
        claim_expect(pool, s0 * SUPERBLOCK, MAX_ORDER, ST_BAD_BLOCK, "the whole superblock");
      end
      read_counts(c0, u1);
      if (u1 != u0)
        tb_error($sformatf("ECC_UNCORR_COUNT %0d -> %0d: the start left a map word bad", u0, u1));
      // s1 goes bad again under the rebuild: its claim answers ECC_ERROR and it is left out.
      // (+NO_CLAIM_ECC leaves this step out, to see the rest of the run when it fails.)
      if (!$test$plusargs("NO_CLAIM_ECC")) begin
        clear_filters();
        break_map(s1, 2);
        if (in_s1.size() != 0)
          claim_expect(pool, in_s1[0].base, in_s1[0].order, ST_ECC_ERROR, "claim in s1, map bad");
        else claim_expect(pool, s1 * SUPERBLOCK, 0, ST_ECC_ERROR, "claim in s1, map bad");
        expect_map_records('{s1}, "map word bad under the rebuild");
        // End: s0 in use again with the free words it holds; s1 stays out.
        rebuild_expect(1, ST_OK, SUPERBLOCK - held_in(s0), "end");
        out_of_use.delete(s0);
      end else begin
        foreach (in_s1[i]) claim_expect(pool, in_s1[i].base, in_s1[i].order, ST_OK, "block in s1");
        rebuild_expect(1, ST_OK, 2 * SUPERBLOCK - held_in(s0) - held_in(s1), "end");
        out_of_use.delete(s0);
        out_of_use.delete(s1);
        break_map(s1, 2);
        detect_by_free(s1, "s1 bad again");
      end
      check_free("after the first rebuild");
      expect_no_change("end twice", rebuild_beat(pool, 1), ST_BAD_COMMAND);
      // Second rebuild: s1 comes back (its map rewritten clean by the start).
      rebuild_expect(0, ST_OK, 1, "second start");
      foreach (in_s1[i]) claim_expect(pool, in_s1[i].base, in_s1[i].order, ST_OK, "block in s1");
      rebuild_expect(1, ST_OK, SUPERBLOCK - held_in(s1), "second end");
      out_of_use.delete(s1);
      check_free("after the second rebuild");
      // Rule rows: a rebuild of nothing, and a claim past RULE_ROWS.
      begin
        int unsigned keep;
        keep = pool;
        pool = ACL_POOL_RULE;
        rebuild_expect(0, ST_OK, 0, "rule-row start with nothing out of use");
        claim_expect(ACL_POOL_RULE, TB_RULE_ROWS, 0, ST_BAD_BLOCK, "claim past RULE_ROWS");
        claim_expect(ACL_POOL_RULE, 0, 0, ST_BAD_BLOCK, "claim with no superblock under rebuild");
        rebuild_expect(1, ST_OK, 0, "rule-row end");
        pool = keep;
      end
      // Nothing the host holds is handed out again, and every free word is.
      fill_and_free("fill after the repair");
      check_free("after the fill");
      // A new tree for the table: its writes must not land on the live tree (the keys would
      // show it), and the old tree's blocks, claimed ones too, free normally.
      begin
        ilx_rule_t next[$];
        ilx_status_e st;
        ilx_cmd fc;
        make_rules(45, 180, next);
        acl_keys.aim(acl_table, next);
        acl.replace(acl_table, next, 16'h5555, st, fc);
        if (st != ST_OK) tb_error($sformatf("replacement after the repair: %s", st.name()));
        rules = next;
      end
      check_free("after the replacement");
      read_counts(c0, u1);
      env.wait_cycles(2000);
      read_counts(c0, u0);
      if (u0 != u1) tb_error($sformatf("ECC_UNCORR_COUNT still moving (%0d -> %0d)", u1, u0));
      tb_metric("acl_rebuild_claimed_blocks", claimed.size() + in_s1.size(), "info");
    endtask
  endclass

  // The start right behind a replacement of the table: the new tree was allocated around
  // the bad superblock, the old tree's frees are on the deferred-free list (those into the
  // bad superblock answer ECC_ERROR) when the start arrives. The host claims only the new
  // tree's blocks there (none) and its own; the old tree's words come back free.
  class ecc_acl_rebuild_free_test extends ecc_acl_rebuild_test;
    function new();
      super.new("ecc_acl_rebuild_free");
    endfunction

    virtual task run();
      int pick;
      int unsigned s0, base;
      acl_held_block_t mine[$];
      ilx_cmd start, end_cmd;
      setup();
      if (tb_errors != 0) return;
      for (int round = 0; round < 3 && !tb_stop_request; round++) begin
        ilx_rule_t next[$];
        ilx_status_e st;
        ilx_cmd fc;
        acl_held_block_t in_s0[$];
        int unsigned n_ecc;
        int unsigned none[$];
        clear_filters();
        pick = pick_live_superblock(none);
        if (pick < 0) begin
          tb_error("no superblock of the pool holds a live block and a free word");
          return;
        end
        s0 = pick;
        break_map(s0, round);
        detect_by_free(s0, $sformatf("round %0d", round));
        expect_map_records('{s0}, $sformatf("round %0d", round));
        check_free($sformatf("round %0d: superblock %0d out of use", round, s0));
        // New tree; the start follows the frees of the old one in the command stream.
        make_rules(50 + round, 150 + 20 * round, next);
        acl_keys.aim(acl_table, next);
        acl.free_ecc_ok = 1;
        acl.post_flip_beats.push_back(rebuild_beat(pool, 0));
        acl.replace(acl_table, next, 16'h6000 + round, st, fc);
        acl.free_ecc_ok = 0;
        if (st != ST_OK) tb_error($sformatf("round %0d: replacement: %s", round, st.name()));
        rules = next;
        if (acl.post_flip_cmds.size() != 1) begin
          tb_error("the start was not sent");
          return;
        end
        start = acl.post_flip_cmds[0];
        begin
          acl_held_block_t live[$];
          live = acl.live_blocks[acl_table];
          foreach (live[i])
          if (live[i].pool == pool && live[i].base / SUPERBLOCK == s0)
            tb_error($sformatf(
                     "round %0d: the new tree got block %0d in superblock %0d, out of use",
                     round,
                     live[i].base,
                     s0
                     ));
        end
        acl.wait_cmd(start);
        n_ecc = 0;
        foreach (acl.free_status[i]) if (acl.free_status[i] == ST_ECC_ERROR) n_ecc++;
        tb_info($sformatf(
                "round %0d: %0d frees of the old tree, %0d into the bad superblock",
                round,
                acl.free_status.size(),
                n_ecc
                ));
        if (start.status != ST_OK || start.data != 1)
          tb_error($sformatf(
                   "round %0d: start behind pending frees: %s data %0d, expected OK 1",
                   round,
                   start.status.name(),
                   start.data
                   ));
        // Only blocks the host still holds are claimed: the new tree's (never in s0) and
        // its own.
        blocks_in(s0, in_s0);
        foreach (in_s0[i])
        claim_expect(pool, in_s0[i].base, in_s0[i].order, ST_OK, "held block in s0");
        // A block freed before the start is free: its claim would succeed, the host must not
        // send it. Allocations of its size may return it after the end.
        acl.rebuild(pool, 1, end_cmd);
        acl.wait_cmd(end_cmd);
        if (end_cmd.status != ST_OK || end_cmd.data != SUPERBLOCK - held_in(s0))
          tb_error($sformatf(
                   "round %0d: end: %s data %0d, expected OK %0d",
                   round,
                   end_cmd.status.name(),
                   end_cmd.data,
                   SUPERBLOCK - held_in(
                       s0
                   )
                   ));
        out_of_use.delete(s0);
        check_free($sformatf("round %0d: after the rebuild", round));
        // Some allocations of the host's own, which may land in s0 again.
        for (int i = 0; i < 3; i++) begin
          alloc_ok(pool, i, base);
          mine.push_back('{pool: pool, base: base, order: i});
        end
      end
      fill_and_free("fill after the rebuilds");
      check_free("end");
    endtask
  endclass

  // The shortest repair: an unused superblock goes out of use, the start takes it in, the
  // end (no claim) gives all 64 words back; then the same with one claim.
  class ecc_acl_rebuild_empty_test extends ecc_acl_rebuild_test;
    function new();
      super.new("ecc_acl_rebuild_empty");
    endfunction

    virtual task run();
      int unsigned s;
      int unsigned base;
      setup();
      if (tb_errors != 0) return;
      s = SUPERBLOCKS - 1;
      if (held_in(s) != 0) begin
        tb_error($sformatf("superblock %0d of pool %0d is in use by the table", s, pool));
        return;
      end
      clear_filters();
      break_map(s, 0);
      detect_by_free(s, "unused superblock");
      expect_map_records('{s}, "unused superblock");
      check_free("out of use");
      rebuild_expect(0, ST_OK, 1, "start");
      check_free("rebuild open");
      rebuild_expect(1, ST_OK, SUPERBLOCK, "end with no claim");
      out_of_use.delete(s);
      check_free("after the end");
      // Again with one block claimed; the host holds it from here on.
      clear_filters();
      break_map(s, 1);
      detect_by_free(s, "unused superblock again");
      expect_map_records('{s}, "unused superblock again");
      rebuild_expect(0, ST_OK, 1, "second start");
      base = s * SUPERBLOCK + 8;
      claim_expect(pool, base, 3, ST_OK, "one block");
      acl.held_order[pool][base] = 3;
      acl.held_rows[pool] += 8;
      rebuild_expect(1, ST_OK, SUPERBLOCK - 8, "end after one claim");
      out_of_use.delete(s);
      check_free("after the second end");
      fill_and_free("fill after the repairs");
      check_free("end");
    endtask
  endclass

  // Claims after a claim answered ECC_ERROR (Ilex-LPM interface, ACL_REBUILD and
  // ACL_CLAIM): every later claim of an aligned block in that superblock completes ECC_ERROR
  // without a read (no record, ECC_UNCORR_COUNT unchanged) and changes nothing; the end
  // returns only the other superblock's free words, the first stays out of use, and the next
  // start takes it in again.
  class ecc_acl_claim_again_test extends ecc_acl_rebuild_test;
    function new();
      super.new("ecc_acl_claim_again");
    endfunction

    virtual task run();
      int unsigned s0, s1, first_bad;
      int pick;
      int unsigned none[$];
      acl_held_block_t in_s0[$];
      logic [31:0] c0, u0, u1;
      ecc_record_t recs[$];
      setup();
      if (tb_errors != 0) return;
      pick = pick_live_superblock(none);
      s1   = SUPERBLOCKS - 1;
      if (pick < 0 || pick == int'(s1) || held_in(s1) != 0) begin
        tb_error($sformatf("no live superblock apart from an unused last one (pick %0d)", pick));
        return;
      end
      s0 = pick;
      blocks_in(s0, in_s0);
      tb_info($sformatf("superblock %0d: %0d blocks, %0d words held", s0, in_s0.size(), held_in(s0)
              ));
      clear_filters();
      break_map(s0, 0);
      detect_by_free(s0, "live superblock");
      break_map(s1, 1);
      detect_by_free(s1, "unused superblock");
      expect_map_records('{s0, s1}, "two bad map words");
      check_free("two superblocks out of use");
      rebuild_expect(0, ST_OK, 2, "start");
      // One claim into s0 goes through, then s0's rewritten word goes bad under the next.
      first_bad = 0;
      if (in_s0.size() > 1) begin
        claim_expect(pool, in_s0[0].base, in_s0[0].order, ST_OK, "first block in s0");
        first_bad = 1;
      end
      clear_filters();
      break_map(s0, 2);
      claim_expect(pool, in_s0[first_bad].base, in_s0[first_bad].order, ST_ECC_ERROR,
                   "claim reading the bad word");
      expect_map_records('{s0}, "map word bad under the rebuild");
      // Every later claim into s0: ECC_ERROR, nothing read, nothing changed.
      read_counts(c0, u0);
      foreach (in_s0[i])
        expect_no_change($sformatf("claim again of block %0d", in_s0[i].base), claim_beat(
                         pool, in_s0[i].base, in_s0[i].order), ST_ECC_ERROR);
      expect_no_change("claim of a free word in s0", claim_beat(pool, free_word_in(s0), 0),
                       ST_ECC_ERROR);
      expect_no_change("claim of all of s0", claim_beat(pool, s0 * SUPERBLOCK, MAX_ORDER),
                       ST_ECC_ERROR);
      expect_no_change("misaligned claim in s0", claim_beat(pool, s0 * SUPERBLOCK + 1, 1),
                       ST_BAD_BLOCK);
      read_counts(c0, u1);
      if (u1 != u0)
        tb_error($sformatf("ECC_UNCORR_COUNT %0d -> %0d: a claim read s0 again", u0, u1));
      ecc_drain(1, recs);
      foreach (recs[i])
        tb_error($sformatf("record after the repeated claims: %s", record_str(recs[i])));
      // End: only s1 comes back (all 64 words free); s0 stays out of use.
      rebuild_expect(1, ST_OK, SUPERBLOCK, "end with s0 left out");
      out_of_use.delete(s1);
      check_free("after the end");
      expect_no_change("claim in s0 after the end", claim_beat(pool, in_s0[0].base, in_s0[0].order),
                       ST_BAD_BLOCK);
      // The next start takes s0 in again; the host claims all of its blocks.
      rebuild_expect(0, ST_OK, 1, "second start");
      foreach (in_s0[i]) claim_expect(pool, in_s0[i].base, in_s0[i].order, ST_OK, "block in s0");
      rebuild_expect(1, ST_OK, SUPERBLOCK - held_in(s0), "second end");
      out_of_use.delete(s0);
      check_free("after the second rebuild");
      fill_and_free("fill after the repairs");
      check_free("end");
    endtask
  endclass

  ecc_acl_rebuild_test ecc_acl_rebuild_inst = new();
  ecc_acl_claim_again_test ecc_acl_claim_again_inst = new();
  ecc_acl_rebuild_empty_test ecc_acl_rebuild_empty_inst = new();
  ecc_acl_rebuild_free_test ecc_acl_rebuild_free_inst = new();
endpackage
