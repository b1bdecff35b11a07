// ACL commands that meet an ACL_FREE whose release is still deferred behind a root flip
// (Ilex-LPM interface, ACL commands): ACL_REBUILD, ACL_CLAIM, ACL_FREE of blocks that contain
// or lie inside the pending one, and ACL_ALLOC of every order. One case per run, by name.
package acl_free_pending_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import acl_double_free_pkg::*;

  // An APB read returns the register as it stood at most this many cycles before.
  localparam int unsigned READ_LAG = 4;
  // A key's last ACL read, cycles after its accept: the rule banks (Ilex-LPM
  // microarchitecture, Cycle plan).
  localparam int unsigned LAST_ACL_READ = 22;
  // Cycles the release may take once the pending free is seen done, before the watch gives up.
  localparam int unsigned RELEASE_LIMIT = 3000;

  // Completions by status, to hold against STATUS_COUNT.
  class status_tally extends ilx_cpl_listener;
    int unsigned n[NUM_STATUS];
    virtual function void on_cpl(ilx_cmd c);
      if (c.aborted) return;
      n[int'(c.status)]++;
    endfunction
  endclass

  typedef enum {
    READ_PENDING,   // the block not yet counted
    READ_RELEASED,
    READ_EITHER,    // allocations in flight leave both open
    READ_NEITHER    // FREE_WORDS fits no count of the case
  } read_e;

  // FREE_WORDS of one pool read back to back over APB from before the flip to past the
  // release. Each read is set against the pool's allocations of the round (in ACL order,
  // each done or not by then) and the pending block's rows.
  class free_words_watch;
    ilx_env env;
    int unsigned pool;
    int unsigned base_words;  // FREE_WORDS before the free (the block held)
    int unsigned rows;  // of the pending block
    ilx_cmd takers[$];
    int unsigned taker_order[$];
    longint unsigned at[$];  // cycle each read returned
    int unsigned value[$];
    bit running;
    bit active;

    function new(ilx_env env, int unsigned pool, int unsigned base_words, int unsigned rows);
      this.env = env;
      this.pool = pool;
      this.base_words = base_words;
      this.rows = rows;
    endfunction

    task run();
      logic [31:0] v;
      running = 1;
      active  = 1;
      while (running) begin
        env.apb.rd(reg_free_words(POOL_CUT0 + pool), v);
        at.push_back(tb_cycle);
        value.push_back(v);
      end
      active = 0;
    endtask

    task stop();
      running = 0;
      while (active) @(posedge env.vif.clk);
    endtask

    function void add_taker(ilx_cmd c, int unsigned order);
      takers.push_back(c);
      taker_order.push_back(order);
    endfunction

    function int unsigned taken_by(int unsigned k);
      if (takers[k].done) return (takers[k].status == ST_OK) ? (1 << taker_order[k]) : 0;
      return 1 << taker_order[k];
    endfunction

    function read_e judge(int unsigned i);
      int unsigned lo, hi;
      bit can_pend, can_rel;
      lo = 0;
      hi = 0;
      foreach (takers[k]) begin
        if (takers[k].done && takers[k].t_done + READ_LAG <= at[i]) lo = k + 1;
        if (takers[k].accepted && takers[k].t_first <= at[i]) hi = k + 1;
      end
      can_pend = 0;
      can_rel  = 0;
      for (int unsigned n = lo; n <= hi; n++) begin
        int unsigned taken = 0;
        for (int unsigned k = 0; k < n; k++) taken += taken_by(k);
        if (value[i] + taken == base_words) can_pend = 1;
        if (value[i] + taken == base_words + rows) can_rel = 1;
      end
      if (can_pend && can_rel) return READ_EITHER;
      if (can_pend) return READ_PENDING;
      if (can_rel) return READ_RELEASED;
      return READ_NEITHER;
    endfunction

    // A read that reflects cycle t or later still shows the block pending.
    function bit pending_after(longint unsigned t);
      foreach (at[i]) if (at[i] >= t + READ_LAG && judge(i) == READ_PENDING) return 1;
      return 0;
    endfunction

    function longint unsigned last_pending();
      longint unsigned t = 0;
      foreach (at[i]) if (judge(i) == READ_PENDING) t = at[i];
      return t;
    endfunction

    function longint unsigned first_released();
      foreach (at[i]) if (judge(i) == READ_RELEASED) return at[i];
      return 0;
    endfunction
  endclass

  class acl_free_pending_test extends acl_double_free_test;
    status_tally tally;
    free_words_watch watch;
    acl_held_block_t pending;  // the block of the round
    ilx_cmd round_flip;
    ilx_cmd round_free;
    longint unsigned last_old;  // last key accepted before the round's flip took effect
    bit stall_in_round;  // results stalled while the free is pending
    int unsigned n_rounds;
    int unsigned n_run_pending;  // commands seen complete with the block still pending
    int unsigned count0[NUM_STATUS];

    function new(string name, string scenario_i);
      super.new(name, scenario_i);
    endfunction

    virtual function void configure();
      super.configure();
      tally = new();
      env.host.listeners.push_back(tally);
    endfunction

    // ---- commands -----------------------------------------------------------------------
    function ilx_cmd send(logic [AXIS_W-1:0] beat);
      return env.host.packet('{beat}, '{1}, 1);
    endfunction

    function ilx_cmd send_alloc(int unsigned pool, int unsigned order);
      ilx_cmd c;
      c = send(alloc_beat(pool, order));
      if (watch != null && watch.running && pool == watch.pool) watch.add_taker(c, order);
      return c;
    endfunction

    function string cmd_str(ilx_cmd c);
      logic [AXIS_W-1:0] b;
      b = c.beats[0];
      case (c.opcode)
        OP_ACL_ALLOC: return $sformatf("ACL_ALLOC pool %0d order %0d", b[37:35], b[34:32]);
        OP_ACL_FREE:
        return $sformatf("ACL_FREE pool %0d base %0d order %0d", b[49:47], b[46:35], b[34:32]);
        default: return c.describe();
      endcase
    endfunction

    // Status and data of a completion; its epoch is the round's flip's (no visible write
    // since), unless the command came before the flip.
    task expect_cpl(ilx_cmd c, ilx_status_e want, int want_data = 0, int want_epoch = -1);
      epoch_t e;
      acl.wait_cmd(c);
      e = (want_epoch >= 0) ? epoch_t'(want_epoch) : flip_epoch;
      tb_info($sformatf(
              "%s: taken cycle %0d, done %0d, %s data %0d",
              cmd_str(
                  c
              ),
              c.t_first,
              c.t_done,
              c.status.name(),
              c.data
              ));
      if (c.status != want)
        tb_error($sformatf("%s: %s, expected %s", cmd_str(c), c.status.name(), want.name()));
      else if (want_data >= 0 && c.data != want_data)
        tb_error($sformatf("%s: data %0d, expected %0d", cmd_str(c), c.data, want_data));
      if (c.epoch != e)
        tb_error($sformatf("%s: epoch %0d, expected %0d (no visible write)", cmd_str(c), c.epoch, e
                 ));
    endtask

    function bit overlaps(acl_held_block_t a, int unsigned pool, int unsigned base,
                          int unsigned order);
      return a.pool == pool && base < a.base + (1 << a.order) && a.base < base + (1 << order);
    endfunction

    // A block the round's pending one overlaps is handed out only once no key of the old
    // epoch can read it, and only after the release.
    function void check_after_release(ilx_cmd c, int unsigned pool, int unsigned base,
                                      int unsigned order, string what);
      if (!overlaps(pending, pool, base, order)) return;
      if (c.t_done <= last_old + LAST_ACL_READ)
        tb_error($sformatf(
                 "%s returned base %0d (the freed block %0d/%0d) at cycle %0d: a key accepted at %0d, before the free's epoch, reads until %0d",
                 what,
                 base,
                 pending.base,
                 pending.order,
                 c.t_done,
                 last_old,
                 last_old + LAST_ACL_READ
                 ));
      if (watch != null && watch.pending_after(c.t_done))
        tb_error($sformatf(
                 "%s returned base %0d at cycle %0d, while FREE_WORDS still showed the freed block %0d/%0d pending",
                 what,
                 base,
                 c.t_done,
                 pending.base,
                 pending.order
                 ));
    endfunction

    // An ACL_ALLOC sent with send_alloc: status, base, the host's record of held blocks.
    task take_alloc(ilx_cmd c, int unsigned pool, int unsigned order, ilx_status_e want,
                    output int unsigned base, input string what = "");
      int found;
      string s;
      s = (what == "") ? cmd_str(c) : $sformatf("%s (%s)", cmd_str(c), what);
      expect_cpl(c, want, -1);
      base = c.data;
      acl.n_allocs++;
      if (c.status != ST_OK) return;
      if (base % (1 << order) != 0 || base + (1 << order) > pool_rows(pool)) begin
        tb_error($sformatf("%s: base %0d not an aligned block of the pool", s, base));
        return;
      end
      found = acl.held_overlap(pool, base, order);
      if (found >= 0)
        tb_error($sformatf(
                 "%s returned base %0d: overlaps block %0d/%0d the host holds",
                 s,
                 base,
                 found,
                 acl.held_order[pool][found]
                 ));
      check_after_release(c, pool, base, order, s);
      acl.held_order[pool][base] = order;
      acl.held_rows[pool] += 1 << order;
    endtask

    // An order next to `order`: allocations of it change FREE_WORDS by other than the
    // pending block's rows.
    function int unsigned other_order(int unsigned order);
      return (order == 0) ? 1 : order - 1;
    endfunction

    // ---- blocks -------------------------------------------------------------------------
    // A block of `order` whose buddy the host holds as a block of the same order (so that a
    // best-fit pick taking the block for free would prefer it): blocks are allocated until
    // one pair is found; the others stay held. Order 6 has no buddy (mate.order = 7).
    task pick_pair(int unsigned pool, int unsigned order, output acl_held_block_t blk,
                   output acl_held_block_t mate);
      int unsigned size = 1 << order;
      blk  = '{pool: pool, base: 0, order: order};
      mate = '{pool: pool, base: 0, order: MAX_ORDER + 1};
      for (int i = 0; i < 64; i++) begin
        int unsigned base;
        take(pool, order, base);
        if (order == MAX_ORDER) begin
          blk.base = base;
          return;
        end
        if (acl.held_order[pool].exists(
                base ^ size
            ) && acl.held_order[pool][base^size] == order) begin
          blk.base   = base;
          mate.base  = base ^ size;
          mate.order = order;
          return;
        end
      end
      tb_error($sformatf("pool %0d: no two order-%0d buddies in 64 allocations", pool, order));
    endtask

    // ---- a round: one pending free ------------------------------------------------------
    // Table A (live on a tree that reads `blk`) is flipped to an empty root and `blk` freed
    // right behind the flip, so that its release waits for the keys of the old epoch; the
    // case sends its commands right behind the free. FREE_WORDS of the pool is watched from
    // before the flip.
    task begin_round(acl_held_block_t blk);
      logic [31:0] v;
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + blk.pool), v);
      pending = blk;
      n_rounds++;
      watch = new(env, blk.pool, v, 1 << blk.order);
      fork
        watch.run();
      join_none
      env.wait_cycles(8);
      flip_empty(TABLE_A, round_flip);
      acl.free(blk.pool, blk.base, blk.order, round_free);
      // Stalled only from here: keys offered in every cycle up to the flip are what defers
      // the release (they retire at the result read, whatever the output does).
      if (stall_in_round) begin
        env.sink.stall_pct = 80;
        env.sink.burst_max = 16;
      end
    endtask

    // The round's block and timing, as logged.
    function string round_str();
      return $sformatf(
          "round %0d: pool %0d block %0d/%0d; flip done %0d (epoch %0d), last key of the old epoch %0d; free taken %0d, done %0d",
          n_rounds,
          pending.pool,
          pending.base,
          pending.order,
          round_flip.t_done,
          flip_epoch,
          last_old,
          round_free.t_first,
          round_free.t_done
      );
    endfunction

    // `first` is the case's first command behind the free: it must reach the block while the
    // block is still pending, else the round did not test what it means to. Whether it also
    // completes before the release is the design's timing, counted only. The watch runs
    // until the release is seen.
    task end_round(ilx_cmd first, bit release_seen = 1);
      longint unsigned t0;
      bit went_back;
      acl.wait_cmd(round_flip);
      flip_epoch = round_flip.epoch;
      last_old   = accepts.last_before(round_flip.epoch);
      expect_cpl(round_free, ST_OK);
      acl.wait_cmd(first);
      t0 = tb_cycle;
      while (release_seen && watch.first_released() == 0 && tb_cycle - t0 < RELEASE_LIMIT)
        env.wait_cycles(16);
      env.wait_cycles(40);
      watch.stop();
      env.sink.stall_pct = 0;
      if (!release_seen) begin
        tb_info(round_str());
        return;
      end
      went_back = 0;
      foreach (watch.at[i]) begin
        read_e r = watch.judge(i);
        if (tb_verbose)
          tb_info($sformatf(
                  "FREE_WORDS[%0d] read at cycle %0d: %0d, %s",
                  POOL_CUT0 + pending.pool,
                  watch.at[i],
                  watch.value[i],
                  r.name()
                  ));
        if (r == READ_NEITHER)
          tb_error($sformatf(
                   "FREE_WORDS[%0d] read %0d at cycle %0d: neither %0d (block pending) nor %0d (released), less the allocations done",
                   POOL_CUT0 + pending.pool,
                   watch.value[i],
                   watch.at[i],
                   watch.base_words,
                   watch.base_words + watch.rows
                   ));
        if (r == READ_PENDING && watch.first_released() != 0 && watch.at[i] > watch.first_released())
          went_back = 1;
      end
      if (went_back)
        tb_error($sformatf(
                 "FREE_WORDS[%0d] showed the block pending again after its release",
                 POOL_CUT0 + pending.pool
                 ));
      tb_info($sformatf(
              "%s; FREE_WORDS last pending read %0d, first released read %0d",
              round_str(),
              watch.last_pending(),
              watch.first_released()
              ));
      if (watch.first_released() == 0)
        tb_error($sformatf(
                 "the release of block %0d/%0d of pool %0d was not seen in %0d cycles",
                 pending.base,
                 pending.order,
                 pending.pool,
                 RELEASE_LIMIT
                 ));
      else if (watch.first_released() < last_old + LAST_ACL_READ)
        tb_error($sformatf(
                 "block %0d/%0d of pool %0d counted free at cycle %0d: a key accepted at %0d, before the free's epoch, reads until %0d",
                 pending.base,
                 pending.order,
                 pending.pool,
                 watch.first_released(),
                 last_old,
                 last_old + LAST_ACL_READ
                 ));
      if (!watch.pending_after(first.t_first))
        tb_error($sformatf(
                 "%s taken at cycle %0d, after the release of block %0d/%0d (last pending read %0d): the round did not run while the free was pending",
                 cmd_str(
                     first
                 ),
                 first.t_first,
                 pending.base,
                 pending.order,
                 watch.last_pending()
                 ));
      if (watch.pending_after(first.t_done)) n_run_pending++;
      else tb_info($sformatf("%s completed after the release", cmd_str(first)));
    endtask

    // ---- counters -----------------------------------------------------------------------
    task begin_counts();
      wait_for_quiet();
      for (int s = 0; s < NUM_STATUS; s++) begin
        logic [31:0] v;
        env.apb.rd(REG_STATUS_COUNT0 + 12'(4 * s), v);
        count0[s] = v;
      end
      env.apb.wr(REG_IRQ_STATUS, 32'h4);
      foreach (tally.n[s]) tally.n[s] = 0;
    endtask

    // STATUS_COUNT moved by the completions seen; IRQ_STATUS[2] set by one of status >= 3.
    task check_counts(string where);
      logic [31:0] v;
      int unsigned errors;
      wait_for_quiet();
      errors = 0;
      for (int s = 0; s < NUM_STATUS; s++) begin
        env.apb.rd(REG_STATUS_COUNT0 + 12'(4 * s), v);
        if (v - count0[s] != tally.n[s])
          tb_error($sformatf(
                   "%s: STATUS_COUNT[%0d] moved by %0d, %0d completions of status %0d seen",
                   where,
                   s,
                   v - count0[s],
                   tally.n[s],
                   s
                   ));
        if (s >= int'(ST_OUT_OF_MEMORY)) errors += tally.n[s];
      end
      env.apb.rd(REG_IRQ_STATUS, v);
      if (v[2] != (errors != 0))
        tb_error($sformatf(
                 "%s: IRQ_STATUS[2] = %0d after %0d completions of status >= 3", where, v[2], errors
                 ));
      tb_info($sformatf(
              "%s: %0d OK, %0d OUT_OF_MEMORY, %0d BAD_BLOCK completions",
              where,
              tally.n[int'(ST_OK)],
              tally.n[int'(ST_OUT_OF_MEMORY)],
              tally.n[int'(ST_BAD_BLOCK)]
              ));
    endtask

    // Frees the mates the case kept (rounds that took the same pair again keep it once): each
    // is still an exact allocated block.
    task free_mates(ref acl_held_block_t mates[$]);
      bit seen[int unsigned];
      foreach (mates[i]) begin
        ilx_cmd c;
        int unsigned key = mates[i].pool * 65536 + mates[i].base;
        if (mates[i].order > MAX_ORDER || seen.exists(key)) continue;
        seen[key] = 1;
        acl.free(mates[i].pool, mates[i].base, mates[i].order, c);
        acl.wait_cmd(c);
        if (c.status != ST_OK)
          tb_error($sformatf(
                   "ACL_FREE of the kept block %0d/%0d of pool %0d: %s, expected OK",
                   mates[i].base,
                   mates[i].order,
                   mates[i].pool,
                   c.status.name()
                   ));
      end
    endtask

    function void end_report();
      tb_info(
          $sformatf(
          "%0d rounds, %0d first commands completed with the block pending", n_rounds, n_run_pending
          ));
      tb_metric("acl_free_pending_rounds", n_rounds, "info");
    endfunction

    // ---- (a) ACL_REBUILD ----------------------------------------------------------------
    // Behind the free: ACL_REBUILD start of its pool, which completes only after the release
    // (no superblock out of use: data 0), an ACL_ALLOC inside the open rebuild (of an order
    // other than the block's, so that FREE_WORDS tells the release from it), and the end
    // (data 0). Then the pool is filled.
    task rebuild_round(acl_held_block_t blk);
      ilx_cmd start_cmd, alloc_cmd, end_cmd;
      int unsigned base;
      begin_round(blk);
      start_cmd = send(rebuild_beat(blk.pool, 0));
      alloc_cmd = send_alloc(blk.pool, other_order(blk.order));
      end_cmd   = send(rebuild_beat(blk.pool, 1));
      end_round(start_cmd);
      expect_cpl(start_cmd, ST_OK, 0);
      if (watch.pending_after(start_cmd.t_done))
        tb_error($sformatf(
                 "ACL_REBUILD start of pool %0d completed at cycle %0d with block %0d/%0d still on the deferred-free list (FREE_WORDS read after it shows it pending)",
                 blk.pool,
                 start_cmd.t_done,
                 blk.base,
                 blk.order
                 ));
      take_alloc(alloc_cmd, blk.pool, other_order(blk.order), ST_OK, base, "in the open rebuild");
      expect_cpl(end_cmd, ST_OK, 0);
    endtask

    task rebuild_case();
      acl_held_block_t blk, mate, mates[$];
      int unsigned child_base, bucket;
      begin_counts();
      // Rule rows: a leaf bucket in an order-2 block.
      pick_pair(ACL_POOL_RULE, 2, blk, mate);
      mates.push_back(mate);
      load_leaf(TABLE_A, blk.base + 3, 61);
      rebuild_round(blk);
      // Cut bank 0: the table's root row.
      pick_pair(0, 0, blk, mate);
      mates.push_back(mate);
      take(1, 1, child_base);
      take(ACL_POOL_RULE, 0, bucket);
      load_cut(blk.base, child_base, bucket, 62);
      rebuild_round(blk);
      check_epoch("after the rounds");
      check_counts("after the rounds");
      free_mates(mates);
      audit_pool(ACL_POOL_RULE, "after the rebuilds");
      audit_pool(0, "after the rebuilds");
      end_report();
    endtask

    // ---- (b) ACL_CLAIM ------------------------------------------------------------------
    // A free order-2 block beside the pair {blk, mate}, or the pair's parent when none is.
    function acl_held_block_t free_beside(acl_held_block_t blk);
      int unsigned pair = blk.base & ~32'(7);
      int unsigned cand[2];
      cand = '{pair + 8, pair - 4};
      foreach (cand[i])
      if (cand[i] < pool_rows(
              blk.pool
          ) && cand[i] / SUPERBLOCK == blk.base / SUPERBLOCK && acl.held_overlap(
              blk.pool, cand[i], 2
          ) < 0)
        return '{pool: blk.pool, base: cand[i], order: 2};
      return '{pool: blk.pool, base: pair, order: 3};
    endfunction

    // Behind the free, two claims; with `open`, inside a rebuild started before the flip
    // (no superblock out of use) and ended behind the claims. Every claim is BAD_BLOCK and
    // changes nothing: no rebuild open, or a superblock in use.
    task claim_round(bit open, bit parent_too, int unsigned seed, ref acl_held_block_t mates[$]);
      acl_held_block_t blk, mate, other;
      ilx_cmd start_cmd, end_cmd, c1, c2;
      logic [31:0] e;
      pick_pair(ACL_POOL_RULE, 2, blk, mate);
      mates.push_back(mate);
      load_leaf(TABLE_A, blk.base + 3, seed);
      if (open) begin
        wait_for_quiet();
        env.apb.rd(REG_EPOCH, e);
        start_cmd = send(rebuild_beat(ACL_POOL_RULE, 0));
        expect_cpl(start_cmd, ST_OK, 0, int'(e));
      end
      other = free_beside(blk);
      begin_round(blk);
      if (!parent_too) begin
        c1 = send(claim_beat(ACL_POOL_RULE, blk.base, blk.order));  // the pending block
        c2 = send(claim_beat(ACL_POOL_RULE, mate.base, mate.order));  // its held buddy
      end else begin
        c1 = send(claim_beat(ACL_POOL_RULE, blk.base & ~32'(7), 3));  // both of them
        c2 = send(claim_beat(ACL_POOL_RULE, other.base, other.order));  // free, beside
      end
      if (open) end_cmd = send(rebuild_beat(ACL_POOL_RULE, 1));
      end_round(c1);
      expect_cpl(c1, ST_BAD_BLOCK);
      expect_cpl(c2, ST_BAD_BLOCK);
      if (open) expect_cpl(end_cmd, ST_OK, 0);
    endtask

    task claim_case();
      acl_held_block_t mates[$];
      begin_counts();
      claim_round(0, 0, 71, mates);
      claim_round(0, 1, 72, mates);
      claim_round(1, 0, 73, mates);
      claim_round(1, 1, 74, mates);
      check_epoch("after the rounds");
      check_counts("after the rounds");
      free_mates(mates);
      audit_pool(ACL_POOL_RULE, "after the claims");
      end_report();
    endtask

    // ---- (b) a map word that goes bad under the pending release ----------------------------
    // Cut bank 0 root row `blk` and a block the host keeps (`mate`) in one superblock S.
    // The map word of S is broken right after the free's check has read it, so that the
    // release, or a free of a free word of S sent right behind the first, meets the bad
    // word. The interface fixes what follows once S is out of use (a free into it is
    // ECC_ERROR; the start takes it in; a claim reaches only it; the end counts its free
    // words), not what a release that meets a bad word does.
    task claim_ecc_case(bit detect_behind);
      acl_held_block_t blk, mate;
      int unsigned row, child_base, bucket, sb, free_row;
      string map_ram, paths[$];
      ilx_ram_access_t acc[$];
      longint unsigned t_check, t0;
      ilx_cmd detect, start_cmd, claim_cmd, other_cmd, end_cmd;
      logic [31:0] u0, u1, fw;
      ecc_record_t rec;
      bit found;
      begin_counts();
      paths   = ilx_sram_fault_pkg::ram_paths();
      map_ram = "";
      foreach (paths[i])
        if (ilx_sram_fault_pkg::ends_with(
                paths[i], $sformatf("u_alloc.g_pool[%0d].u_map", POOL_CUT0)
            ))
          map_ram = paths[i];
      if (map_ram == "") begin
        tb_error("the allocator map of cut bank 0 is not a macro in this build");
        return;
      end
      take(0, 0, row);
      blk = '{pool: 0, base: row, order: 0};
      take(0, 0, row);
      mate = '{pool: 0, base: row, order: 0};
      sb   = blk.base / SUPERBLOCK;
      if (mate.base / SUPERBLOCK != sb) begin
        tb_error($sformatf(
                 "rows %0d and %0d of cut bank 0 are in two superblocks", blk.base, mate.base));
        return;
      end
      take(1, 1, child_base);
      take(ACL_POOL_RULE, 0, bucket);
      load_cut(blk.base, child_base, bucket, 81);
      free_row = 0;
      for (int unsigned w = sb * SUPERBLOCK; w < (sb + 1) * SUPERBLOCK; w++)
        if (acl.held_overlap(0, w, 0) < 0 && w != blk.base) begin
          free_row = w;
          break;
        end
      env.apb.wr(REG_ECC_FILTER_CLEAR, 32'h3);
      env.apb.rd(REG_ECC_UNCORR_COUNT, u0);
      if (ram_log.watch(map_ram) == 0) tb_error($sformatf("no access tap on %s", map_ram));
      ram_log.clear();
      begin_round(blk);
      // The free's check: its first read of S's map word.
      t_check = 0;
      t0 = tb_cycle;
      while (t_check == 0 && tb_cycle - t0 < 2000) begin
        @(posedge env.vif.clk);
        ram_log.accesses(map_ram, acc);
        foreach (acc[i])
        if (!acc[i].write && acc[i].word == sb && acc[i].cycle >= round_free.t_first) begin
          t_check = acc[i].cycle;
          break;
        end
      end
      if (t_check == 0) begin
        tb_error($sformatf("the free of row %0d read no map word of superblock %0d", blk.base, sb));
        return;
      end
      foreach (acc[i])
        if (acc[i].write && acc[i].word == sb && acc[i].cycle >= round_free.t_first)
          tb_error($sformatf(
                   "map word %0d written at cycle %0d before the release", sb, acc[i].cycle));
      ilx_sram_fault_pkg::flip(map_ram, sb, 5);
      ilx_sram_fault_pkg::flip(map_ram, sb, 64 + 9);
      tb_info($sformatf(
              "map word of superblock %0d read by the free at cycle %0d, broken at %0d",
              sb,
              t_check,
              tb_cycle
              ));
      // A free of a free word of S: right behind the first (it meets the bad word before the
      // release), or once the release has met it.
      if (detect_behind) begin
        detect = send(free_beat(0, free_row, 0));
        end_round(detect, 0);
      end else begin
        end_round(round_free, 0);
        wait_for_quiet();
        detect = send(free_beat(0, free_row, 0));
      end
      ram_log.accesses(map_ram, acc);
      found = 0;
      foreach (acc[i])
        if (!acc[i].write && acc[i].word == sb && acc[i].cycle > t_check + 1) found = 1;
      tb_info($sformatf("map word %0d read again after it was broken: %0d", sb, found));
      ram_log.unwatch_all();
      acl.wait_cmd(detect);
      env.apb.rd(REG_ECC_UNCORR_COUNT, u1);
      if (detect.status == ST_BAD_BLOCK) begin
        // The superblock stayed in use: the release wrote a good word. Nothing the host holds
        // may be lost.
        tb_info("the release rewrote the broken map word; the superblock stayed in use");
        expect_cpl(detect, ST_BAD_BLOCK);
      end else begin
        expect_cpl(detect, ST_ECC_ERROR);
        if (u1 == u0) tb_error("ECC_UNCORR_COUNT did not move after the map word was broken");
        ecc_head_ue(rec);
        if (!rec.valid || rec.ram_id != RAM_ID_MAP0 + POOL_CUT0 || rec.addr != sb)
          tb_error($sformatf(
                   "UE log head: %s, expected RAM %0d address %0d",
                   record_str(
                       rec
                   ),
                   RAM_ID_MAP0 + POOL_CUT0,
                   sb
                   ));
        wait_for_quiet();
        env.apb.rd(reg_free_words(POOL_CUT0), fw);
        if (fw != TB_CUT_DEPTH - SUPERBLOCK - (acl.held_rows[0] - acl.held_in_superblock(0, sb)))
          tb_error($sformatf(
                   "FREE_WORDS[%0d] = %0d with superblock %0d out of use, expected %0d",
                   POOL_CUT0,
                   fw,
                   sb,
                   TB_CUT_DEPTH - SUPERBLOCK - (acl.held_rows[0] - acl.held_in_superblock(
                       0, sb
                   ))
                   ));
        // The start takes S in; a claim reaches it, and only it; the freed row is not claimed
        // (freed before the start), so it comes back free.
        start_cmd = send(rebuild_beat(0, 0));
        expect_cpl(start_cmd, ST_OK, 1);
        claim_cmd = send(claim_beat(0, mate.base, 0));
        expect_cpl(claim_cmd, ST_OK);
        other_cmd = send(claim_beat(0, ((sb + 1) % (TB_CUT_DEPTH / SUPERBLOCK)) * SUPERBLOCK, 0));
        expect_cpl(other_cmd, ST_BAD_BLOCK);
        end_cmd = send(rebuild_beat(0, 1));
        expect_cpl(end_cmd, ST_OK, SUPERBLOCK - acl.held_in_superblock(0, sb));
      end
      check_epoch("after the repair");
      check_counts("after the repair");
      begin
        acl_held_block_t mates[$];
        mates.push_back(mate);
        free_mates(mates);
      end
      audit_pool(0, "after the repair");
      end_report();
    endtask

    task ecc_head_ue(output ecc_record_t rec);
      logic [31:0] h0, h1;
      env.apb.rd(REG_ECC_UE_HEAD0, h0);
      env.apb.rd(REG_ECC_UE_HEAD1, h1);
      rec = '{default: 0};
      rec.valid = h0[31];
      rec.uncorr = h0[30];
      rec.ram_id = h0[29:24];
      rec.syndrome = h0[9:0];
      rec.addr = h1[16:0];
    endtask

    // ---- (c) ACL_FREE of a block that contains or lies inside the pending one ------------
    // Two such frees right behind the first: BAD_BLOCK, nothing changes; the buddy the host
    // keeps is still an exact allocated block at the end.
    task overlap_round(int unsigned order, int unsigned o1, int unsigned off1, int unsigned o2,
                       int unsigned off2, int unsigned seed, ref acl_held_block_t mates[$]);
      acl_held_block_t blk, mate;
      ilx_cmd f1, f2;
      pick_pair(ACL_POOL_RULE, order, blk, mate);
      mates.push_back(mate);
      load_leaf(TABLE_A, blk.base + (1 << order) - 1, seed);
      begin_round(blk);
      // A containing block starts at the block's base rounded down to its size; one inside
      // at the block's base plus an offset.
      f1 = send(
          free_beat(
              ACL_POOL_RULE, (o1 > order) ? blk.base & ~((32'(1) << o1) - 1) : blk.base + off1, o1)
      );
      f2 = send(
          free_beat(
              ACL_POOL_RULE, (o2 > order) ? blk.base & ~((32'(1) << o2) - 1) : blk.base + off2, o2)
      );
      end_round(f1);
      expect_cpl(f1, ST_BAD_BLOCK);
      expect_cpl(f2, ST_BAD_BLOCK);
    endtask

    task overlap_case();
      acl_held_block_t mates[$];
      begin_counts();
      // Order 2 with its buddy held: the pair's block, larger ones, halves and rows inside.
      overlap_round(2, 3, 0, 1, 0, 91, mates);
      overlap_round(2, 4, 0, 0, 3, 92, mates);
      overlap_round(2, 6, 0, 1, 2, 93, mates);
      overlap_round(2, 0, 0, 3, 0, 94, mates);
      // Order 0: the order-1 block with its held buddy, and the superblock.
      overlap_round(0, 1, 0, 6, 0, 95, mates);
      // Order 6, a whole superblock: its halves and rows.
      overlap_round(6, 5, 0, 5, 32, 96, mates);
      overlap_round(6, 0, 0, 3, 8, 97, mates);
      overlap_round(6, 0, 63, 4, 48, 98, mates);
      check_epoch("after the rounds");
      check_counts("after the rounds");
      free_mates(mates);
      audit_pool(ACL_POOL_RULE, "after the overlapping frees");
      end_report();
    endtask

    // ---- (d) ACL_ALLOC of every order ---------------------------------------------------
    // For each order j: a block of order j whose buddy is held, freed behind the flip, then
    // an ACL_ALLOC of order j and one of an order next to it right behind the free: both OK,
    // neither overlapping a held block, nor the freed one before its release.
    task alloc_round(int unsigned order, int unsigned seed, ref acl_held_block_t mates[$]);
      acl_held_block_t blk, mate;
      ilx_cmd a1, a2;
      int unsigned b1, b2;
      pick_pair(ACL_POOL_RULE, order, blk, mate);
      mates.push_back(mate);
      load_leaf(TABLE_A, blk.base + (1 << order) - 1, seed);
      begin_round(blk);
      a1 = send_alloc(ACL_POOL_RULE, order);
      a2 = send_alloc(ACL_POOL_RULE, other_order(order));
      end_round(a1);
      take_alloc(a1, ACL_POOL_RULE, order, ST_OK, b1);
      take_alloc(a2, ACL_POOL_RULE, other_order(order), ST_OK, b2);
    endtask

    // The pool full but for the pending block (order 2). Behind its free: an order-3
    // allocation (no room even after the release: OUT_OF_MEMORY, given once the release is
    // done, as an allocation retries while its pool has a pending block, Ilex-LPM
    // microarchitecture, Allocator); then orders 1 and 0 take three of the freed rows (the
    // block counts as free from its free's completion, so there is room) and order 1 finds
    // no aligned pair left. The rows taken are rewritten at once, as a host would. They
    // leave one row free, so FREE_WORDS tells the release apart from them; the pool's fill
    // takes it.
    task alloc_full_round(ref acl_held_block_t mates[$]);
      acl_held_block_t blk, mate;
      ilx_cmd big, fill[3];
      int unsigned base;
      int unsigned orders[3] = '{1, 0, 1};
      ilx_status_e want  [3] = '{ST_OK, ST_OK, ST_OUT_OF_MEMORY};
      ilx_rule_t   rules [$];
      pick_pair(ACL_POOL_RULE, 2, blk, mate);
      mates.push_back(mate);
      load_leaf(TABLE_A, blk.base + 3, 99);
      // Everything else the pool has.
      for (int order = MAX_ORDER; order >= 0; order--)
        forever begin
          ilx_status_e st;
          acl.alloc(ACL_POOL_RULE, order, st, base);
          if (st != ST_OK || tb_stop_request) break;
        end
      if (acl.held_rows[ACL_POOL_RULE] != TB_RULE_ROWS)
        tb_error($sformatf(
                 "the host holds %0d of %0d rule rows before the free",
                 acl.held_rows[ACL_POOL_RULE],
                 TB_RULE_ROWS
                 ));
      begin_round(blk);
      big = send_alloc(ACL_POOL_RULE, 3);
      foreach (fill[i]) fill[i] = send_alloc(ACL_POOL_RULE, orders[i]);
      end_round(big);
      expect_cpl(big, ST_OUT_OF_MEMORY, -1);
      if (watch.pending_after(big.t_done))
        tb_error($sformatf(
                 "order-3 ACL_ALLOC completed OUT_OF_MEMORY at cycle %0d with block %0d/%0d still pending in its pool",
                 big.t_done,
                 blk.base,
                 blk.order
                 ));
      foreach (fill[i]) begin
        take_alloc(fill[i], ACL_POOL_RULE, orders[i], want[i], base, "the pool's only free rows");
        if (fill[i].status == ST_OK) begin
          if (!overlaps(blk, ACL_POOL_RULE, base, orders[i]))
            tb_error($sformatf(
                     "ACL_ALLOC order %0d returned base %0d outside the freed block %0d/2",
                     orders[i],
                     base,
                     blk.base
                     ));
          make_rules(100 + i, TB_RULES_PER_BUCKET, rules);
          for (int r = 0; r < (1 << orders[i]); r++)
          foreach (rules[b]) acl.write_rule(b, base + r, rules[b]);
        end
      end
      acl.wait_writes();
    endtask

    task alloc_case();
      acl_held_block_t mates[$];
      logic [31:0] fw;
      ilx_status_e st;
      int unsigned base;
      begin_counts();
      for (int order = 0; order <= MAX_ORDER; order++) alloc_round(order, 110 + order, mates);
      alloc_full_round(mates);
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_RULE), fw);
      if (fw != 1) tb_error($sformatf("one rule row left: FREE_WORDS = %0d, expected 1", fw));
      // The last row (of the freed block), then none.
      acl.alloc(ACL_POOL_RULE, 0, st, base);
      if (st != ST_OK || !overlaps(pending, ACL_POOL_RULE, base, 0))
        tb_error($sformatf(
                 "ACL_ALLOC of the last rule row: %s base %0d, expected OK in block %0d/2",
                 st.name(),
                 base,
                 pending.base
                 ));
      acl.alloc(ACL_POOL_RULE, 0, st, base);
      if (st != ST_OUT_OF_MEMORY)
        tb_error($sformatf(
                 "ACL_ALLOC with the rule pool full: %s, expected OUT_OF_MEMORY", st.name()));
      check_epoch("after the rounds");
      check_counts("after the rounds");
      audit_pool(ACL_POOL_RULE, "pool full");
      end_report();
    endtask

    virtual task run();
      acl.track_blocks = 1;  // an ALLOC overlapping a block the host holds is an error
      case (scenario)
        "rebuild": rebuild_case();
        "claim": claim_case();
        "claim_ecc": claim_ecc_case(0);
        "claim_ecc_behind": claim_ecc_case(1);
        "overlap": overlap_case();
        "alloc": alloc_case();
        "alloc_stall": begin
          stall_in_round = 1;
          alloc_case();
        end
        default: tb_error($sformatf("unknown case %s", scenario));
      endcase
    endtask
  endclass

  acl_free_pending_test acl_free_pending_rebuild_inst = new("acl_free_pending_rebuild", "rebuild");
  acl_free_pending_test acl_free_pending_claim_inst = new("acl_free_pending_claim", "claim");
  acl_free_pending_test acl_free_pending_claim_ecc_inst = new(
      "acl_free_pending_claim_ecc", "claim_ecc"
  );
  acl_free_pending_test acl_free_pending_claim_ecc_behind_inst = new(
      "acl_free_pending_claim_ecc_behind", "claim_ecc_behind"
  );
  acl_free_pending_test acl_free_pending_overlap_inst = new("acl_free_pending_overlap", "overlap");
  acl_free_pending_test acl_free_pending_alloc_inst = new("acl_free_pending_alloc", "alloc");
  acl_free_pending_test acl_free_pending_alloc_stall_inst = new(
      "acl_free_pending_alloc_stall", "alloc_stall"
  );
endpackage
