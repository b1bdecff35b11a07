// Joint test: route churn on ilx_top and exact-match inserts, deletes and a rehash together on
// one key stream; keys taken per 64 cycles with the slot phase joined (target 63) and with the
// exact-match block on its own counter (reported).
package em_joint_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::EM_KIND_IPV4;
  import ilx_em_pkg::EM_KIND_IPV6;
  import ilx_tb_pkg::*;
  import route_churn_pkg::route_churn_test;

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
endpackage
