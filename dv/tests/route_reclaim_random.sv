// Random ROUTE_RECLAIM among route inserts, deletes and flushes and ACL_FLIPs to empty roots, on
// a few hundred routes in several VRFs of both families, in phases of key rate and backpressure;
// statuses, epochs, reclaim data, FREE_WORDS after reclaims with nothing behind, lookups checked.
package route_reclaim_random_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import ilx_ref_acl_pkg::*;
  import ilx_route_tb_pkg::*;

  typedef enum {
    OP_KIND_RECLAIM,
    OP_KIND_NEW,      // insert of an absent route: OK
    OP_KIND_SAME_NH,  // insert of a present route with its next hop: REPLACED, no visible write
    OP_KIND_NEW_NH,   // insert of a present route, other next hop: REPLACED, a visible write
    OP_KIND_DEFAULT,  // len 0 insert (OK, or REPLACED with or without a visible write)
    OP_KIND_DELETE,   // delete of a present route or default: OK
    OP_KIND_ABSENT,   // delete of an absent route or default: NOT_FOUND
    OP_KIND_FLUSH,
    OP_KIND_FLIP      // ACL_FLIP to an empty root
  } op_kind_e;

  typedef enum {
    PHASE_FULL,      // saturating keys, output always ready (intake measured)
    PHASE_IDLE,      // no keys
    PHASE_PART,      // keys with gaps, some output backpressure
    PHASE_FULL_BP,   // saturating keys, heavy output backpressure and long output stalls
    PHASE_IDLE_CPL   // no keys, completion backpressure
  } phase_e;

  // One command the test tracks from issue to completion.
  class rr_op;
    ilx_cmd c;
    op_kind_e kind;
    ilx_status_e want;
    bit visible;  // the command makes one visible write
    int unsigned want_w[NUM_LPM_POOLS];  // reclaim: words of the tries in front of it
    bit has_first;
    epoch_t ep_first;  // epoch register in the cycle the first beat was accepted
    longint unsigned cpl_stalls_at_issue;
    bit last_route;  // no route command was issued behind it before its completion
    rr_op near;  // flip: the reclaim it was timed against
  endclass

  typedef class route_reclaim_random_test;

  class rr_listener extends ilx_cpl_listener;
    route_reclaim_random_test test;
    function new(route_reclaim_random_test test);
      this.test = test;
    endfunction
    virtual function void on_cpl(ilx_cmd c);
      test.on_cpl(c);
    endfunction
  endclass

  class rr_observer extends ilx_cycle_observer;
    route_reclaim_random_test test;
    function new(route_reclaim_random_test test);
      this.test = test;
    endfunction
    virtual function void on_cycle(virtual ilx_tb_if vif);
      test.on_cycle(vif);
    endfunction
  endclass

  // Route keys of the framework; most keys name one of the flipped ACL tables.
  class rr_key_gen extends ilx_key_gen;
    int unsigned acl_tables[$];
    virtual function void fill_acl(ref ilx_key_t k);
      super.fill_acl(k);
      if (acl_tables.size() != 0 && tb_chance(70))
        k.acl_table = ACL_TABLE_W'(acl_tables[tb_rand(0, acl_tables.size() - 1)]);
    endfunction
  endclass

  class route_reclaim_random_test extends ilx_route_ecc_test;
    // Cycles from a reclaim's end to its completion beat, taken as a bound when the completion
    // port never stalled (the completion path is a merge and a FIFO).
    localparam int unsigned MARGIN = 64;
    localparam int unsigned FLIP_TABLES = 4;

    // knobs
    int unsigned n_routes;
    int unsigned n_rounds;  // every phase kind once per round
    int unsigned n_steps;  // per phase
    int unsigned reclaim_pct;
    int unsigned flip_pct;
    int unsigned group_max;
    int unsigned slot_ratio;
    logic [VRF_W-1:0] vrfs[$];

    ilx_ref_acl acl_model;
    ilx_acl_host acl;
    ilx_acl_check acl_check;
    rr_key_gen kgen;
    rr_listener listener;
    rr_observer observer;

    // Route set in command order (commands run in order, so this is each command's view).
    logic [NH_W-1:0] shadow[logic [83:0]];
    logic [83:0] present[$];
    bit def_valid[logic [12:0]];
    logic [NH_W-1:0] def_nh[logic [12:0]];
    bit flush_since_quiet;

    rr_op ops[logic [TAG_W-1:0]];
    ilx_cmd route_q[$];  // route commands not yet complete
    rr_op last_route_op;
    rr_op flip_order[$];  // flips in the order sent
    int unsigned flips_pending;  // flip processes not yet sent
    int unsigned holds_pending;
    phase_e phase;
    longint unsigned est_reclaim[int];  // last reclaim's duration per phase kind

    // epoch register history, for the epoch at a past cycle
    longint unsigned ep_cycle[$];
    epoch_t ep_value[$];
    longint unsigned cpl_stalls;  // cycles with a completion valid and tready low

    // counts
    int unsigned n_kind[OP_KIND_FLIP+1];
    int unsigned n_groups;
    int unsigned n_groups_multi;
    int unsigned n_behind;
    int unsigned n_fw_checks;
    int unsigned n_margin_checks;
    int unsigned n_write_checks;
    int unsigned n_probes;
    rr_op timed[$];  // flips timed against a reclaim, classified at the end of each phase
    int unsigned n_flip_during;  // flip first beat between a reclaim's first beat and completion
    int unsigned n_flip_after;  // within 100 cycles after a reclaim's completion
    int unsigned n_flip_before;  // within 100 cycles before a reclaim's first beat
    int unsigned n_flip_inside;  // flip epochs inside a reclaim's epoch window
    int unsigned n_rc_moved;  // reclaims whose epoch moved on while they ran
    int unsigned n_rc_margin_moved;  // ... and had moved on before the margin's start

    function new(string name, int unsigned n_routes, int unsigned n_rounds, int unsigned n_steps,
                 int unsigned reclaim_pct, int unsigned flip_pct, int unsigned group_max,
                 int unsigned slot_ratio);
      super.new(name);
      this.n_routes = n_routes;
      this.n_rounds = n_rounds;
      this.n_steps = n_steps;
      this.reclaim_pct = reclaim_pct;
      this.flip_pct = flip_pct;
      this.group_max = group_max;
      this.slot_ratio = slot_ratio;
      vrfs = '{1, 4, 7, 12, 33};
      max_cycles = 8_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      acl_model = new(TB_ACL_TABLES);
      acl = new(env, acl_model);
      acl_check = new(acl_model);
      env.sb.acl = acl_check;
      kgen = new();
      for (int t = 0; t < FLIP_TABLES; t++) kgen.acl_tables.push_back(t);
      kgen.vrfs = vrfs;
      env.keys.gen = kgen;
      listener = new(this);
      env.host.listeners.push_back(listener);
      observer = new(this);
      env.observers.push_back(observer);
    endfunction

    // ---- observation -----------------------------------------------------------------------
    function void on_cycle(virtual ilx_tb_if vif);
      epoch_t e;
      if (vif.rst_ni !== 1'b1) return;
      e = epoch_t'(vif.epoch);
      if (ep_value.size() == 0 || ep_value[$] != e) begin
        ep_cycle.push_back(tb_cycle);
        ep_value.push_back(e);
      end
      if (vif.cpl_tvalid === 1'b1 && vif.cpl_tready !== 1'b1) cpl_stalls++;
      if (vif.cmd_tvalid === 1'b1 && vif.cmd_tready === 1'b1 && env.host.cur_valid &&
          env.host.cur_beat == 0 && ops.exists(env.host.cur.tag)) begin
        ops[env.host.cur.tag].has_first = 1;
        ops[env.host.cur.tag].ep_first  = e;
      end
    endfunction

    // Epoch register value in cycle t.
    function epoch_t epoch_at(longint unsigned t);
      for (int i = ep_cycle.size() - 1; i >= 0; i--) if (ep_cycle[i] <= t) return ep_value[i];
      return 0;
    endfunction

    function epoch_t epoch_now();
      return epoch_t'(env.vif.epoch);
    endfunction

    // Completion checks: status, the epoch rules of the interface specification (Epochs and
    // consistency; Completion: epoch; Route commands), and the reclaim's data.
    function void on_cpl(ilx_cmd c);
      rr_op op;
      epoch_t ep_done = epoch_now();
      epoch_t lo;
      if (!ops.exists(c.tag)) return;
      op = ops[c.tag];
      ops.delete(c.tag);
      if (op.c != c) begin
        tb_error($sformatf("%s: tracked under the tag of another command", c.describe()));
        return;
      end
      if (!op.has_first) begin
        tb_error($sformatf("%s: completion, first beat not seen", c.describe()));
        return;
      end
      if (c.status != op.want)
        tb_error($sformatf(
                 "%s (%s): %s, expected %s", c.describe(), op.kind.name(), c.status.name(),
                 op.want.name()));
      // A visible write comes after the first beat and before the completion; without one the
      // completion carries an epoch in force while the command was in the block.
      lo = op.ep_first + (op.visible ? 1 : 0);
      if (c.epoch < lo || c.epoch > ep_done)
        tb_error($sformatf(
                 "%s (%s%s): epoch %0d, outside [%0d, %0d] (first beat to completion)",
                 c.describe(),
                 op.kind.name(),
                 op.visible ? ", visible" : ", no visible write",
                 c.epoch,
                 lo,
                 ep_done
                 ));
      case (op.kind)
        OP_KIND_RECLAIM: begin
          int unsigned want = sum_words(op.want_w);
          if (c.data != want)
            tb_error($sformatf(
                     "%s: data %0d, the live tries in front of it hold %0d words",
                     c.describe(),
                     c.data,
                     want
                     ));
          // The epoch at completion: with the completion port never stalled, the reclaim
          // finished at most MARGIN cycles before its completion beat.
          if (c.epoch > op.ep_first) n_rc_moved++;
          if (cpl_stalls == op.cpl_stalls_at_issue && c.t_done > c.t_first + MARGIN) begin
            epoch_t floor_ep = epoch_at(c.t_done - MARGIN);
            n_margin_checks++;
            if (floor_ep > op.ep_first) n_rc_margin_moved++;
            if (c.epoch < floor_ep)
              tb_error($sformatf(
                       "%s: epoch %0d, the epoch was %0d already %0d cycles before its completion (first beat at epoch %0d, %0d cycles earlier)",
                       c.describe(),
                       c.epoch,
                       floor_ep,
                       MARGIN,
                       op.ep_first,
                       c.t_done - c.t_first
                       ));
          end
          est_reclaim[int'(phase)] = c.t_done - c.t_first;
          tb_info($sformatf(
                  "%s (%s): data %0d, %0d cycles from first beat, epoch %0d (%0d at first beat)",
                  c.describe(),
                  phase.name(),
                  c.data,
                  c.t_done - c.t_first,
                  c.epoch,
                  op.ep_first
                  ));
        end
        OP_KIND_FLIP: begin
          if (flip_order.size() == 0 || flip_order[0] != op)
            tb_error($sformatf("%s: ACL_FLIP completed out of order", c.describe()));
          foreach (flip_order[i])
          if (flip_order[i] == op) begin
            flip_order.delete(i);
            break;
          end
        end
        default: ;
      endcase
    endfunction

    // ---- issue -------------------------------------------------------------------------------
    function rr_op track(ilx_cmd c, op_kind_e kind, ilx_status_e want, bit visible);
      rr_op op = new();
      op.c = c;
      op.kind = kind;
      op.want = want;
      op.visible = visible;
      op.cpl_stalls_at_issue = cpl_stalls;
      ops[c.tag] = op;
      n_kind[int'(kind)]++;
      if (kind != OP_KIND_FLIP) begin
        if (last_route_op != null) last_route_op.last_route = 0;
        op.last_route = 1;
        last_route_op = op;
        route_q.push_back(c);
      end
      return op;
    endfunction

    function void shadow_words(output int unsigned w[NUM_LPM_POOLS]);
      ilx_table_layout lay = new();
      foreach (shadow[k]) lay.add(k[83:72], k[71], int'(k[70:64]), k[63:0]);
      lay.words(w);
    endfunction

    function void shadow_set(logic [83:0] k, logic [NH_W-1:0] nh);
      if (!shadow.exists(k)) present.push_back(k);
      shadow[k] = nh;
    endfunction

    function void shadow_del(logic [83:0] k);
      shadow.delete(k);
      foreach (present[i])
      if (present[i] == k) begin
        present.delete(i);
        break;
      end
    endfunction

    function void pick_table(output logic [VRF_W-1:0] vrf, output bit af);
      vrf = vrfs[tb_rand(0, vrfs.size() - 1)];
      af  = tb_chance(40);
    endfunction

    // Mostly the usual length mix; some short routes so that upper levels change too.
    function int unsigned rand_len(bit af);
      if (tb_chance(12)) return tb_rand(1, af ? 24 : 14);
      return pick_len(af);
    endfunction

    function void steer(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] p);
      if (env.keys.enabled && kgen.directed.size() < 64) kgen.push_under(vrf, af, len, p, 2);
    endfunction

    // An absent route: beside a present one (its sibling or a child one bit longer), else
    // random; 0 when none was found.
    function bit absent_route(output logic [VRF_W-1:0] vrf, output bit af,
                              output int unsigned len, output logic [63:0] p);
      for (int i = 0; i < 30; i++) begin
        if (present.size() != 0 && tb_chance(70)) begin
          logic [83:0] k = present[tb_rand(0, present.size() - 1)];
          vrf = k[83:72];
          af  = k[71];
          len = k[70:64];
          p   = k[63:0];
          if (len < max_route_len(af) && tb_chance(50)) begin
            len++;
            if (tb_chance(50)) p |= 64'h8000_0000_0000_0000 >> (len - 1);
          end else p ^= 64'h8000_0000_0000_0000 >> (len - 1);
        end else begin
          pick_table(vrf, af);
          len = rand_len(af);
          p   = pick_prefix(af, len);
        end
        p = prefix_mask(p, len);
        if (!shadow.exists(ilx_ref_route::rkey(vrf, af, len, p))) return 1;
      end
      return 0;
    endfunction

    function rr_op issue_new();
      logic [VRF_W-1:0] vrf;
      bit af;
      int unsigned len;
      logic [63:0] p;
      logic [83:0] k;
      logic [NH_W-1:0] nh = NH_W'(tb_rand(1, 20'hFFFFF));
      ilx_cmd c;
      if (!absent_route(vrf, af, len, p)) return null;
      k = ilx_ref_route::rkey(vrf, af, len, p);
      shadow_set(k, nh);
      env.keys.gen.add_target(vrf, af, len, p);
      steer(vrf, af, len, p);
      c = env.host.insert(vrf, af, len, p, nh);
      return track(c, OP_KIND_NEW, ST_OK, 1);
    endfunction

    function rr_op issue_same(logic [83:0] k);
      steer(k[83:72], k[71], k[70:64], k[63:0]);
      return track(env.host.insert(k[83:72], k[71], k[70:64], k[63:0], shadow[k]),
                   OP_KIND_SAME_NH, ST_REPLACED, 0);
    endfunction

    function rr_op issue_absent();
      logic [VRF_W-1:0] vrf;
      bit af;
      int unsigned len;
      logic [63:0] p;
      if (!absent_route(vrf, af, len, p)) return null;
      steer(vrf, af, len, p);
      return track(env.host.delete(vrf, af, len, p), OP_KIND_ABSENT, ST_NOT_FOUND, 0);
    endfunction

    function rr_op issue_route();
      int unsigned r = tb_rand(0, 99);
      logic [VRF_W-1:0] vrf;
      bit af;
      logic [12:0] t;
      ilx_cmd c;
      // Keep the table near its size.
      if (r < 30 && present.size() > n_routes * 13 / 10) r = 60;
      if (r >= 60 && r < 80 && present.size() < n_routes / 2) r = 0;
      if (present.size() == 0 && r >= 30) r = 0;
      if (r < 30) return issue_new();
      if (r < 45) return issue_same(present[tb_rand(0, present.size() - 1)]);
      if (r < 60) begin  // insert of a present route with another next hop
        logic [83:0] k = present[tb_rand(0, present.size() - 1)];
        logic [NH_W-1:0] nh = shadow[k];
        nh = (nh == 20'h1) ? 20'h2 : nh ^ NH_W'(tb_rand(1, nh - 1) & 20'hFFFFF);
        shadow[k] = nh;
        steer(k[83:72], k[71], k[70:64], k[63:0]);
        c = env.host.insert(k[83:72], k[71], k[70:64], k[63:0], nh);
        return track(c, OP_KIND_NEW_NH, ST_REPLACED, 1);
      end
      if (r < 80) begin  // delete of a present route
        logic [83:0] k = present[tb_rand(0, present.size() - 1)];
        shadow_del(k);
        steer(k[83:72], k[71], k[70:64], k[63:0]);
        c = env.host.delete(k[83:72], k[71], k[70:64], k[63:0]);
        return track(c, OP_KIND_DELETE, ST_OK, 1);
      end
      if (r < 90) begin  // delete of an absent route
        rr_op op = issue_absent();
        return (op != null) ? op : issue_new();
      end
      pick_table(vrf, af);
      t = ilx_ref_route::tkey(vrf, af);
      if (!def_valid.exists(t)) def_valid[t] = 0;
      if (r < 95) begin  // default: set (same or other next hop)
        logic [NH_W-1:0] nh = NH_W'(tb_rand(1, 20'hFFFFF));
        bit had = def_valid[t];
        bit same = had && tb_chance(50);
        if (same) nh = def_nh[t];
        else if (had && nh == def_nh[t]) nh = nh ^ NH_W'(1);
        def_valid[t] = 1;
        def_nh[t] = nh;
        c = env.host.insert(vrf, af, 0, '0, nh);
        return track(c, same ? OP_KIND_SAME_NH : OP_KIND_DEFAULT, had ? ST_REPLACED : ST_OK, !same);
      end
      if (r < 98) begin  // default: delete
        bit had = def_valid[t];
        c = env.host.delete(vrf, af, 0, '0);
        def_valid[t] = 0;
        return track(c, had ? OP_KIND_DELETE : OP_KIND_ABSENT, had ? ST_OK : ST_NOT_FOUND, had);
      end
      begin  // flush
        bit dv = tb_chance(50);
        logic [NH_W-1:0] nh = NH_W'(tb_rand(1, 20'hFFFFF));
        logic [83:0] doomed[$];
        foreach (shadow[k]) if (k[83:71] == t) doomed.push_back(k);
        foreach (doomed[i]) shadow_del(doomed[i]);
        def_valid[t] = dv;
        def_nh[t] = nh;
        flush_since_quiet = 1;
        c = env.host.flush(vrf, af, dv, nh);
        return track(c, OP_KIND_FLUSH, ST_OK, 1);
      end
    endfunction

    // ---- ACL flips -------------------------------------------------------------------------
    task send_flip(rr_op near, output rr_op op);
      ilx_acl_root_t root;
      ilx_rule_t none[$];
      ilx_cmd fl;
      root = '0;
      root.valid = 1;
      root.kind = ACL_KIND_EMPTY;
      root.default_action = ACTION_W'($urandom());
      acl.flip(tb_rand(0, FLIP_TABLES - 1), root, none, fl);
      op = track(fl, OP_KIND_FLIP, ST_OK, 1);
      op.near = near;
      flip_order.push_back(op);
      if (near != null) timed.push_back(op);
    endtask

    // A flip whose first beat reaches the port d cycles after the reclaim's (a command
    // queued in cycle t reaches the port in cycle t + 2 when nothing is ahead of it).
    task flip_after_start(rr_op rc, int unsigned d);
      flips_pending++;
      fork
        begin
          rr_op fl;
          while (!rc.c.accepted) env.wait_cycles(1);
          while (tb_cycle + 2 < rc.c.t_first + d) env.wait_cycles(1);
          send_flip(rc, fl);
          flips_pending--;
        end
      join_none
    endtask

    task flip_after_done(rr_op rc, int unsigned d);
      flips_pending++;
      fork
        begin
          rr_op fl;
          while (!rc.c.done) env.wait_cycles(1);
          while (tb_cycle + 2 < rc.c.t_done + d) env.wait_cycles(1);
          send_flip(rc, fl);
          flips_pending--;
        end
      join_none
    endtask

    // d cycles before the completion the last reclaim of this phase kind suggests.
    task flip_before_done(rr_op rc, int unsigned d);
      flips_pending++;
      fork
        begin
          longint unsigned est;
          rr_op fl;
          while (!rc.c.accepted) env.wait_cycles(1);
          est = est_reclaim.exists(int'(phase)) ? est_reclaim[int'(phase)] : 0;
          while (!rc.c.done && tb_cycle + 2 + d < rc.c.t_first + est) env.wait_cycles(1);
          send_flip(rc, fl);
          flips_pending--;
        end
      join_none
    endtask

    // Long output stall: old keys cannot drain, so superseded blocks are not released.
    task output_hold(int unsigned cycles);
      holds_pending++;
      fork
        begin
          env.sink.hold = 1;
          env.wait_cycles(cycles);
          env.sink.hold = 0;
          holds_pending--;
        end
      join_none
    endtask

    // ---- reclaims ----------------------------------------------------------------------------
    // FREE_WORDS of the route pools right after a reclaim with no route command behind it:
    // exact (interface specification, Route commands: ROUTE_RECLAIM), so init less the words
    // of the live tries, and their sum is the reclaim's data.
    task check_free_after(rr_op rc);
      logic [31:0] v;
      int unsigned used = 0;
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        env.apb.rd(reg_free_words(p), v);
        used += init_free_words(p) - v;
        if (v != init_free_words(p) - rc.want_w[p])
          tb_error($sformatf(
                   "after %s: FREE_WORDS[%0d] = %0d, the live tries leave %0d",
                   rc.c.describe(),
                   p,
                   v,
                   init_free_words(
                       p
                   ) - rc.want_w[p]
                   ));
      end
      if (used != rc.c.data)
        tb_error($sformatf(
                 "after %s: FREE_WORDS show %0d words in use, the reclaim's data is %0d",
                 rc.c.describe(),
                 used,
                 rc.c.data
                 ));
      n_fw_checks++;
    endtask

    // Right after an exact reclaim nothing is pending: a command without a visible write
    // (same next hop, absent route) must leave FREE_WORDS and every route-table word as they
    // are (interface specification, Completion: REPLACED; no block is allocated).
    task probe_after_reclaim(rr_op rc);
      logic [31:0] v;
      longint unsigned writes0 = env.mem.n_writes;
      rr_op op = null;
      int unsigned r = tb_rand(0, 99);
      if (r < 60 && present.size() != 0) op = issue_same(present[tb_rand(0, present.size() - 1)]);
      else op = issue_absent();
      if (op == null) return;
      n_probes++;
      env.host.wait_done(op.c);
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        env.apb.rd(reg_free_words(p), v);
        if (v != init_free_words(p) - rc.want_w[p])
          tb_error($sformatf(
                   "%s right after a reclaim: FREE_WORDS[%0d] went from %0d to %0d",
                   op.c.describe(),
                   p,
                   init_free_words(
                       p
                   ) - rc.want_w[p],
                   v
                   ));
      end
      if (env.mem.n_writes != writes0)
        tb_error($sformatf(
                 "%s right after a reclaim: %0d route-table words written",
                 op.c.describe(),
                 env.mem.n_writes - writes0
                 ));
    endtask

    function bit route_idle();
      while (route_q.size() != 0 && route_q[0].done) void'(route_q.pop_front());
      return route_q.size() == 0;
    endfunction

    // One to group_max reclaims back to back; flips timed against each; route commands
    // queued behind, or FREE_WORDS read at the last one's completion.
    task reclaim_group();
      int unsigned k = tb_chance(35) ? tb_rand(2, group_max) : 1;
      bit behind = tb_chance(40);
      bit quiet_before;
      longint unsigned writes0;
      rr_op rcs[$];
      rr_op ahead;
      if (phase inside {PHASE_FULL, PHASE_FULL_BP} && k > 2 && slot_ratio >= 64) k = 2;
      n_groups++;
      if (k > 1) n_groups_multi++;
      if (behind) n_behind++;
      if (tb_chance(flip_pct / 2)) begin  // a flip just ahead of the group
        send_flip(null, ahead);
        env.wait_cycles(tb_rand(0, 100));
      end
      quiet_before = route_idle() && !flush_since_quiet;
      writes0 = env.mem.n_writes;
      for (int i = 0; i < int'(k); i++) begin
        rr_op rc = track(env.host.reclaim(), OP_KIND_RECLAIM, ST_OK, 0);
        shadow_words(rc.want_w);
        rcs.push_back(rc);
        if (i == 0 && ahead != null) begin
          ahead.near = rc;
          timed.push_back(ahead);
        end
        if (tb_chance(flip_pct)) flip_after_start(rc, tb_rand(0, 100));
        if (tb_chance(flip_pct)) flip_after_done(rc, tb_rand(0, 100));
        if (tb_chance(flip_pct / 2)) flip_before_done(rc, tb_rand(0, 100));
      end
      if (behind) begin
        repeat (tb_rand(1, 4)) void'(issue_route());
        return;
      end
      env.host.wait_done(rcs[$].c);
      check_free_after(rcs[$]);
      if (tb_chance(30)) probe_after_reclaim(rcs[$]);
      // Reclaims write no route-table word.
      if (quiet_before) begin
        n_write_checks++;
        if (env.mem.n_writes != writes0)
          tb_error($sformatf(
                   "%0d route-table words written during %0d back-to-back ROUTE_RECLAIMs",
                   env.mem.n_writes - writes0,
                   k
                   ));
      end
    endtask

    // ---- phases ------------------------------------------------------------------------------
    function void set_phase(phase_e ph);
      phase = ph;
      env.host.cpl_stall_pct = 0;
      env.sink.hold = 0;
      env.sink.burst_max = 8;
      case (ph)
        PHASE_FULL: begin
          env.keys.enabled = 1;
          env.keys.gap_pct = 0;
          env.sink.stall_pct = 0;
        end
        PHASE_IDLE: begin
          env.keys.enabled = 0;
          env.sink.stall_pct = 0;
        end
        PHASE_PART: begin
          env.keys.enabled = 1;
          env.keys.gap_pct = tb_rand(30, 80);
          env.sink.stall_pct = 30;
        end
        PHASE_FULL_BP: begin
          env.keys.enabled = 1;
          env.keys.gap_pct = 0;
          env.sink.stall_pct = tb_rand(30, 70);
          env.sink.burst_max = tb_rand(4, 32);
        end
        default: begin
          env.keys.enabled = 0;
          env.sink.stall_pct = 0;
          env.host.cpl_stall_pct = tb_rand(30, 70);
        end
      endcase
    endfunction

    // The route set the block reports equals the one the commands imply.
    function void compare_shadow(string where);
      int unsigned n = 0;
      foreach (env.model.live[t]) n += env.model.live[t].nh.num();
      if (n != shadow.num())
        tb_error($sformatf("%s: model holds %0d routes, the commands imply %0d", where, n,
                           shadow.num()));
      foreach (shadow[k]) begin
        logic [12:0] t = k[83:71];
        if (!env.model.live.exists(t) || !env.model.live[t].nh.exists(k) ||
            env.model.live[t].nh[k] != shadow[k]) begin
          tb_error($sformatf("%s: route %h differs between the model and the commands", where, k));
          break;
        end
      end
    endfunction

    // Every epoch up to EPOCH was claimed by exactly one completion (a route change or a
    // flip): reclaims and commands without a visible write take none.
    task check_epochs(string where);
      logic [31:0] ep;
      env.apb.rd(REG_EPOCH, ep);
      if (env.host.claimed.num() != ep)
        tb_error($sformatf(
                 "%s: EPOCH %0d, completions claim %0d visible writes",
                 where,
                 ep,
                 env.host.claimed.num()
                 ));
      for (epoch_t e = 1; e <= epoch_t'(ep); e++)
      if (!env.host.claimed.exists(e)) begin
        tb_error($sformatf("%s: epoch %0d taken by no completion", where, e));
        break;
      end
    endtask

    // Where the first beats of flips fell against their reclaims, and whose epochs fell
    // between a reclaim's first beat and its completion's epoch.
    function void classify_flips();
      foreach (timed[i]) begin
        rr_op fl = timed[i];
        rr_op rc = fl.near;
        longint ft = longint'(fl.c.t_first);
        if (!rc.c.done || !fl.c.done) continue;
        if (ft < longint'(rc.c.t_first) && ft >= longint'(rc.c.t_first) - 100) n_flip_before++;
        if (ft >= longint'(rc.c.t_first) && ft <= longint'(rc.c.t_done)) n_flip_during++;
        if (ft > longint'(rc.c.t_done) && ft <= longint'(rc.c.t_done) + 100) n_flip_after++;
        if (fl.c.epoch > rc.ep_first && fl.c.epoch <= rc.c.epoch) n_flip_inside++;
      end
      timed.delete();
    endfunction

    task end_phase(string where);
      while (flips_pending != 0 || holds_pending != 0) env.wait_cycles(16);
      env.host.wait_idle();
      if (env.keys.measuring) begin
        env.keys.stop_measure();
        if (env.keys.win_count != 0 && env.keys.win_min < 64 - 64 / slot_ratio)
          tb_error($sformatf(
                   "%s: %0d keys in a 64-cycle window at full rate, the minimum is %0d",
                   where,
                   env.keys.win_min,
                   64 - 64 / slot_ratio
                   ));
        tb_info($sformatf(
                "%s: intake min %0d keys per 64 cycles over %0d windows",
                where,
                env.keys.win_min,
                env.keys.win_count
                ));
      end
      if (ops.num() != 0) tb_error($sformatf("%s: %0d commands without completion", where, ops.num()));
      classify_flips();
      env.check_free_words(where);
      check_epochs(where);
      compare_shadow(where);
      flush_since_quiet = 0;
    endtask

    task load();
      ilx_cmd q[$];
      while (present.size() < n_routes) begin
        rr_op op = issue_new();
        if (op == null) continue;
        q.push_back(op.c);
        if (q.size() >= 8) env.host.wait_done(q.pop_front());
      end
      foreach (vrfs[i])
      for (int af = 0; af < 2; af++)
      if (tb_chance(50)) begin
        logic [12:0] t = ilx_ref_route::tkey(vrfs[i], 1'(af));
        logic [NH_W-1:0] nh = NH_W'(tb_rand(1, 20'hFFFFF));
        def_valid[t] = 1;
        def_nh[t] = nh;
        q.push_back(track(env.host.insert(vrfs[i], 1'(af), 0, '0, nh), OP_KIND_DEFAULT, ST_OK, 1).c);
      end
      foreach (q[i]) env.host.wait_done(q[i]);
    endtask

    virtual task run();
      int unsigned w[NUM_LPM_POOLS];
      phase_e order[$];
      int unsigned n_phase = 0;
      if (slot_ratio != TB_SLOT_RATIO) set_slot_ratio(slot_ratio);
      set_phase(PHASE_PART);
      env.keys.gap_pct = 90;  // loading: idle cycles give update slots
      load();
      end_phase("loaded");
      shadow_words(w);
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        tb_info($sformatf("pool %0d: %0d of %0d words", p, w[p], init_free_words(p)));
        if (w[p] * 2 > init_free_words(p))
          tb_error($sformatf("case not sized: pool %0d more than half full after the load", p));
      end
      for (int round = 0; round < int'(n_rounds); round++) begin
        order = '{PHASE_FULL, PHASE_IDLE, PHASE_PART, PHASE_FULL_BP, PHASE_IDLE_CPL};
        order.shuffle();
        foreach (order[i]) begin
          string where = $sformatf("phase %0d (%s)", n_phase, order[i].name());
          longint unsigned t0 = tb_cycle;
          int unsigned depth = tb_rand(1, 8);  // route commands in flight
          rr_op fl;
          set_phase(order[i]);
          if (order[i] == PHASE_FULL) begin
            env.wait_cycles(100);
            env.keys.start_measure();
          end
          for (int s = 0; s < int'(n_steps); s++) begin
            if (tb_chance(reclaim_pct)) reclaim_group();
            else begin
              rr_op op = issue_route();
              // The reclaim waits for the flush walk.
              if (op != null && op.kind == OP_KIND_FLUSH && tb_chance(50)) reclaim_group();
            end
            if (order[i] == PHASE_FULL_BP && holds_pending == 0 && tb_chance(5))
              output_hold(tb_rand(200, 1500));
            if (tb_chance(flip_pct / 4)) send_flip(null, fl);
            // Pace: commands back to back, or one at a time, with idle gaps.
            while (!route_idle() && route_q.size() >= depth) env.wait_cycles(1);
            if (tb_chance(30)) env.wait_cycles(tb_rand(0, 60));
          end
          end_phase(where);
          tb_info($sformatf("%s done in %0d cycles", where, tb_cycle - t0));
          n_phase++;
        end
      end
      tb_info($sformatf(
              "reclaims %0d in %0d groups (%0d of several, %0d with commands behind), FREE_WORDS checks %0d, epoch margin checks %0d, write checks %0d",
              n_kind[OP_KIND_RECLAIM],
              n_groups,
              n_groups_multi,
              n_behind,
              n_fw_checks,
              n_margin_checks,
              n_write_checks
              ));
      foreach (n_kind[k]) begin
        op_kind_e kind = op_kind_e'(k);
        tb_info($sformatf("  %s: %0d", kind.name(), n_kind[k]));
      end
      tb_info($sformatf(
              "flips: %0d within 100 cycles before a reclaim, %0d while one ran, %0d within 100 cycles after its completion, %0d with an epoch inside a reclaim's window",
              n_flip_before,
              n_flip_during,
              n_flip_after,
              n_flip_inside
              ));
      tb_info($sformatf(
              "reclaims whose epoch moved on while they ran: %0d (%0d before the margin), probes after a reclaim %0d",
              n_rc_moved,
              n_rc_margin_moved,
              n_probes
              ));
      if (n_flip_during == 0 || n_flip_after == 0 || n_flip_before == 0 || n_flip_inside == 0)
        tb_error("no ACL_FLIP met a running reclaim, or none followed a reclaim's completion");
      if (n_fw_checks == 0) tb_error("no FREE_WORDS check after a reclaim");
    endtask
  endclass

  // Three rounds of the five phases at the default slot ratio.
  route_reclaim_random_test route_reclaim_random_inst = new(
      "route_reclaim_random", 300, 3, 30, 15, 40, 3, 64
  );
  // Two rounds with more reclaims (groups of up to four) and more flips, at slot ratio 16 so
  // that reclaims under saturating keys finish sooner.
  route_reclaim_random_test route_reclaim_random_dense_inst = new(
      "route_reclaim_random_dense", 250, 2, 30, 30, 60, 4, 16
  );
endpackage
