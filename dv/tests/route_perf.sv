// Full-size run (make perf): the synthetic table loaded through the command port, then
// route churn under saturating lookups with the intake and command-time figures.
package route_perf_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class route_perf_test extends ilx_route_test;
    function new();
      super.new("route_perf");
      max_cycles = 400_000_000;
    endfunction

    virtual task run();
      ilx_cmd c;
      logic [VRF_W-1:0] vrf;
      bit af;
      int unsigned lens[$];
      logic [63:0] prefixes[$];
      logic [NH_W-1:0] hops[$];
      if (table_loader == null) begin
        tb_error("no synthetic table generator is installed");
        return;
      end
      env.keys.gap_pct = 90;
      table_loader.load(env);
      tb_metric("perf_routes_loaded", env.model.live_count, "info");
      env.keys.gap_pct   = 0;
      env.sink.stall_pct = 0;
      settle(500);
      clear_times();
      env.keys.start_measure();
      for (int i = 0; i < 400; i++) begin
        af  = tb_chance(20);
        vrf = tb_chance(80) ? 0 : VRF_W'(tb_rand(1, 511));
        if (tb_chance(50)) begin
          int unsigned len = pick_len(af);
          logic [63:0] p = pick_prefix(af, len, 64);
          env.keys.gen.add_target(vrf, af, len, p);
          c = env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
        end else begin
          env.model.routes_of(vrf, af, lens, prefixes, hops);
          if (lens.size() == 0) continue;
          c = env.host.delete(vrf, af, lens[0], prefixes[0]);
        end
        c.allow_oom = 1;
        env.host.wait_done(c);
        note_time(c);
      end
      env.keys.stop_measure();
      report_intake("_full", ">=63");
      report_cmd_times("_full", 1);
    endtask
  endclass

  route_perf_test route_perf_inst = new();
endpackage
