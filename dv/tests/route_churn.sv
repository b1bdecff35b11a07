// Random route churn on a loaded reduced table under saturating lookups: intake per 64
// cycles and command times at SLOT_RATIO 64 (targets) and at 16 and 256 (reported).
package route_churn_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  localparam logic [VRF_W-1:0] DEEP_VRF = 7;

  class route_churn_test extends ilx_route_test;
    int unsigned ratio;
    int unsigned n_measured;
    int unsigned n_pipelined;
    logic [VRF_W-1:0] vrfs[$];

    function new(string name, int unsigned ratio, int unsigned n_measured,
                 int unsigned n_pipelined);
      super.new(name);
      this.ratio = ratio;
      this.n_measured = n_measured;
      this.n_pipelined = n_pipelined;
      max_cycles = 4_000_000;
      vrfs = '{0, 1, 5, 33};
    endfunction

    // One random command of the churn mix: 45% new route, 15% next-hop change, 40% delete.
    function ilx_cmd churn_cmd();
      int unsigned r = tb_rand(0, 99);
      bit af = tb_chance(30);
      logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
      ilx_cmd c;
      c = churn_route(vrf, af, r, 45, 60);
      c.allow_oom = 1;  // the reduced banks may fill; an OUT_OF_MEMORY must change nothing
      return c;
    endfunction

    // Measured churn: one command at a time, its time from first beat to completion.
    task measured_churn(int unsigned n, string sfx, bit with_targets);
      ilx_cmd c;
      clear_times();
      env.keys.start_measure();
      for (int i = 0; i < n; i++) begin
        c = churn_cmd();
        env.host.wait_done(c);
        note_time(c);
      end
      env.keys.stop_measure();
      report_intake(sfx, with_targets ? ">=63" : "info");
      report_cmd_times(sfx, with_targets);
      if (with_targets && env.keys.win_min < 63)
        tb_error($sformatf(
                 "intake %0d keys in a 64-cycle window under churn, target 63", env.keys.win_min));
    endtask

    virtual task run();
      ilx_cmd c;
      ilx_cmd q[$];
      ilx_key_gen::target_t saved[$];
      logic [63:0] deep[$];
      string sfx = $sformatf("_r%0d", ratio);
      env.keys.gen.vrfs = vrfs;
      env.keys.gap_pct  = 60;
      load_table(240, 80, vrfs);
      set_slot_ratio(ratio);
      // IPv6 /64 routes in a VRF of their own: keys under them read every bank.
      for (int i = 0; i < 6; i++) begin
        deep.push_back(tb_rand64());
        ins(DEEP_VRF, 1, 64, deep[i], NH_W'(20'hDEE00 + i), c);
      end
      // Measured phases: output always ready, saturating keys of the usual mix, then keys
      // that all walk the full IPv6 depth so that only reserved cycles are left for updates.
      env.keys.gap_pct   = 0;
      env.sink.stall_pct = 0;
      settle(200);
      measured_churn(n_measured, sfx, ratio == 64);
      saved = env.keys.gen.targets;
      env.keys.gen.clear_targets();
      foreach (deep[i]) env.keys.gen.add_target(DEEP_VRF, 1, 64, deep[i]);
      env.keys.gen.random_pct = 0;
      measured_churn(n_measured / 2, {"_deep", sfx}, ratio == 64);
      env.keys.gen.targets = saved;
      env.keys.gen.random_pct = 10;
      // Function phase: commands queued back to back, random output backpressure.
      // Commands queued past the command FIFO's depth, with completion backpressure.
      env.sink.stall_pct = 20;
      env.host.cpl_stall_pct = 30;
      env.host.cmd_gap_pct = 10;
      for (int i = 0; i < n_pipelined; i++) begin
        q.push_back(churn_cmd());
        if (q.size() >= 24) env.host.wait_done(q.pop_front());
      end
      foreach (q[i]) env.host.wait_done(q[i]);
      env.host.cpl_stall_pct = 0;
      env.host.cmd_gap_pct   = 0;
      settle(300);
      env.check_free_words("after churn");
      // Flush every table: the allocator must be back to its initial state.
      flush_tables(vrfs);
      flush_expect(DEEP_VRF, 1, 0, 0, ST_OK);
      settle(300);
      expect_init_free_words("after flushing every table");
    endtask
  endclass

  route_churn_test route_churn_inst = new("route_churn", 64, 150, 60);
  route_churn_test route_churn_r16_inst = new("route_churn_r16", 16, 80, 30);
  route_churn_test route_churn_r256_inst = new("route_churn_r256", 256, 60, 20);
endpackage
