// Joint test: route churn on ilx_top and exact-match inserts, deletes and a rehash together on
// one key stream; keys taken per 64 cycles with the slot phase joined (target 63) and with the
// exact-match block on its own counter (reported).
package em_joint_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::EM_KIND_IPV4;
  import ilx_em_pkg::EM_KIND_IPV6;
  import ilx_tb_pkg::*;
  import route_churn_pkg::route_churn_test;

  typedef class em_joint_reset_random_test;

  class em_joint_test extends route_churn_test;
    typedef struct {
      logic [VRF_W-1:0] vrf;
      bit af;
      logic [127:0] dst;
    } host_t;

    ilx_em_tb_pkg::em_env em_env;
    virtual ilx_em_joint_if joint_vif;  // the parser's view of ilx_top's key handshake
    bit phase_ext;  // CONTROL.PHASE_EXT of the exact-match block
    int unsigned n_hosts = 800;  // exact-match entries before the measured phase (16% at 1K)
    host_t hosts[$];
    bit churn_done;
    // Joint intake: the fewer of the keys that ilx_top and ilx_em_top each took in a 64-cycle
    // window in which the parser was offered a key in every cycle and both outputs were ready.
    bit measuring;
    bit win_taken[64];
    bit win_em_taken[64];
    bit win_ok[64];
    int unsigned win_pos;
    int unsigned joint_min = 64;
    longint unsigned joint_windows;
    longint unsigned both_reserved, top_only, em_only;

    function new(string name, bit phase_ext);
      super.new(name, 64, 150, 0);
      this.phase_ext = phase_ext;
      max_cycles = 8_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      em_env.keys.enabled   = 0;  // the key stream is ilx_top's agents'
      em_env.sink.stall_pct = 15;
    endfunction

    // Each block's own handshake: ilx_top's from the parser, ilx_em_top's from its queue.
    task watch_joint();
      forever begin
        @(posedge env.vif.clk);
        if (!measuring) begin
          foreach (win_ok[i]) win_ok[i] = 0;
        end else begin
          bit offered;
          bit top_refused;
          bit em_refused;
          int unsigned top_sum;
          int unsigned em_sum;
          bit full;
          offered = env.vif.key_valid === 1'b1;
          top_refused = joint_vif.top_key_valid === 1'b1 && joint_vif.top_key_ready !== 1'b1;
          em_refused = em_env.vif.key_valid === 1'b1 && em_env.vif.key_ready !== 1'b1;
          if (top_refused && em_refused) both_reserved++;
          else if (top_refused) top_only++;
          else if (em_refused) em_only++;
          win_taken[win_pos] = joint_vif.top_key_valid === 1'b1 && joint_vif.top_key_ready === 1'b1;
          win_em_taken[win_pos] = em_env.vif.key_valid === 1'b1 && !em_refused;
          win_ok[win_pos] = offered && env.vif.result_ready === 1'b1 &&
              em_env.vif.result_ready === 1'b1;
          win_pos = (win_pos + 1) % 64;
          top_sum = 0;
          em_sum = 0;
          full = 1;
          for (int i = 0; i < 64; i++) begin
            top_sum += win_taken[i];
            em_sum += win_em_taken[i];
            full &= win_ok[i];
          end
          if (full) begin
            joint_windows++;
            if (top_sum < joint_min) joint_min = top_sum;
            if (em_sum < joint_min) joint_min = em_sum;
          end
        end
      end
    endtask

    // A host of the key stream's VRFs: IPv4 hosts are also ilx_top key targets (keys at that
    // address hit); IPv6 hosts get two keys at their full address.
    function ilx_em_tb_pkg::em_cmd em_insert_host();
      host_t h;
      logic [63:0] a;
      h.vrf = vrfs[tb_rand(0, vrfs.size()-1)];
      h.af = tb_chance(25);
      a = pick_prefix(h.af, h.af ? 64 : 32);
      if (!h.af) begin
        h.dst = {a[63:32], 96'h0};
        env.keys.gen.add_target(h.vrf, 0, 32, a);
      end else begin
        h.dst = {a, tb_rand64()};
        repeat (2) begin
          ilx_key_t k;
          k = ilx_key_gen::make_key(h.vrf, 1, a);
          env.keys.gen.fill_acl(k);
          k.dst = h.dst;
          env.keys.gen.directed.push_back(k);
        end
      end
      hosts.push_back(h);
      return em_env.host.insert(
          h.af ? EM_KIND_IPV6 : EM_KIND_IPV4,
          12'(h.vrf),
          h.dst,
          20'(tb_rand(
              1, 20'hFFFFF
          )),
          12'(tb_rand(
              0, 12'hFFF))
      );
    endfunction

    function ilx_em_tb_pkg::em_cmd em_delete_host();
      int unsigned i;
      host_t h;
      i = tb_rand(0, hosts.size() - 1);
      h = hosts[i];
      hosts.delete(i);
      return em_env.host.delete_key(h.af ? EM_KIND_IPV6 : EM_KIND_IPV4, 12'(h.vrf), h.dst);
    endfunction

    // Exact-match commands one after another while the route churn runs: inserts and deletes,
    // and an EM_REHASH of a random way after the twentieth.
    task em_updates();
      int unsigned n;
      n = 0;
      while (!churn_done && !tb_stop_request && !ilx_em_tb_pkg::tb_stop_request) begin
        ilx_em_tb_pkg::em_cmd c;
        if (n == 20) c = em_env.host.rehash(tb_rand(0, 4), tb_rand64() | 64'h1);
        else if (tb_chance(60) || hosts.size() < 16) c = em_insert_host();
        else c = em_delete_host();
        em_env.wait_done(c, 4_000_000);
        if (n == 20) tb_metric("joint_em_rehash_cycles", c.duration(), "info");
        n++;
      end
      tb_metric("joint_em_commands", n, "info");
    endtask

    virtual task run();
      ilx_cmd c;
      ilx_em_tb_pkg::em_cmd pending[$];
      string sfx;
      sfx = phase_ext ? "_phase_ext" : "_own_phase";
      // ilx_top: the route table of route_churn.
      env.keys.gen.vrfs = vrfs;
      env.keys.gap_pct = 60;
      load_table(240, 80, vrfs);
      set_slot_ratio(64);
      // Both blocks leave the first reset together, so their own counters run in step; with
      // its own counter, the exact-match block is reset again 24 cycles after a phase pulse
      // of ilx_top so that the two blocks reserve different cycles.
      if (!phase_ext) begin
        do em_env.wait_cycles(1); while (em_env.vif.slot_phase !== 1'b1);
        em_env.wait_cycles(24);
        em_env.reset();
        em_env.wait_init();
      end
      // Exact-match block: slot phase from ilx_top or its own counter, SLOT_RATIO 64; hosts.
      em_env.apb.wr(ilx_em_tb_pkg::REG_CONTROL, {15'h0, phase_ext, 7'h0, 9'd64});
      em_env.check_phase = phase_ext;
      for (int unsigned i = 0; i < n_hosts && !tb_stop_request; i++) begin
        pending.push_back(em_insert_host());
        if (pending.size() >= 8) em_env.wait_done(pending.pop_front());
      end
      em_env.wait_idle();
      // Measured: saturating keys, both outputs ready, update work on both blocks.
      env.keys.gap_pct = 0;
      env.sink.stall_pct = 0;
      em_env.sink.stall_pct = 0;
      settle(200);
      fork
        watch_joint();
      join_none
      measuring = 1;
      env.keys.start_measure();
      clear_times();
      churn_done = 0;
      fork
        begin
          for (int i = 0; i < n_measured && !tb_stop_request; i++) begin
            c = churn_cmd();
            env.host.wait_done(c);
            note_time(c);
          end
          churn_done = 1;
        end
        em_updates();
      join
      measuring = 0;
      env.keys.stop_measure();
      report_intake(sfx, phase_ext ? ">=63" : "info");
      report_cmd_times(sfx, 0);
      if (joint_windows == 0) tb_error("joint intake: no 64-cycle window was measured");
      tb_metric({"joint_keys_per_64_min", sfx}, joint_min, phase_ext ? ">=63" : "info");
      tb_metric({"joint_both_reserved_cycles", sfx}, both_reserved, "info");
      tb_metric({"joint_top_only_reserved_cycles", sfx}, top_only, "info");
      tb_metric({"joint_em_only_reserved_cycles", sfx}, em_only, "info");
      if (phase_ext && both_reserved == 0)
        tb_error("cover point both_reserved_same_cycle not reached with the phase joined");
      // Then random output backpressure on both, with a few more commands of each.
      env.sink.stall_pct = 20;
      em_env.sink.stall_pct = 20;
      for (int i = 0; i < 10 && !tb_stop_request; i++) begin
        ilx_em_tb_pkg::em_cmd ec;
        c  = churn_cmd();
        ec = tb_chance(50) ? em_insert_host() : em_delete_host();
        env.host.wait_done(c);
        em_env.wait_done(ec);
      end
      settle(300);
    endtask
  endclass

  // ilx_top reset alone under keys, the exact-match block on its phase (PHASE_EXT 1) with an
  // insert waiting for a slot: with ilx_top in reset the parser sends keys to ilx_em_top
  // only, which must keep taking one in every cycle but the reserved ones (at most one in 64).
  class em_joint_top_reset_test extends em_joint_test;
    localparam int unsigned ROUNDS = 3;
    localparam int unsigned ASSERT_PS[ROUNDS] = '{833, 1, 2083};
    localparam int unsigned HOLD_CYCLES[ROUNDS] = '{40, 80, 20};
    bit em_only_on;  // the test's keys for ilx_em_top are offered
    logic [TAG_W-1:0] em_tag;
    // ilx_em_top's intake while em_only_on: keys taken in a 64-cycle window with a key offered
    // and the output ready in every cycle; refusals while ilx_top's rst_ni is low.
    bit em_win_taken[64];
    bit em_win_ok[64];
    int unsigned em_win_pos;
    int unsigned em_win_min = 64;
    longint unsigned em_windows;
    longint unsigned em_refused_top_reset;
    longint unsigned em_taken_top_reset;

    function new(string name);
      super.new(name, 1);
      max_cycles = 2_000_000;
    endfunction

    // A key for ilx_em_top alone: one of the hosts (a hit) or a random address (a miss).
    function ilx_em_pkg::ilx_em_key_t em_only_key();
      ilx_em_pkg::ilx_em_key_t k;
      k = '0;
      k.tag = em_tag++;
      if (hosts.size() != 0 && tb_chance(70)) begin
        host_t h = hosts[tb_rand(0, hosts.size()-1)];
        k.kind = h.af ? EM_KIND_IPV6 : EM_KIND_IPV4;
        k.table_id = 12'(h.vrf);
        k.value = h.dst;
      end else begin
        k.kind = EM_KIND_IPV4;
        k.table_id = 12'(vrfs[tb_rand(0, vrfs.size()-1)]);
        k.value = {$urandom(), 96'h0};
      end
      return k;
    endfunction

    // Drives the parser's exact-match-only input, one new key after each push.
    task drive_em_only();
      forever begin
        @(posedge env.vif.clk);
        if (!em_only_on) joint_vif.em_key_valid <= 1'b0;
        else if (joint_vif.em_key_valid !== 1'b1 || joint_vif.em_room === 1'b1) begin
          joint_vif.em_key_valid <= 1'b1;
          joint_vif.em_key <= em_only_key();
        end
      end
    endtask

    task watch_em_intake();
      forever begin
        @(posedge env.vif.clk);
        if (!em_only_on) begin
          foreach (em_win_ok[i]) em_win_ok[i] = 0;
        end else begin
          bit offered = em_env.vif.key_valid === 1'b1;
          bit taken = offered && em_env.vif.key_ready === 1'b1;
          int unsigned sum = 0;
          bit full = 1;
          if (env.vif.rst_ni !== 1'b1 && offered) begin
            if (taken) em_taken_top_reset++;
            else em_refused_top_reset++;
          end
          em_win_taken[em_win_pos] = taken;
          em_win_ok[em_win_pos] = offered && em_env.vif.result_ready === 1'b1;
          em_win_pos = (em_win_pos + 1) % 64;
          for (int i = 0; i < 64; i++) begin
            sum += em_win_taken[i];
            full &= em_win_ok[i];
          end
          if (full) begin
            em_windows++;
            if (sum < em_win_min) em_win_min = sum;
          end
        end
      end
    endtask

    virtual task run();
      ilx_cmd c;
      ilx_em_tb_pkg::em_cmd pending[$];
      env.keys.gen.vrfs = vrfs;
      env.keys.gap_pct  = 60;
      load_table(60, 20, vrfs);
      em_env.apb.wr(ilx_em_tb_pkg::REG_CONTROL, {15'h0, 1'b1, 7'h0, 9'd64});
      em_env.check_phase = 1;
      for (int unsigned i = 0; i < 200 && !tb_stop_request; i++) begin
        pending.push_back(em_insert_host());
        if (pending.size() >= 8) em_env.wait_done(pending.pop_front());
      end
      em_env.wait_idle();
      // Saturating keys, both outputs ready.
      env.keys.gap_pct = 0;
      env.sink.stall_pct = 0;
      em_env.sink.stall_pct = 0;
      fork
        drive_em_only();
        watch_em_intake();
      join_none
      for (int unsigned round = 0; round < ROUNDS && !tb_stop_request; round++) begin
        ilx_em_tb_pkg::em_cmd em_q[$];
        longint unsigned refused_before = em_refused_top_reset;
        settle(200);
        for (int i = 0; i < 6; i++) void'(churn_cmd());  // route commands in flight at the reset
        @(posedge env.vif.clk);
        joint_vif.em_only <= 1'b1;
        em_only_on = 1;
        env.wait_cycles(140);
        // Exact-match inserts queued just before the reset: under saturating keys only
        // reserved cycles serve them, so the block has work through ilx_top's reset.
        for (int i = 0; i < 6; i++) em_q.push_back(em_insert_host());
        env.wait_cycles(10);
        @(posedge env.vif.clk);
        tb_info($sformatf(
                "round %0d: ilx_top rst_ni falls %0d ps after a rising edge, held %0d cycles",
                round,
                ASSERT_PS[round],
                HOLD_CYCLES[round]
                ));
        env.reset(HOLD_CYCLES[round], ASSERT_PS[round]);
        if (em_env.host.idle())
          tb_error($sformatf("round %0d: ilx_em_top had no command left at the release", round));
        env.wait_init();
        env.wait_cycles(150);  // phase pulses again, during and after the init
        @(posedge env.vif.clk);
        em_only_on = 0;
        joint_vif.em_only <= 1'b0;
        // One cycle after a phase pulse may be reserved when rst_ni falls.
        if (em_refused_top_reset - refused_before > 1)
          tb_error($sformatf(
                   "round %0d: ilx_em_top refused %0d keys while ilx_top was in reset",
                   round,
                   em_refused_top_reset - refused_before
                   ));
        foreach (em_q[i]) em_env.wait_done(em_q[i]);
        // Both blocks work again: route commands and lookups on the empty ilx_top table.
        for (int i = 0; i < 8; i++) begin
          c = churn_cmd();
          env.host.wait_done(c);
        end
      end
      tb_metric("joint_em_keys_per_64_min_top_reset", em_win_min, ">=63");
      tb_metric("joint_em_keys_taken_in_top_reset", em_taken_top_reset, "info");
      tb_metric("joint_em_keys_refused_in_top_reset", em_refused_top_reset, "info");
      if (em_windows == 0) tb_error("no 64-cycle window of ilx_em_top's intake was measured");
      settle(300);
    endtask
  endclass

  // ilx_top's ports at the agents' sampling point, for the checks of the random reset test.
  class em_joint_top_observer extends ilx_cycle_observer;
    em_joint_reset_random_test test;

    function new(em_joint_reset_random_test test);
      this.test = test;
    endfunction

    virtual function void on_cycle(virtual ilx_tb_if vif);
      test.top_port_cycle(vif);
    endfunction
  endclass

  // Random resets in the joined configuration: ilx_top alone at random phases of its slot
  // counter, random points inside a cycle and random lengths (1 to 100 cycles), and now and
  // then ilx_em_top alone, with both key streams saturating and commands on both blocks.
  // Checked at every edge: slot_phase_o (Ilex-LPM interface, Timing); each block refuses a
  // key only in the cycle after a slot_phase_o pulse; no output of a block in reset. Through
  // each reset of ilx_top ilx_em_top's EPOCH must stand still: saturating keys and no
  // reserved cycle leave it no update slot (Exact-match block interface, Timing).
  class em_joint_reset_random_test extends em_joint_top_reset_test;
    localparam int unsigned RANDOM_ROUNDS = 60;
    localparam int unsigned EM_RESET_PCT = 15;
    localparam int unsigned RATIO = 64;  // ilx_top's CTRL.SLOT_RATIO, its reset value
    // After a release slot_phase_o rises at edge SLOT_RATIO + 2 (edge 1: the first with
    // rst_ni high), so it is seen high at the edge after.
    localparam int unsigned FIRST_PULSE_SEEN = RATIO + 3;
    localparam int unsigned MAX_REPORTS = 5;  // errors printed per kind

    bit traffic_on;
    bit top_down;  // ilx_top from just before its reset to after its init
    bit top_cmds_held;  // no new route command: a reset with none in flight
    bit em_down;  // ilx_em_top, the same
    bit em_checks_on;  // ilx_em_top with PHASE_EXT 1 in force
    bit checks_on;
    int unsigned em_gen;  // resets of ilx_em_top
    longint unsigned edge_n;

    // slot_phase_o: the last pulse, the reset window from rst_ni's fall to the first pulse
    // after its release, edges counted in it.
    bit phase_synced;
    bit phase_prev;
    longint unsigned last_pulse;
    bit top_window;
    int unsigned since_fall;
    int unsigned since_release;
    bit fall_in_pulse;
    int unsigned phase_errors;
    int unsigned phase_changes_off_edge;
    longint unsigned n_phase_changes, n_pulses_checked;
    int unsigned n_first_pulses;  // pulses at edge SLOT_RATIO + 2 after a release

    // Refusals: ilx_top's and ilx_em_top's own key handshakes.
    longint unsigned top_refused_after_pulse, top_refused_bad;
    longint unsigned em_refused_after_pulse, em_refused_bad;
    longint unsigned em_refused_in_window, em_offered_in_window;
    longint unsigned em_last_gap;  // last edge at which ilx_em_top took no key
    int unsigned em_reset_edges;
    longint unsigned top_out_in_reset, em_out_in_reset;

    // Per-run figures.
    int unsigned n_top_resets, n_em_resets, n_falls_in_pulse, n_hold_1, n_hold_100;
    int unsigned hold_min = 1000, hold_max;
    int unsigned n_epoch_checks, n_epoch_skipped;
    longint unsigned top_inflight_at_reset, em_inflight_at_reset;
    longint unsigned n_em_cmds_done, n_em_cmds_dropped, n_top_cmds_done, n_top_cmds_aborted;
    longint unsigned dropped_quiet, dropped_cut;  // ilx_top results left unchecked by resets
    int unsigned n_quiet;

    function new(string name);
      super.new(name);
      max_cycles = 3_000_000;
    endfunction

    // ilx_top's outputs while its rst_ni is low: no result (keys in flight are dropped), no
    // command taken (Ilex-LPM interface, Reset and init).
    function void top_port_cycle(virtual ilx_tb_if vif);
      if (!checks_on || vif.rst_ni === 1'b1) return;
      if (vif.result_valid !== 1'b0 || vif.cmd_tready !== 1'b0) begin
        top_out_in_reset++;
        if (top_out_in_reset <= MAX_REPORTS)
          tb_error($sformatf(
                   "ilx_top in reset (edge %0d after rst_ni fell): result_valid_o %b cmd_tready_o %b",
                   since_fall + 1,
                   vif.result_valid,
                   vif.cmd_tready
                   ));
      end
    endfunction

    function void phase_error(string msg);
      phase_errors++;
      if (phase_errors <= MAX_REPORTS) tb_error({"slot_phase_o: ", msg});
    endfunction

    // slot_phase_o at one edge, `level` being its value in the cycle that the edge ends.
    function void check_phase_level(logic level);
      bit high = level === 1'b1;
      bit due = phase_synced && edge_n - last_pulse == RATIO;
      if (level !== 1'b0 && level !== 1'b1) begin
        phase_error($sformatf("%b at edge %0d", level, edge_n));
        return;
      end
      if (!phase_synced) begin
        if (high && !top_window) begin
          phase_synced = 1;
          last_pulse   = edge_n;
        end
        return;
      end
      if (top_window && since_fall >= 3) begin
        // Low from the second edge after rst_ni falls, through reset, to the first pulse.
        if (since_release == FIRST_PULSE_SEEN) begin
          if (high) n_first_pulses++;
          if (!high)
            phase_error($sformatf(
                        "no pulse at edge %0d after the release (SLOT_RATIO %0d + 2)",
                        RATIO + 2,
                        RATIO
                        ));
          top_window = 0;
          last_pulse = edge_n;
          phase_synced = high;
        end else if (high) begin
          phase_error($sformatf(
                      "high %0d edges after rst_ni fell%s",
                      since_fall,
                      since_release != 0 ? $sformatf(
                          ", %0d after its release", since_release - 1) : ""
                      ));
        end
        return;
      end
      // Before the second edge after the fall the counter may still run: a pulse only when due;
      // at the first the level is the one of the cycle in which rst_ni fell, so it is due too.
      if (high && !due) begin
        phase_error($sformatf(
                    "high %0d cycles after the last pulse, SLOT_RATIO %0d", edge_n - last_pulse, RATIO
                    ));
        last_pulse = edge_n;
      end else if (!high && due && !(top_window && since_fall == 2)) begin
        phase_error($sformatf("no pulse %0d cycles after the last one", RATIO));
        phase_synced = 0;
      end else if (high) begin
        last_pulse = edge_n;
        n_pulses_checked++;
      end
    endfunction

    // Every edge: slot_phase_o and each block's refusals, from the copies written between
    // edges; ilx_em_top's outputs in its reset.
    task watch_edges();
      forever begin
        logic level;
        bit top_refused, em_offered, em_taken;
        @(posedge env.vif.clk);
        edge_n++;
        if (!checks_on) continue;
        level = joint_vif.phase_seen;
        if (top_window) begin
          since_fall++;
          if (env.vif.rst_ni === 1'b1) since_release++;
        end
        check_phase_level(level);
        // ilx_top: a refused key only in a reserved cycle, the slot cycle after a pulse.
        top_refused = joint_vif.top_key_valid === 1'b1 && joint_vif.top_key_ready !== 1'b1;
        if (!top_down && top_refused) begin
          if (phase_prev) top_refused_after_pulse++;
          else begin
            top_refused_bad++;
            if (top_refused_bad <= MAX_REPORTS)
              tb_error("ilx_top refused a key in a cycle that follows no slot_phase_o pulse");
          end
        end
        // ilx_em_top (PHASE_EXT 1): likewise; in ilx_top's reset only after a pulse that
        // ilx_top had launched before it.
        em_offered = joint_vif.em_valid_seen === 1'b1;
        em_taken   = em_offered && joint_vif.em_ready_seen === 1'b1;
        if (em_checks_on && !em_down) begin
          if (em_offered && !em_taken) begin
            if (top_window) em_refused_in_window++;
            if (phase_prev) em_refused_after_pulse++;
            else begin
              em_refused_bad++;
              if (em_refused_bad <= MAX_REPORTS)
                tb_error($sformatf(
                         "ilx_em_top refused a key in a cycle that follows no slot_phase_i pulse%s",
                         top_window ? $sformatf(
                             " (ilx_top's rst_ni fell %0d edges ago)", since_fall) : ""
                         ));
            end
          end
          if (top_window && em_offered) em_offered_in_window++;
        end
        if (!em_taken) em_last_gap = edge_n;
        // ilx_em_top in reset, from the second edge (key_ready is a copy written between
        // edges): no result, no key or command taken.
        if (em_env.vif.rst_ni !== 1'b1) begin
          em_reset_edges++;
          if (em_reset_edges >= 2 && (em_env.vif.result_valid !== 1'b0 ||
              em_env.vif.cmd_tready !== 1'b0 || joint_vif.em_ready_seen !== 1'b0)) begin
            em_out_in_reset++;
            if (em_out_in_reset <= MAX_REPORTS)
              tb_error($sformatf(
                       "ilx_em_top in reset: result_valid_o %b cmd_tready_o %b key_ready_o %b",
                       em_env.vif.result_valid,
                       em_env.vif.cmd_tready,
                       joint_vif.em_ready_seen
                       ));
          end
        end else em_reset_edges = 0;
        phase_prev = level === 1'b1;
      end
    endtask

    // Each fall of ilx_top's rst_ni opens the reset window of slot_phase_o.
    task watch_top_reset();
      forever begin
        @(negedge env.vif.rst_ni);
        if (!checks_on) continue;
        top_window = 1;
        since_fall = 0;
        since_release = 0;
        fall_in_pulse = joint_vif.slot_phase === 1'b1;
        if (fall_in_pulse) n_falls_in_pulse++;
      end
    endtask

    // slot_phase_o changes only at rising clock edges, at reset assertion too.
    task watch_phase_changes();
      forever begin
        @(joint_vif.slot_phase);
        if (checks_on) n_phase_changes++;
        if (checks_on && $time != joint_vif.last_rise) begin
          phase_changes_off_edge++;
          phase_error($sformatf(
                      "changed to %b at %0d ps, %0d ps after a rising clock edge%s",
                      joint_vif.slot_phase,
                      $time,
                      $time - joint_vif.last_rise,
                      env.vif.rst_ni !== 1'b1 ? " (rst_ni low)" : ""
                      ));
        end
      end
    endtask

    // Route commands on ilx_top, four outstanding, paused from its reset to its init and
    // while held.
    task top_traffic();
      ilx_cmd q[$];
      while (traffic_on && !tb_stop_request) begin
        if (top_down || top_cmds_held) begin
          @(posedge env.vif.clk);
          continue;
        end
        q.push_back(churn_cmd());
        while (q.size() >= 4 || (q.size() != 0 && (!traffic_on || top_cmds_held))) begin
          env.host.wait_done(q[0]);
          if (q[0].aborted) n_top_cmds_aborted++;
          else n_top_cmds_done++;
          void'(q.pop_front());
        end
      end
    endtask

    // Exact-match inserts and deletes one after another; a reset of the block drops the one
    // in progress.
    task em_traffic();
      while (traffic_on && !tb_stop_request) begin
        ilx_em_tb_pkg::em_cmd c;
        int unsigned gen;
        longint unsigned start;
        if (em_down) begin
          @(posedge env.vif.clk);
          continue;
        end
        gen = em_gen;
        c = tb_chance(60) || hosts.size() < 16 ? em_insert_host() : em_delete_host();
        start = edge_n;
        while (!c.done && em_gen == gen && !tb_stop_request) begin
          @(posedge env.vif.clk);
          if (edge_n - start > 60_000) begin
            tb_error($sformatf("no completion of %s in 60000 cycles", c.text));
            tb_stop_request = 1;
          end
        end
        if (c.done) n_em_cmds_done++;
        else n_em_cmds_dropped++;
      end
    endtask

    // ilx_em_top's EPOCH read twice in ilx_top's reset window: from the eighth edge after the
    // fall to 60 edges after the release slot_phase_i stays low, so with a key taken in
    // every cycle and a command waiting the block has no update slot and no change.
    task em_epoch_check(int unsigned round);
      logic [31:0] e1, e2;
      longint unsigned start;
      while (!top_window) @(posedge env.vif.clk);
      while (top_window && since_fall < 8) @(posedge env.vif.clk);
      start = edge_n;
      em_env.apb.rd(ilx_em_tb_pkg::REG_EPOCH, e1);
      while (top_window && since_release < FIRST_PULSE_SEEN - 8) @(posedge env.vif.clk);
      em_env.apb.rd(ilx_em_tb_pkg::REG_EPOCH, e2);
      if (!top_window || em_last_gap + 4 >= start || em_env.host.idle() || em_down) begin
        n_epoch_skipped++;
        return;
      end
      n_epoch_checks++;
      if (e1 != e2)
        tb_error($sformatf(
                 "round %0d: ilx_em_top's EPOCH went from %0d to %0d in ilx_top's reset, with a key taken in every cycle",
                 round,
                 e1,
                 e2
                 ));
    endtask

    function int unsigned pick_hold();
      int unsigned r = tb_rand(0, 99);
      if (r < 10) return 1;
      if (r < 20) return 100;
      return tb_rand(1, 100);
    endfunction

    task reset_top(int unsigned round);
      int unsigned hold = pick_hold();
      int unsigned assert_ps = tb_rand(1, 2499);
      int unsigned offset;
      string where;
      logic [31:0] v;
      bit quiet;
      longint unsigned dropped_before = env.sb.n_dropped;
      // Half the resets with no route command in flight: every result out before the reset
      // can then be checked; in the others the reset cuts commands off.
      quiet = tb_chance(50);
      if (quiet) begin
        n_quiet++;
        top_cmds_held = 1;
        env.host.wait_idle();
      end
      // The test's keys for ilx_em_top are ready before the parser switches to them.
      em_only_on = 1;
      if (tb_chance(60)) begin
        int unsigned r = tb_rand(0, 99);
        offset = r < 20 ? 0 : r < 30 ? 1 : r < 40 ? RATIO - 1 : tb_rand(0, RATIO - 1);
        @(posedge joint_vif.slot_phase);
        repeat (offset) @(posedge env.vif.clk);
        where = $sformatf("%0d edges after the one that raised slot_phase_o", offset);
      end else begin
        offset = tb_rand(1, 600);
        repeat (offset) @(posedge env.vif.clk);
        where = "a rising edge";
      end
      joint_vif.em_only <= 1'b1;
      top_down = 1;
      top_inflight_at_reset += env.sb.inflight.size();
      n_top_resets++;
      if (hold == 1) n_hold_1++;
      if (hold == 100) n_hold_100++;
      if (hold < hold_min) hold_min = hold;
      if (hold > hold_max) hold_max = hold;
      tb_info($sformatf(
              "round %0d: ilx_top rst_ni falls %0d ps after %s, held %0d cycles, %0d keys and %0d route commands in flight",
              round,
              assert_ps,
              where,
              hold,
              env.sb.inflight.size(),
              env.host.outstanding
              ));
      fork
        em_epoch_check(round);
      join_none
      env.reset(hold, assert_ps);
      // Results already out whose epoch bounds rest on a command the reset cut off cannot
      // be checked; with no command in flight there are none.
      if (quiet) dropped_quiet += env.sb.n_dropped - dropped_before;
      else dropped_cut += env.sb.n_dropped - dropped_before;
      env.wait_init();
      env.apb.rd(REG_EPOCH, v);
      if (v != 0) tb_error($sformatf("round %0d: ilx_top's EPOCH %0d after reset", round, v));
      env.wait_cycles(tb_rand(0, 40));
      @(posedge env.vif.clk);
      joint_vif.em_only <= 1'b0;
      top_down = 0;
      top_cmds_held = 0;
      @(posedge env.vif.clk);
      em_only_on = 0;
    endtask

    task reset_em(int unsigned round);
      int unsigned hold = pick_hold();
      repeat (tb_rand(1, 600)) @(posedge env.vif.clk);
      em_checks_on = 0;
      em_env.check_phase = 0;
      joint_vif.top_only <= 1'b1;
      em_down = 1;
      em_gen++;
      em_inflight_at_reset += em_env.sb.inflight.size();
      n_em_resets++;
      tb_info($sformatf(
              "round %0d: ilx_em_top reset, held %0d cycles, %0d keys in flight",
              round,
              hold,
              em_env.sb.inflight.size()
              ));
      em_env.reset(hold);
      hosts.delete();  // the table is empty after reset
      em_env.wait_init();
      em_env.expect_reg(ilx_em_tb_pkg::REG_EPOCH, 0, "EPOCH after reset");
      em_env.expect_reg(ilx_em_tb_pkg::REG_CONTROL, 32'(ilx_em_tb_pkg::TB_SLOT_RATIO),
                        "CONTROL after reset");
      em_env.apb.wr(ilx_em_tb_pkg::REG_CONTROL, {15'h0, 1'b1, 7'h0, 9'd64});
      // The write takes effect at the block's next own slot cycle; no command is waiting.
      em_env.wait_cycles(2 * RATIO + 8);
      em_env.check_phase = 1;
      em_checks_on = 1;
      @(posedge env.vif.clk);
      joint_vif.top_only <= 1'b0;
      em_down = 0;
    endtask

    virtual task run();
      ilx_em_tb_pkg::em_cmd pending[$];
      em_joint_top_observer observer = new(this);
      env.observers.push_back(observer);
      env.keys.gen.vrfs = vrfs;
      env.keys.gap_pct  = 60;
      load_table(60, 20, vrfs);
      em_env.apb.wr(ilx_em_tb_pkg::REG_CONTROL, {15'h0, 1'b1, 7'h0, 9'd64});
      em_env.check_phase = 1;
      for (int unsigned i = 0; i < 200 && !tb_stop_request; i++) begin
        pending.push_back(em_insert_host());
        if (pending.size() >= 8) em_env.wait_done(pending.pop_front());
      end
      em_env.wait_idle();
      // Saturating keys on both streams, both outputs ready, throughout.
      env.keys.gap_pct = 0;
      env.sink.stall_pct = 0;
      em_env.sink.stall_pct = 0;
      traffic_on = 1;
      em_checks_on = 1;
      checks_on = 1;
      fork
        drive_em_only();
        watch_em_intake();
        watch_edges();
        watch_top_reset();
        watch_phase_changes();
      join_none
      fork
        top_traffic();
        em_traffic();
        begin
          settle(300);
          for (int unsigned round = 0; round < RANDOM_ROUNDS && !tb_stop_request; round++) begin
            if (tb_chance(EM_RESET_PCT) || round == 5 || round == RANDOM_ROUNDS - 3)
              reset_em(round);
            else reset_top(round);
            env.wait_cycles(tb_rand(200, 1200));
          end
          traffic_on = 0;
        end
      join
      em_env.wait_idle();
      settle(300);
      checks_on = 0;
      tb_metric("joint_reset_top_resets", n_top_resets, "info");
      tb_metric("joint_reset_top_falls_in_pulse", n_falls_in_pulse, "info");
      tb_metric("joint_reset_top_hold_min", hold_min, "info");
      tb_metric("joint_reset_top_hold_max", hold_max, "info");
      tb_metric("joint_reset_top_holds_of_1", n_hold_1, "info");
      tb_metric("joint_reset_top_holds_of_100", n_hold_100, "info");
      tb_metric("joint_reset_em_resets", n_em_resets, "info");
      tb_metric("joint_reset_top_keys_in_flight_at_reset", top_inflight_at_reset, "info");
      tb_metric("joint_reset_top_resets_no_cmd", n_quiet, "info");
      tb_metric("joint_reset_top_unchecked_no_cmd", dropped_quiet, "info");
      tb_metric("joint_reset_top_unchecked_cmds_cut", dropped_cut, "info");
      tb_metric("joint_reset_em_keys_in_flight_at_reset", em_inflight_at_reset, "info");
      tb_metric("joint_reset_top_cmds_done", n_top_cmds_done, "info");
      tb_metric("joint_reset_top_cmds_aborted", n_top_cmds_aborted, "info");
      tb_metric("joint_reset_em_cmds_done", n_em_cmds_done, "info");
      tb_metric("joint_reset_em_cmds_dropped", n_em_cmds_dropped, "info");
      tb_metric("joint_reset_phase_errors", phase_errors, "0");
      tb_metric("joint_reset_phase_changes_off_edge", phase_changes_off_edge, "0");
      tb_metric("joint_reset_top_refused_after_pulse", top_refused_after_pulse, "info");
      tb_metric("joint_reset_top_refused_no_pulse", top_refused_bad, "0");
      tb_metric("joint_reset_em_refused_after_pulse", em_refused_after_pulse, "info");
      tb_metric("joint_reset_em_refused_no_pulse", em_refused_bad, "0");
      tb_metric("joint_reset_em_refused_in_top_reset", em_refused_in_window, "info");
      tb_metric("joint_reset_em_offered_in_top_reset", em_offered_in_window, "info");
      tb_metric("joint_reset_top_outputs_in_reset", top_out_in_reset, "0");
      tb_metric("joint_reset_em_outputs_in_reset", em_out_in_reset, "0");
      tb_metric("joint_reset_em_epoch_checks", n_epoch_checks, "info");
      tb_metric("joint_reset_em_epoch_checks_skipped", n_epoch_skipped, "info");
      tb_metric("joint_em_keys_per_64_min_top_reset", em_win_min, ">=63");
      tb_metric("joint_reset_top_results", env.sb.n_results, "info");
      tb_metric("joint_reset_top_results_checked", env.sb.n_checked, "info");
      tb_metric("joint_reset_em_results_checked", em_env.sb.n_results, "info");
      tb_metric("joint_reset_phase_changes_timed", n_phase_changes, "info");
      tb_metric("joint_reset_phase_pulses_checked", n_pulses_checked, "info");
      tb_metric("joint_reset_first_pulses_after_release", n_first_pulses,
                $sformatf("%0d", n_top_resets));
      if (n_phase_changes == 0 || n_pulses_checked == 0)
        tb_error("slot_phase_o: no change timed or no pulse checked");
      if (n_epoch_checks == 0) tb_error("no reset of ilx_top gave an EPOCH check of ilx_em_top");
      if (em_windows == 0) tb_error("no 64-cycle window of ilx_em_top's intake was measured");
      if (n_em_cmds_done == 0 || n_top_cmds_done == 0)
        tb_error("a block completed no command during the resets");
    endtask
  endclass
endpackage
