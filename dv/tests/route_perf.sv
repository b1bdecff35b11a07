// Full-size run (make perf): the synthetic table loaded through the command port, bank fill,
// then the churn mix under saturating lookups with the intake, latency and command-time figures.
package route_perf_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  localparam int unsigned TABLE_ROUTES = 150_000;  // 120K IPv4 and 30K IPv6 prefixes

  class route_perf_test extends ilx_route_test;
    function new();
      super.new("route_perf");
      max_cycles = 400_000_000;
    endfunction

    // Bank fill from FREE_WORDS, scratch counted as used (as the table fit figures).
    task report_fill();
      int unsigned fw[NUM_POOLS];
      env.quiesce();
      env.read_free_words(fw);
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        int unsigned depth = route_pool_depth(p);
        string name = (p == POOL_RESULT) ? "perf_result_bank" : $sformatf("perf_node_bank%0d", p);
        tb_metric({name, "_pct"}, $floor(1000.0 * real'(depth - fw[p]) / real'(depth) + 0.5) / 10.0,
                  "info");
        tb_metric({name, "_free_words"}, fw[p], "info");
      end
    endtask

    // One command of the churn mix of route_churn: 45% new route, 15% next-hop change,
    // 40% delete; most in VRF 0, the rest in the VPN tables.
    function ilx_cmd churn_cmd();
      int unsigned r = tb_rand(0, 99);
      bit af = tb_chance(20);
      logic [VRF_W-1:0] vrf = tb_chance(80) ? 0 : VRF_W'(tb_rand(1, 511));
      int unsigned lens[$];
      logic [63:0] prefixes[$];
      logic [NH_W-1:0] hops[$];
      ilx_cmd c;
      if (r >= 45) env.model.routes_of(vrf, af, lens, prefixes, hops);
      if (r < 45 || lens.size() == 0) begin
        int unsigned len = pick_len(af);
        logic [63:0] p = pick_prefix(af, len, 64);
        env.keys.gen.add_target(vrf, af, len, p);
        c = env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
      end else begin
        int unsigned k = tb_rand(0, lens.size() - 1);
        if (r < 60) c = env.host.insert(vrf, af, lens[k], prefixes[k], hops[k] ^ 20'h1);
        else c = env.host.delete(vrf, af, lens[k], prefixes[k]);
        env.keys.gen.push_under(vrf, af, lens[k], prefixes[k], 2);
      end
      c.allow_oom = 1;  // counted: the loaded table must leave room for the churn
      return c;
    endfunction

    virtual task run();
      ilx_cmd c;
      int unsigned n_oom;
      real mean;
      if (table_loader == null) begin
        tb_error("no synthetic table generator is installed");
        return;
      end
      env.keys.gap_pct = 90;
      table_loader.load(env);
      tb_metric("perf_routes_loaded", env.model.live_count, $sformatf("%0d", TABLE_ROUTES));
      if (env.model.live_count != TABLE_ROUTES)
        tb_error($sformatf("%0d routes live after loading %0d", env.model.live_count, TABLE_ROUTES));
      report_fill();
      env.keys.gap_pct   = 0;
      env.sink.stall_pct = 0;
      settle(500);
      clear_times();
      env.keys.start_measure();
      env.sb.start_latency(tb_cycle);
      for (int i = 0; i < 400; i++) begin
        c = churn_cmd();
        env.host.wait_done(c);
        if (c.status == ST_OUT_OF_MEMORY) n_oom++;
        note_time(c);
      end
      env.keys.stop_measure();
      env.sb.stop_latency();
      report_intake("_full", ">=63");
      report_cmd_times("_full", 1);
      tb_metric("latency_v4_max_full", env.sb.lat_max[0], "<=48");
      tb_metric("latency_v6_max_full", env.sb.lat_max[1], "<=48");
      tb_metric("latency_v4_min_full", env.sb.lat_min[0], "info");
      tb_metric("latency_v6_min_full", env.sb.lat_min[1], "info");
      tb_metric("perf_churn_out_of_memory", n_oom, "0");
      mean = cmd_time_n ? real'(cmd_time_sum) / cmd_time_n : 0;
      if (env.keys.win_min < 63)
        tb_error($sformatf("intake %0d keys in a 64-cycle window under churn, target 63",
                           env.keys.win_min));
      if (env.sb.lat_n[0] == 0 || env.sb.lat_n[1] == 0) tb_error("no latency sample");
      if (env.sb.lat_max[0] > 48 || env.sb.lat_max[1] > 48)
        tb_error($sformatf("latency %0d/%0d cycles (v4/v6) with the output ready, target 48",
                           env.sb.lat_max[0], env.sb.lat_max[1]));
      if (mean > 4000.0 || cmd_time_max > 40000)
        tb_error($sformatf("route command time mean %0.0f / worst %0d cycles, target 4000 / 40000",
                           mean, cmd_time_max));
      if (n_oom != 0) tb_error($sformatf("%0d churn commands ran out of memory", n_oom));
    endtask
  endclass

  route_perf_test route_perf_inst = new();
endpackage
