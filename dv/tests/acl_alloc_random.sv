// Random ACL allocator probe at the ports (Ilex-LPM interface, ACL commands, Registers): ALLOC,
// FREE of held, freed, misaligned and unknown blocks, FLIP to trees in held blocks, REBUILD and
// CLAIM against an ownership model; one run adds correctable errors in the allocator maps.
package acl_alloc_random_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import acl_double_free_pkg::*;
  import acl_free_pending_pkg::*;

  localparam int unsigned PROBE_TABLES = 8;  // tables 0..7 carry the probe's trees
  localparam int unsigned MAX_PROBE_OUT = 16;  // allocator, flip and repair commands in flight
  localparam int unsigned CHECK_EVERY = 150;  // steps between quiet checkpoints
  localparam int unsigned SETTLE_LIMIT = 20000;  // cycles a quiet pool gets to release its frees
  localparam int unsigned HIST_DEPTH = 64;  // freed blocks kept for later repeats

  typedef enum {
    BLK_FRESH,    // held, never in a tree: may go into one, or be freed
    BLK_SCRUB,    // held, rows a tree read before are being rewritten
    BLK_LIVE,     // in a table's live tree
    BLK_RETIRED,  // its tree flipped away: may only be freed
    BLK_FREED
  } blk_state_e;

  // A block the design handed out, from its ACL_ALLOC to its release.
  class probe_block;
    int unsigned pool;
    int unsigned base;
    int unsigned order;
    blk_state_e state;
    ilx_cmd alloc_cmd;
    ilx_cmd free_cmd;  // the host's ACL_FREE of it
    ilx_cmd retire_flip;  // the flip that took its tree away (null: no key read it)
    bit reader_known;
    longint unsigned last_reader;  // last key accepted at an epoch whose tree reads it
    longint unsigned released_by;  // a cycle by which it is known released (0: not known)
    bit stable;  // counted in stable_rows: held and settled in FREE_WORDS
    int unsigned scrub_rows[$];  // rows a tree read while it was free, to rewrite
    function int unsigned rows();
      return 1 << order;
    endfunction
    function string str();
      return $sformatf("pool %0d block %0d/%0d", pool, base, order);
    endfunction
  endclass

  typedef enum {
    PC_ALLOC,
    PC_FREE,
    PC_FLIP,
    PC_BAD_FLIP,
    PC_REBUILD_START,
    PC_REBUILD_END,
    PC_CLAIM
  } probe_kind_e;

  // One allocator, flip or repair command of the probe, kept in ACL order.
  class probe_cmd;
    probe_kind_e kind;
    ilx_cmd c;
    int unsigned pool;
    int unsigned base;
    int unsigned order;
    probe_block blk;  // the host's free of a held block
    probe_block retired[$];  // a flip: blocks of the tree it replaces
    string what;
  endclass

  class probe_table;
    probe_block blocks[$];  // of the live tree
    ilx_rule_t rules[$];
  endclass

  typedef class acl_alloc_random_test;

  class probe_listener extends ilx_cpl_listener;
    acl_alloc_random_test test;
    virtual function void on_cpl(ilx_cmd c);
      test.on_probe_cpl(c);
    endfunction
  endclass

  class acl_alloc_random_test extends acl_free_pending_test;
    int unsigned n_steps = 2000;
    probe_listener listener;
    bit probing;  // completions go to the model (the closing pool audit runs without)
    // ---- the design's state in ACL order, from completions ----
    bit used[NUM_ACL_POOLS][TB_CUT_DEPTH];
    probe_block allocated[NUM_ACL_POOLS][int unsigned];
    int unsigned allocated_rows[NUM_ACL_POOLS];
    probe_block unreleased[NUM_ACL_POOLS][$];  // freed, release not yet known
    bit rebuild_open[NUM_ACL_POOLS];
    epoch_t model_epoch;
    probe_cmd acl_order[$];
    // ---- the host ----
    probe_block owned[NUM_ACL_POOLS][int unsigned];
    int unsigned allocs_out[NUM_ACL_POOLS];
    probe_cmd allocs_in_flight[NUM_ACL_POOLS][$];
    int unsigned probe_out;
    probe_table tables[PROBE_TABLES];
    bit touched[NUM_ACL_POOLS][int unsigned];  // rows a tree read, not rewritten since
    probe_block scrub_q[$];
    bit scrubbing;
    acl_held_block_t freed_hist[$];
    bit growing = 1;
    int unsigned oom_seen[NUM_ACL_POOLS];
    int unsigned idle_depth;
    int last_free_pool = -1;
    bit bg_run;
    int unsigned bg_active;
    // ---- FREE_WORDS bounds ----
    int unsigned stable_rows[NUM_ACL_POOLS];
    probe_block moving[NUM_ACL_POOLS][$];
    // ---- counts ----
    int unsigned n_probe;
    int unsigned n_kind[string];
    int unsigned n_reads;
    int unsigned n_reuse;  // allocations into freed blocks not yet known released
    int unsigned n_scrub;
    int unsigned n_window_reads;  // reads while a block freed behind a flip may not count yet
    // ---- correctable map errors (variant "ecc") ----
    string map_path[NUM_ACL_POOLS];  // allocator map RAM of each ACL pool, "" when not found
    longint unsigned flipped_at[NUM_ACL_POOLS][int unsigned];  // word with one bit flipped
    int unsigned n_flips;

    function new(string name, string scenario_i);
      super.new(name, scenario_i);
      max_cycles = 3_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      listener = new();
      listener.test = this;
      env.host.listeners.push_back(listener);
      foreach (tables[t]) tables[t] = new();
      if (scenario == "stall") begin
        env.sink.stall_pct = 60;
        env.sink.burst_max = 16;
      end
      if (scenario == "slot16") begin
        env.sink.stall_pct = 15;
        env.sink.burst_max = 4;
      end
    endfunction

    function void tally_kind(string what);
      if (!n_kind.exists(what)) n_kind[what] = 0;
      n_kind[what]++;
    endfunction

    // ================================================================================
    // Model, updated at each completion (ACL order)
    // ================================================================================
    function probe_block owner_of(int unsigned pool, int unsigned word);
      foreach (allocated[pool][b])
      if (word >= b && word < b + allocated[pool][b].rows()) return allocated[pool][b];
      return null;
    endfunction

    // A free aligned block of `order` (a freed block counts as free before its release).
    function bit has_room(int unsigned pool, int unsigned order);
      int unsigned size = 1 << order;
      for (int unsigned b = 0; b < pool_rows(pool); b += size) begin
        bit clear = 1;
        for (int unsigned w = b; w < b + size; w++)
        if (used[pool][w]) begin
          clear = 0;
          break;
        end
        if (clear) return 1;
      end
      return 0;
    endfunction

    function void expect_status(probe_cmd p, ilx_status_e want);
      if (p.c.status != want)
        tb_error($sformatf(
                 "%s (%s): %s, expected %s", cmd_str(p.c), p.what, p.c.status.name(), want.name()));
    endfunction

    function void expect_epoch(probe_cmd p);
      if (p.c.epoch != model_epoch)
        tb_error($sformatf(
                 "%s (%s): epoch %0d, expected %0d (no visible write since the last flip)",
                 cmd_str(
                     p.c
                 ),
                 p.what,
                 p.c.epoch,
                 model_epoch
                 ));
    endfunction

    function void expect_data(probe_cmd p, int unsigned want);
      if (p.c.data != want)
        tb_error($sformatf("%s (%s): data %0d, expected %0d", cmd_str(p.c), p.what, p.c.data, want));
    endfunction

    // Cycle from which `b` may count as free again: not before its free is taken, nor while
    // a key of an epoch whose tree reads it can still read the ACL banks.
    function longint unsigned earliest_release(probe_block b);
      longint unsigned e = b.free_cmd.t_first;
      if (b.retire_flip != null && !b.reader_known && b.retire_flip.done) begin
        b.last_reader  = accepts.last_before(b.retire_flip.epoch);
        b.reader_known = 1;
      end
      if (b.reader_known && b.last_reader + LAST_ACL_READ > e) e = b.last_reader + LAST_ACL_READ;
      return e;
    endfunction

    function void on_probe_cpl(ilx_cmd c);
      probe_cmd p;
      int found = -1;
      if (!probing || c.aborted) return;
      if (!(c.opcode inside {OP_ACL_ALLOC, OP_ACL_FREE, OP_ACL_FLIP, OP_ACL_REBUILD_CODE,
                              OP_ACL_CLAIM_CODE}))
        return;
      foreach (acl_order[i])
      if (acl_order[i].c == c) begin
        found = i;
        break;
      end
      if (found < 0) begin
        tb_error($sformatf("completion of %s, which the probe did not send", cmd_str(c)));
        return;
      end
      if (found != 0)
        tb_error($sformatf(
                 "%s completed before %0d earlier ACL commands (first: %s): ACL completions come in order",
                 cmd_str(
                     c
                 ),
                 found,
                 cmd_str(
                     acl_order[0].c
                 )
                 ));
      p = acl_order[found];
      acl_order.delete(found);
      probe_out--;
      if (tb_verbose)
        tb_info($sformatf(
                "probe %s pool %0d base %0d order %0d (%s): taken %0d, %s data %0d epoch %0d",
                p.kind.name(),
                p.pool,
                p.base,
                p.order,
                p.what,
                c.t_first,
                c.status.name(),
                c.data,
                c.epoch
                ));
      if (c.cpl_ecc) return;  // checked by the host (none injected)
      if (c.status == ST_ECC_ERROR)
        tb_error($sformatf("%s (%s): ECC_ERROR with no error injected", cmd_str(c), p.what));
      case (p.kind)
        PC_ALLOC: done_alloc(p);
        PC_FREE: done_free(p);
        PC_FLIP: begin
          if (c.status == ST_OK) begin
            if (c.epoch != model_epoch + 1)
              tb_error($sformatf(
                       "ACL_FLIP (%s): epoch %0d, expected %0d", p.what, c.epoch, model_epoch + 1));
            model_epoch = c.epoch;
          end
          expect_data(p, 0);
          foreach (p.retired[i]) begin
            p.retired[i].last_reader  = accepts.last_before(c.epoch);
            p.retired[i].reader_known = 1;
          end
        end
        PC_BAD_FLIP: begin
          expect_status(p, ST_BAD_COMMAND);
          expect_epoch(p);
        end
        PC_REBUILD_START: begin
          expect_epoch(p);
          if (p.pool >= NUM_ACL_POOLS || rebuild_open[p.pool]) expect_status(p, ST_BAD_COMMAND);
          else begin
            expect_status(p, ST_OK);
            expect_data(p, 0);  // no superblock out of use
            rebuild_open[p.pool] = 1;
            // It waited for every free of the pool on the deferred-free list.
            foreach (unreleased[p.pool][i])
            if (unreleased[p.pool][i].released_by == 0) unreleased[p.pool][i].released_by = c.t_done;
            unreleased[p.pool].delete();
          end
        end
        PC_REBUILD_END: begin
          expect_epoch(p);
          if (p.pool >= NUM_ACL_POOLS || !rebuild_open[p.pool]) expect_status(p, ST_BAD_COMMAND);
          else begin
            expect_status(p, ST_OK);
            expect_data(p, 0);
            rebuild_open[p.pool] = 0;
          end
        end
        PC_CLAIM: begin
          // No superblock is out of use: every claim is BAD_BLOCK, rebuild open or not.
          expect_epoch(p);
          expect_status(p, ST_BAD_BLOCK);
          expect_data(p, 0);
        end
        default: ;
      endcase
    endfunction

    function void done_alloc(probe_cmd p);
      ilx_cmd c = p.c;
      int unsigned base, size;
      bit room;
      probe_block b;
      if (p.pool >= NUM_ACL_POOLS || p.order > MAX_ORDER) begin
        expect_status(p, ST_BAD_COMMAND);
        expect_epoch(p);
        return;
      end
      foreach (allocs_in_flight[p.pool][i])
      if (allocs_in_flight[p.pool][i] == p) begin
        allocs_in_flight[p.pool].delete(i);
        break;
      end
      allocs_out[p.pool]--;
      expect_epoch(p);
      room = has_room(p.pool, p.order);
      if (c.status == ST_OUT_OF_MEMORY) begin
        oom_seen[p.pool]++;
        tally_kind("alloc OUT_OF_MEMORY");
        if (room)
          tb_error($sformatf(
                   "%s: OUT_OF_MEMORY, but the pool has a free aligned block of that order (%0d of %0d rows held, freed blocks count as free)",
                   cmd_str(
                       c
                   ),
                   allocated_rows[p.pool],
                   pool_rows(
                       p.pool
                   )
                   ));
        return;
      end
      if (c.status != ST_OK) begin
        expect_status(p, room ? ST_OK : ST_OUT_OF_MEMORY);
        return;
      end
      tally_kind("alloc OK");
      base = c.data;
      size = 1 << p.order;
      if (!room)
        tb_error($sformatf("%s: OK with no free aligned block of that order in the model", cmd_str(c)));
      if (base % size != 0 || base + size > pool_rows(p.pool)) begin
        tb_error($sformatf("%s returned base %0d: not an aligned block of the pool", cmd_str(c), base));
        return;
      end
      for (int unsigned w = base; w < base + size; w++)
      if (used[p.pool][w]) begin
        probe_block o = owner_of(p.pool, w);
        tb_error($sformatf(
                 "%s returned base %0d: row %0d lies in %s, which the host holds (taken cycle %0d)",
                 cmd_str(
                     c
                 ),
                 base,
                 w,
                 o.str(),
                 o.alloc_cmd.t_done
                 ));
        return;
      end
      // Freed blocks it overlaps have been released.
      for (int i = unreleased[p.pool].size() - 1; i >= 0; i--) begin
        probe_block q = unreleased[p.pool][i];
        if (q.base < base + size && base < q.base + q.rows()) begin
          longint unsigned earliest = earliest_release(q);
          n_reuse++;
          if (c.t_done <= earliest)
            tb_error($sformatf(
                     "%s returned base %0d at cycle %0d, inside %s freed at cycle %0d: keys of an epoch that reads it were accepted until %0d and read the ACL banks until %0d",
                     cmd_str(
                         c
                     ),
                     base,
                     c.t_done,
                     q.str(),
                     q.free_cmd.t_done,
                     q.last_reader,
                     earliest
                     ));
          if (q.released_by == 0) q.released_by = c.t_done;
          unreleased[p.pool].delete(i);
        end
      end
      b = new();
      b.pool = p.pool;
      b.base = base;
      b.order = p.order;
      b.alloc_cmd = c;
      for (int unsigned w = base; w < base + size; w++) begin
        used[p.pool][w] = 1;
        if (touched[p.pool].exists(w)) b.scrub_rows.push_back(w);
      end
      allocated[p.pool][base] = b;
      allocated_rows[p.pool] += size;
      owned[p.pool][base] = b;
      moving[p.pool].push_back(b);
      if (b.scrub_rows.size() != 0) begin
        b.state = BLK_SCRUB;
        scrub_q.push_back(b);
      end else b.state = BLK_FRESH;
    endfunction

    function void done_free(probe_cmd p);
      ilx_status_e want;
      probe_block b;
      expect_epoch(p);
      if (p.pool >= NUM_ACL_POOLS || p.order > MAX_ORDER || p.base >= pool_rows(p.pool))
        want = ST_BAD_COMMAND;
      else if (allocated[p.pool].exists(p.base) && allocated[p.pool][p.base].order == p.order)
        want = ST_OK;
      else want = ST_BAD_BLOCK;
      tally_kind($sformatf("free %s", want.name()));
      if (p.blk != null && want != ST_OK)
        tb_error($sformatf("probe: the host's %s found no such block in the model", cmd_str(p.c)));
      if (p.blk == null && want == ST_OK)
        tb_error($sformatf(
                 "probe: %s (%s) meant to fail names an allocated block", cmd_str(p.c), p.what));
      expect_status(p, want);
      expect_data(p, 0);
      if (want != ST_OK || p.c.status != ST_OK) return;
      b = allocated[p.pool][p.base];
      allocated[p.pool].delete(p.base);
      allocated_rows[p.pool] -= b.rows();
      for (int unsigned w = b.base; w < b.base + b.rows(); w++) used[p.pool][w] = 0;
      unreleased[p.pool].push_back(b);
    endfunction

    // ================================================================================
    // FREE_WORDS: each read between the rows surely held and the rows possibly held
    // ================================================================================
    function void settle(int unsigned pool, longint unsigned t);
      for (int i = moving[pool].size() - 1; i >= 0; i--) begin
        probe_block b = moving[pool][i];
        if (b.free_cmd == null && b.alloc_cmd.t_done + READ_LAG <= t) begin
          stable_rows[pool] += b.rows();
          b.stable = 1;
          moving[pool].delete(i);
        end else if (b.free_cmd != null && b.released_by != 0 && b.released_by + READ_LAG <= t)
          moving[pool].delete(i);
      end
    endfunction

    longint unsigned window_read;
    function void judge(int unsigned pool, int unsigned value, longint unsigned t, string where);
      longint unsigned sure, most, init;
      settle(pool, t);
      sure = stable_rows[pool];
      most = stable_rows[pool];
      foreach (moving[pool][i]) begin
        probe_block b = moving[pool][i];
        if (b.released_by != 0 && b.released_by + READ_LAG <= t) continue;
        most += b.rows();
        if (b.alloc_cmd.t_done + READ_LAG > t) continue;
        if (b.free_cmd != null && b.free_cmd.accepted) begin
          if (t >= earliest_release(b)) continue;
          if (b.reader_known && window_read != tb_cycle) begin
            window_read = tb_cycle;
            n_window_reads++;
          end
        end
        sure += b.rows();
      end
      foreach (allocs_in_flight[pool][i])
      if (allocs_in_flight[pool][i].c.accepted && allocs_in_flight[pool][i].c.t_first <= t)
        most += 1 << allocs_in_flight[pool][i].order;
      init = init_free_words(POOL_CUT0 + pool);
      n_reads++;
      if (value > init - sure) begin
        string held = "";
        foreach (moving[pool][i])
        if (moving[pool][i].free_cmd != null && moving[pool][i].released_by == 0)
          held = {
            held,
            $sformatf(
                " %0d/%0d (free taken %0d, earliest release %0d)",
                moving[pool][i].base,
                moving[pool][i].order,
                moving[pool][i].free_cmd.t_first,
                moving[pool][i].free_cmd.accepted ? earliest_release(moving[pool][i]) : 0
            )
          };
        tb_error($sformatf(
                 "%s: FREE_WORDS[%0d] read %0d at cycle %0d, above %0d: %0d rows surely held (freed blocks not yet released:%s)",
                 where,
                 POOL_CUT0 + pool,
                 value,
                 t,
                 init - sure,
                 sure,
                 held
                 ));
      end
      if (value + most < init)
        tb_error($sformatf(
                 "%s: FREE_WORDS[%0d] read %0d at cycle %0d, below %0d: at most %0d rows held or pending",
                 where,
                 POOL_CUT0 + pool,
                 value,
                 t,
                 init - most,
                 most
                 ));
    endfunction

    // Back-to-back reads, half of them of the pool freed into last.
    task watch_free_words();
      int unsigned pool = 0;
      bg_active++;
      while (bg_run) begin
        logic [31:0] v;
        int unsigned p;
        p = (last_free_pool >= 0 && tb_chance(50)) ? last_free_pool : pool;
        pool = (pool + 1) % NUM_ACL_POOLS;
        env.apb.rd(reg_free_words(POOL_CUT0 + p), v);
        judge(p, v, tb_cycle, "under traffic");
        if (tb_chance(20)) env.wait_cycles(tb_rand(1, 6));
      end
      bg_active--;
    endtask

    // Quiet point: every command complete; each pool's freed blocks must come back in
    // FREE_WORDS, which then equals the rows not held.
    task checkpoint(string where);
      bit hold = env.sink.hold;
      wait_probe_idle();
      env.sink.hold = 0;
      for (int p = 0; p < int'(NUM_ACL_POOLS); p++) begin
        logic [31:0] v;
        int unsigned want = init_free_words(POOL_CUT0 + p) - allocated_rows[p];
        longint unsigned t0 = tb_cycle;
        do begin
          env.apb.rd(reg_free_words(POOL_CUT0 + p), v);
          judge(p, v, tb_cycle, where);
        end while (v != want && tb_cycle - t0 < SETTLE_LIMIT && !tb_stop_request);
        if (v != want) begin
          tb_error($sformatf(
                   "%s: FREE_WORDS[%0d] = %0d after %0d quiet cycles, expected %0d (%0d rows held, %0d freed blocks not counted again)",
                   where,
                   POOL_CUT0 + p,
                   v,
                   SETTLE_LIMIT,
                   want,
                   allocated_rows[p],
                   unreleased[p].size()
                   ));
          foreach (unreleased[p][i])
          tb_info($sformatf(
                  "  freed, not seen released: %s, free done cycle %0d",
                  unreleased[p][i].str(),
                  unreleased[p][i].free_cmd.t_done
                  ));
        end
        foreach (unreleased[p][i])
        if (unreleased[p][i].released_by == 0) unreleased[p][i].released_by = tb_cycle;
        unreleased[p].delete();
      end
      env.sink.hold = hold;
    endtask

    // ================================================================================
    // Host: sending
    // ================================================================================
    task wait_room();
      while (probe_out >= MAX_PROBE_OUT) @(posedge env.vif.clk);
    endtask

    task wait_probe_idle();
      while (probe_out != 0 || scrub_q.size() != 0 || scrubbing) @(posedge env.vif.clk);
      env.host.wait_idle();
    endtask

    function probe_cmd track(probe_kind_e kind, ilx_cmd c, int unsigned pool, int unsigned base,
                             int unsigned order, string what);
      probe_cmd p = new();
      p.kind = kind;
      p.c = c;
      p.pool = pool;
      p.base = base;
      p.order = order;
      p.what = what;
      acl_order.push_back(p);
      probe_out++;
      n_probe++;
      return p;
    endfunction

    task probe_alloc(int unsigned pool, int unsigned order, string what, output probe_cmd p);
      wait_room();
      p = track(PC_ALLOC, send(alloc_beat(pool, order)), pool, 0, order, what);
      if (pool < NUM_ACL_POOLS && order <= MAX_ORDER) begin
        allocs_out[pool]++;
        allocs_in_flight[pool].push_back(p);
      end
    endtask

    task probe_free(int unsigned pool, int unsigned base, int unsigned order, probe_block blk,
                   string what);
      probe_cmd p;
      wait_room();
      p = track(PC_FREE, send(free_beat(pool, base, order)), pool, base, order, what);
      p.blk = blk;
      if (pool < NUM_ACL_POOLS) last_free_pool = pool;
    endtask

    // The host's free of a block it holds (not in a live tree).
    task free_held(probe_block b, string what);
      wait_room();  // no time passes from here to the send: the block leaves stable_rows with it
      owned[b.pool].delete(b.base);
      b.state = BLK_FREED;
      if (b.stable) begin
        stable_rows[b.pool] -= b.rows();
        b.stable = 0;
        moving[b.pool].push_back(b);
      end
      probe_free(b.pool, b.base, b.order, b, what);
      b.free_cmd = acl_order[$].c;
      freed_hist.push_back('{pool: b.pool, base: b.base, order: b.order});
      if (freed_hist.size() > HIST_DEPTH) void'(freed_hist.pop_front());
    endtask

    function int unsigned pick_pool();
      int unsigned r = tb_rand(0, 99);
      if (r < 40) return ACL_POOL_RULE;
      if (r < 65) return 0;
      return tb_rand(1, 5);
    endfunction

    // A held block in `state` (any pool when pool < 0), or null.
    function probe_block pick_owned(int pool, blk_state_e state, bit any_state = 0);
      probe_block c[$];
      for (int p = 0; p < int'(NUM_ACL_POOLS); p++)
      if (pool < 0 || p == pool)
        foreach (owned[p][b])
        if (any_state || owned[p][b].state == state) c.push_back(owned[p][b]);
      if (c.size() == 0) return null;
      return c[tb_rand(0, c.size() - 1)];
    endfunction

    function probe_block pick_freeable();
      probe_block c[$];
      for (int p = 0; p < int'(NUM_ACL_POOLS); p++)
      foreach (owned[p][b])
      if (owned[p][b].state inside {BLK_FRESH, BLK_RETIRED}) c.push_back(owned[p][b]);
      if (c.size() == 0) return null;
      return c[tb_rand(0, c.size() - 1)];
    endfunction

    // ---- steps ----------------------------------------------------------------------
    task do_alloc();
      probe_cmd p;
      probe_alloc(pick_pool(), tb_rand(0, MAX_ORDER), "random", p);
      tally_kind("alloc sent");
    endtask

    // A free of a held block; with `again`, the same free right behind it (BAD_BLOCK).
    task do_free(bit again);
      probe_block b = pick_freeable();
      if (b == null) begin
        do_alloc();
        return;
      end
      free_held(b, (b.state == BLK_RETIRED) ? "held, tree flipped away" : "held");
      if (again) probe_free(b.pool, b.base, b.order, null, "the same free right behind");
    endtask

    // A block freed earlier, sent again: BAD_BLOCK unless the pool gave it back to the host,
    // so only while no allocation of the pool is in flight and the host does not hold it.
    task do_free_later();
      acl_held_block_t h;
      if (freed_hist.size() == 0) return;
      h = freed_hist[tb_rand(0, freed_hist.size() - 1)];
      if (allocs_out[h.pool] != 0) return;
      if (owned[h.pool].exists(h.base) && owned[h.pool][h.base].order == h.order) return;
      probe_free(h.pool, h.base, h.order, null, "freed earlier");
    endtask

    // A free that must be BAD_BLOCK: inside the pool and no exact allocated block (sent
    // only while no allocation of the pool is in flight). A block running past the pool's
    // end is left out: the specification names only a base past the pool.
    task bad_free(int unsigned pool, int unsigned base, int unsigned order, string what);
      if (base + (1 << order) > pool_rows(pool)) return;
      if (allocated[pool].exists(base) && allocated[pool][base].order == order) return;
      probe_free(pool, base, order, null, what);
    endtask

    // Frees of anything but an exact allocated block, and fields out of range.
    task do_bad_free();
      int unsigned kind = tb_rand(0, 5);
      int unsigned pool = pick_pool();
      probe_block o;
      if (kind == 5) begin
        case (tb_rand(0, 2))
          0: probe_free(7, tb_rand(0, 4095), tb_rand(0, 7), null, "pool 7");
          1: probe_free(pool, tb_rand(0, 4095) & ~32'h7F, 7, null, "order 7");
          default:
          probe_free(ACL_POOL_RULE, tb_rand(TB_RULE_ROWS, 4095), tb_rand(0, MAX_ORDER), null,
                    "base past the rule rows");
        endcase
        return;
      end
      if (allocs_out[pool] != 0) return;
      o = pick_owned(pool, BLK_FRESH, 1);
      if (kind == 4 || o == null) begin
        // Aligned, and no row allocated (freed blocks not yet released count as free).
        for (int i = 0; i < 20; i++) begin
          int unsigned order = tb_rand(0, MAX_ORDER);
          int unsigned base = tb_rand(0, pool_rows(pool) - 1) & ~((32'(1) << order) - 1);
          bit clear = 1;
          for (int unsigned w = base; w < base + (1 << order); w++) if (used[pool][w]) clear = 0;
          if (clear) begin
            probe_free(pool, base, order, null, "no row allocated");
            return;
          end
        end
        return;
      end
      case (kind)
        0:
        if (o.order > 0)
          bad_free(pool, o.base + tb_rand(1, o.rows() - 1), o.order, "misaligned in a held block");
        else bad_free(pool, o.base, o.order + 1, "order-1 block over a held row");
        1: begin
          int unsigned up = (o.order == MAX_ORDER) ? MAX_ORDER : tb_rand(o.order + 1, MAX_ORDER);
          if (up == o.order) bad_free(pool, o.base + 1, o.order, "misaligned in a held block");
          else
            bad_free(pool, o.base & ~((32'(1) << up) - 1), up,
                      "a larger block around a held one");
        end
        2:
        if (o.order > 0) begin
          int unsigned down = tb_rand(0, o.order - 1);
          bad_free(pool, o.base + (tb_rand(0, (o.rows() >> down) - 1) << down), down,
                    "a smaller block inside a held one");
        end else bad_free(pool, o.base + 1, 0, "the row after a held row");
        default:
        bad_free(pool, o.base, (o.order + tb_rand(1, MAX_ORDER)) % (MAX_ORDER + 1),
                  "a held base with another order");
      endcase
    endtask

    // A block for a tree: a fresh one of the pool, else a new allocation (null when none).
    task fresh_block(int unsigned pool, output probe_block b);
      probe_cmd p;
      b = pick_owned(pool, BLK_FRESH);
      if (b != null) return;
      probe_alloc(pool, (pool == ACL_POOL_RULE) ? tb_rand(0, MAX_ORDER) : tb_rand(0, 2), "for a tree",
                 p);
      acl.wait_cmd(p.c);
      if (p.c.status != ST_OK) return;
      if (owned[pool].exists(p.c.data) && owned[pool][p.c.data].state == BLK_FRESH)
        b = owned[pool][p.c.data];
    endtask

    // Table t to a new root: an empty one, a leaf in a held rule block, or a cut root in a
    // held cut-bank-0 block whose leaf names a bucket in a held rule block. The old tree's
    // blocks are retired, and with `free_behind` freed right behind the flip.
    task change_table(int unsigned t, int unsigned kind, bit free_behind);
      ilx_acl_root_t root;
      ilx_rule_t rules[$], aim_rules[$];
      probe_block rb, cb, old[$];
      probe_cmd p;
      ilx_cmd fc;
      string what;
      root = '0;
      root.valid = 1;
      root.kind = ACL_KIND_EMPTY;
      root.default_action = ACTION_W'(tb_rand(0, 65535));
      what = "to an empty root";
      if (kind != 0) fresh_block(ACL_POOL_RULE, rb);
      if (kind == 2 && rb != null) fresh_block(0, cb);
      if (kind == 2 && rb != null && cb != null) begin
        int unsigned bucket = rb.base + tb_rand(0, rb.rows() - 1);
        int unsigned row = cb.base + tb_rand(0, cb.rows() - 1);
        ilx_cut_node_t node;
        write_bucket(bucket, tb_rand(1, 1 << 30), rules);
        node = '0;
        node.kind = ACL_KIND_LEAF;
        node.child_base = CUT_PTR_W'(bucket);
        acl.write_node(0, row, node);
        root.kind = ACL_KIND_CUT;
        root.row = CUT_PTR_W'(row);
        touched[ACL_POOL_RULE][bucket] = 1;
        touched[0][row] = 1;
        rb.state = BLK_LIVE;
        cb.state = BLK_LIVE;
        what = $sformatf("to a cut root at cut row %0d, bucket %0d", row, bucket);
      end else if (kind != 0 && rb != null) begin
        int unsigned bucket = rb.base + tb_rand(0, rb.rows() - 1);
        write_bucket(bucket, tb_rand(1, 1 << 30), rules);
        root.kind = ACL_KIND_LEAF;
        root.row = CUT_PTR_W'(bucket);
        touched[ACL_POOL_RULE][bucket] = 1;
        rb.state = BLK_LIVE;
        cb = null;
        what = $sformatf("to a leaf root at bucket %0d", bucket);
      end else begin
        rb = null;
        cb = null;
      end
      old = tables[t].blocks;
      aim_rules = tables[t].rules;
      foreach (rules[i]) aim_rules.push_back(rules[i]);
      acl_keys.aim(t, aim_rules);
      wait_room();
      acl.flip(t, root, rules, fc);
      p = track(PC_FLIP, fc, 0, 0, 0, $sformatf("table %0d %s", t, what));
      tally_kind("flip");
      tables[t].blocks.delete();
      if (rb != null) tables[t].blocks.push_back(rb);
      if (cb != null) tables[t].blocks.push_back(cb);
      tables[t].rules = rules;
      foreach (old[i]) begin
        old[i].state = BLK_RETIRED;
        old[i].retire_flip = fc;
        p.retired.push_back(old[i]);
      end
      if (free_behind) foreach (old[i]) free_held(old[i], "right behind the flip of its tree");
    endtask

    task do_table_change();
      int unsigned r = tb_rand(0, 99);
      change_table(tb_rand(0, PROBE_TABLES - 1), (r < 30) ? 0 : (r < 75) ? 1 : 2, tb_chance(75));
    endtask

    task idle_keys(int unsigned cycles);
      idle_depth++;
      env.keys.enabled = 0;
      env.wait_cycles(cycles);
      idle_depth--;
      if (idle_depth == 0) env.keys.enabled = 1;
    endtask

    // Several tables flipped to empty roots back to back, their blocks freed behind each
    // flip and allocations of the same pools and orders right behind, often with the keys
    // stopping as the flips go in, so that releases wait on keys already in flight.
    task do_flip_burst();
      int unsigned n = tb_rand(2, 4);
      int unsigned pick[$];
      probe_block freed[$];
      for (int t = 0; t < int'(PROBE_TABLES); t++)  // tables with a live tree first
      if (tables[t].blocks.size() != 0) pick.push_front(t);
      else pick.push_back(t);
      for (int i = 0; i < int'(n); i++) begin
        int unsigned t = pick[i];
        foreach (tables[t].blocks[j]) freed.push_back(tables[t].blocks[j]);
        change_table(t, 0, 1);
      end
      foreach (freed[i]) begin
        probe_cmd p;
        probe_alloc(freed[i].pool, freed[i].order, "right behind a flip burst", p);
      end
      if (tb_chance((scenario == "slot16") ? 10 : 60))
        fork
          idle_keys(tb_rand(20, 300));
        join_none
      tally_kind("flip burst");
    endtask

    // ACL_REBUILD and ACL_CLAIM with no superblock out of use: the start and end complete OK
    // with data 0, every claim BAD_BLOCK; a second start, an end without a start and pool 7
    // complete BAD_COMMAND.
    task do_repair();
      int unsigned pool = pick_pool();
      probe_cmd p;
      int unsigned r = tb_rand(0, 99);
      if (r < 15) begin
        p = track(PC_CLAIM, send(claim_beat(pool, tb_rand(0, pool_rows(pool) - 1), 0)), pool, 0, 0,
                  "no rebuild open");
        return;
      end
      if (r < 25) begin
        p = track(PC_REBUILD_END, send(rebuild_beat(pool, 1)), pool, 0, 0, "no rebuild open");
        return;
      end
      if (r < 30) begin
        p = track(PC_REBUILD_START, send(rebuild_beat(7, 0)), 7, 0, 0, "pool 7");
        return;
      end
      wait_room();
      p = track(PC_REBUILD_START, send(rebuild_beat(pool, 0)), pool, 0, 0, "start");
      repeat (tb_rand(0, 3)) begin
        probe_block o = pick_owned(pool, BLK_FRESH, 1);
        int unsigned order = tb_rand(0, MAX_ORDER);
        int unsigned base = (o != null && tb_chance(60)) ? o.base :
            tb_rand(0, pool_rows(pool) - 1) & ~((32'(1) << order) - 1);
        if (o != null && base == o.base) order = o.order;
        wait_room();
        p = track(PC_CLAIM, send(claim_beat(pool, base, order)), pool, base, order,
                  "rebuild open, superblock in use");
      end
      if (tb_chance(50)) do_alloc();
      if (tb_chance(30)) begin
        wait_room();
        p = track(PC_REBUILD_START, send(rebuild_beat(pool, 0)), pool, 0, 0, "second start");
      end
      wait_room();
      p = track(PC_REBUILD_END, send(rebuild_beat(pool, 1)), pool, 0, 0, "end");
      tally_kind("rebuild");
    endtask

    task do_bad_alloc_or_flip();
      probe_cmd p;
      ilx_acl_root_t root;
      case (tb_rand(0, 3))
        0: probe_alloc(7, tb_rand(0, 7), "pool 7", p);
        1: probe_alloc(pick_pool(), 7, "order 7", p);
        2: begin
          root = '0;
          root.valid = 1;
          root.kind = ACL_KIND_LEAF;
          root.row = CUT_PTR_W'(tb_rand(TB_RULE_ROWS, 4095));
          wait_room();
          p = track(PC_BAD_FLIP, send(flip_beat(tb_rand(0, PROBE_TABLES - 1), root)), 0, 0, 0,
                    "leaf root past the rule rows");
        end
        default: begin
          root = ilx_acl_root_t'({1'b1, 2'b11, 12'(tb_rand(0, 4095)), 16'(tb_rand(0, 65535))});
          wait_room();
          p = track(PC_BAD_FLIP, send(flip_beat(tb_rand(0, PROBE_TABLES - 1), root)), 0, 0, 0,
                    "root of kind 3");
        end
      endcase
      tally_kind("bad alloc or flip");
    endtask

    // One pool allocated to OUT_OF_MEMORY at order 0 (or a bound of allocations).
    task do_fill();
      int unsigned pool = pick_pool();
      int unsigned oom0 = oom_seen[pool];
      for (int i = 0; i < 300 && !tb_stop_request; i++) begin
        probe_cmd p;
        int unsigned order = (i % 4 == 3) ? 0 : tb_rand(0, MAX_ORDER);
        probe_alloc(pool, order, "filling the pool", p);
        if (order == 0) begin
          acl.wait_cmd(p.c);
          if (p.c.status == ST_OUT_OF_MEMORY) break;
        end
      end
      tally_kind("fill");
    endtask

    // Frees of a share of the blocks a pool holds outside live trees.
    task do_drain();
      int unsigned pool = pick_pool();
      int unsigned pct = tb_rand(30, 90);
      probe_block c[$];
      foreach (owned[pool][b])
      if (owned[pool][b].state inside {BLK_FRESH, BLK_RETIRED}) c.push_back(owned[pool][b]);
      foreach (c[i]) if (tb_chance(pct)) free_held(c[i], "draining the pool");
      tally_kind("drain");
    endtask

    task step();
      int unsigned r = tb_rand(0, 99);
      int unsigned alloc_w = growing ? 34 : 12;
      int unsigned free_w = growing ? 14 : 36;
      int unsigned burst_w = (scenario == "slot16") ? 12 : 4;
      if (r < alloc_w) do_alloc();
      else if (r < alloc_w + free_w) do_free(0);
      else if (r < 52) do_free(1);
      else if (r < 56) do_free_later();
      else if (r < 63) do_bad_free();
      else if (r < 63 + burst_w) do_flip_burst();
      else if (r < 84) do_table_change();
      else if (r < 87) do_repair();
      else if (r < 89) do_bad_alloc_or_flip();
      else if (r < 90) do_fill();
      else if (r < 92) do_drain();
      else if (r < 95) env.wait_cycles(tb_rand(1, 40));
      else do_alloc();
    endtask

    // ================================================================================
    // Background: rewrites of rows a tree read, traffic, FREE_WORDS reads
    // ================================================================================
    task scrubber();
      bg_active++;
      while (bg_run || scrub_q.size() != 0) begin
        probe_block b;
        if (scrub_q.size() == 0) begin
          @(posedge env.vif.clk);
          continue;
        end
        scrubbing = 1;
        b = scrub_q.pop_front();
        foreach (b.scrub_rows[i]) begin
          int unsigned row = b.scrub_rows[i];
          if (!touched[b.pool].exists(row)) continue;
          touched[b.pool].delete(row);
          n_scrub++;
          if (b.pool == ACL_POOL_RULE) begin
            ilx_rule_t rules[$];
            write_bucket(row, tb_rand(1, 1 << 30), rules);
          end else acl.write_node(b.pool, row, '0);
        end
        if (b.state == BLK_SCRUB) b.state = BLK_FRESH;
        scrubbing = 0;
      end
      bg_active--;
    endtask

    task traffic();
      bg_active++;
      while (bg_run) begin
        env.wait_cycles(tb_rand(200, 3000));
        if (!bg_run) break;
        if (tb_chance(40))
          fork
            idle_keys(tb_rand(10, 400));
          join_none
        if (scenario == "stall") begin
          env.sink.stall_pct = tb_rand(30, 85);
          env.sink.burst_max = tb_rand(1, 16);
          if (tb_chance(15)) begin
            env.sink.hold = 1;
            env.wait_cycles(tb_rand(50, 600));
            env.sink.hold = 0;
          end
        end
        if (scenario == "slot16" && tb_chance(20)) set_slot_ratio(tb_chance(70) ? 16 : 64);
      end
      bg_active--;
    endtask

    // One bit at a time in a map word (a superblock): a word gets another only after a write
    // has been seen to it since, so that every error stays correctable. Correctable errors
    // change no answer (interface specification, Errors on lookup; ECC log).
    function void find_maps();
      int unsigned found = 0;
      for (int p = 0; p < int'(NUM_ACL_POOLS); p++) begin
        string paths[$];
        string suffix = $sformatf("u_alloc.g_pool[%0d].u_map", POOL_CUT0 + p);
        paths = ilx_sram_fault_pkg::find_ram(suffix);
        if (paths.size() == 0) paths = ilx_sram_fault_pkg::find_flop_ram(suffix);
        map_path[p] = "";
        if (paths.size() != 1 || ram_log.watch(paths[0]) == 0) begin
          tb_info($sformatf("pool %0d: no allocator map RAM with an access tap, not flipped", p));
          continue;
        end
        map_path[p] = paths[0];
        found++;
      end
      if (found == 0) tb_error("no ACL allocator map RAM found to flip bits in");
    endfunction

    task flipper();
      bg_active++;
      while (bg_run) begin
        int unsigned p, word;
        env.wait_cycles(tb_rand(100, 800));
        for (int q = 0; q < int'(NUM_ACL_POOLS); q++)
        if (map_path[q] != "") begin
          ilx_ram_access_t acc[$];
          ram_log.accesses(map_path[q], acc);
          foreach (acc[i])
          if (acc[i].write && flipped_at[q].exists(acc[i].word) &&
              acc[i].cycle > flipped_at[q][acc[i].word] + 2)
            flipped_at[q].delete(acc[i].word);
        end
        ram_log.clear();
        p = tb_rand(0, NUM_ACL_POOLS - 1);
        word = tb_rand(0, pool_rows(p) / SUPERBLOCK - 1);
        if (map_path[p] == "" || flipped_at[p].exists(word)) continue;
        ilx_sram_fault_pkg::flip(map_path[p], word, tb_rand(0, 127));
        flipped_at[p][word] = tb_cycle;
        n_flips++;
      end
      bg_active--;
    endtask

    // ================================================================================
    // Run
    // ================================================================================
    task give_back_all();
      probe_block b;
      for (int t = 0; t < int'(PROBE_TABLES); t++) change_table(t, 0, 1);
      wait_probe_idle();
      forever begin
        b = pick_freeable();
        if (b == null) break;
        free_held(b, "closing");
      end
      wait_probe_idle();
      for (int p = 0; p < int'(NUM_ACL_POOLS); p++)
      if (owned[p].size() != 0) tb_error($sformatf("pool %0d: %0d blocks left held", p, owned[p].size()));
    endtask

    virtual task run();
      logic [31:0] v;
      begin_counts();
      if (scenario == "slot16") set_slot_ratio(16);
      if (scenario == "ecc") find_maps();
      probing = 1;
      bg_run = 1;
      fork
        watch_free_words();
        scrubber();
        traffic();
      join_none
      if (scenario == "ecc")
        fork
          flipper();
        join_none
      for (int s = 0; s < int'(n_steps) && !tb_stop_request; s++) begin
        step();
        if (s % CHECK_EVERY == CHECK_EVERY - 1) begin
          checkpoint($sformatf("checkpoint after step %0d", s + 1));
          growing = !growing;
          tb_info($sformatf(
                  "step %0d: %0d probe commands, %0d FREE_WORDS reads, rows held %0d/%0d/%0d/%0d/%0d/%0d/%0d",
                  s + 1,
                  n_probe,
                  n_reads,
                  allocated_rows[0],
                  allocated_rows[1],
                  allocated_rows[2],
                  allocated_rows[3],
                  allocated_rows[4],
                  allocated_rows[5],
                  allocated_rows[6]
                  ));
        end
      end
      if (tb_stop_request) return;
      env.sink.stall_pct = 0;
      give_back_all();
      bg_run = 0;
      while (bg_active != 0) @(posedge env.vif.clk);
      env.keys.enabled = 1;
      env.sink.hold = 0;
      checkpoint("everything freed");
      probing = 0;
      env.apb.rd(REG_EPOCH, v);
      if (epoch_t'(v) != model_epoch)
        tb_error($sformatf("EPOCH = %0d, expected %0d (one per ACL_FLIP)", v, model_epoch));
      if (scenario != "ecc") begin
        env.apb.rd(REG_ECC_CORR_COUNT, v);
        if (v != 0) tb_error($sformatf("ECC_CORR_COUNT = %0d with no error injected", v));
      end
      env.apb.rd(REG_ECC_UNCORR_COUNT, v);
      if (v != 0)
        tb_error($sformatf("ECC_UNCORR_COUNT = %0d with no uncorrectable error injected", v));
      check_counts("after the probe");
      // No block lost: every pool fills to its last row and empties again.
      acl.track_blocks = 1;
      for (int p = 0; p < int'(NUM_ACL_POOLS); p++) audit_pool(p, "after the probe");
      if (scenario == "ecc") begin
        ecc_record_t rec;
        // The fills read every map word, so each word still flipped has been read.
        env.apb.rd(REG_ECC_CORR_COUNT, v);
        ecc_head(0, rec);
        tb_info($sformatf(
                "%0d map bits flipped; ECC_CORR_COUNT %0d; corrected-log head %s",
                n_flips,
                v,
                record_str(
                    rec
                )
                ));
        if (n_flips != 0 && v == 0) tb_error("map bits flipped, ECC_CORR_COUNT still 0");
        if (n_flips != 0 && !(rec.valid && !rec.uncorr && rec.ram_id >= RAM_ID_MAP0 + POOL_CUT0 &&
                              rec.ram_id < RAM_ID_MAP0 + NUM_POOLS))
          tb_error($sformatf(
                   "corrected-log head %s, expected a record of an ACL allocator map (RAM %0d..%0d)",
                   record_str(
                       rec
                   ),
                   RAM_ID_MAP0 + POOL_CUT0,
                   RAM_ID_MAP0 + NUM_POOLS - 1
                   ));
        env.apb.rd(REG_ECC_UNCORR_COUNT, v);
        if (v != 0) tb_error($sformatf("ECC_UNCORR_COUNT = %0d after single-bit flips", v));
      end
      foreach (n_kind[k]) tb_info($sformatf("  %s: %0d", k, n_kind[k]));
      tb_info($sformatf(
              "%0d probe commands, %0d ACL writes, %0d FREE_WORDS reads (%0d while a block freed behind a flip could not count yet), %0d allocations into freed blocks not yet known released, %0d rows rewritten",
              n_probe,
              acl.n_writes,
              n_reads,
              n_window_reads,
              n_reuse,
              n_scrub
              ));
      tb_metric("acl_alloc_random_cmds", n_probe, "info");
    endtask
  endclass

  acl_alloc_random_test acl_alloc_random_inst = new("acl_alloc_random", "ready");
  acl_alloc_random_test acl_alloc_random_stall_inst = new("acl_alloc_random_stall", "stall");
  acl_alloc_random_test acl_alloc_random_slot16_inst = new("acl_alloc_random_slot16", "slot16");
  acl_alloc_random_test acl_alloc_random_ecc_inst = new("acl_alloc_random_ecc", "ecc");
endpackage
