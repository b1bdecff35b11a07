// Route commands while the result output is stalled (old keys cannot leave the block), and
// latency with the output ready, before and after a long stall.
package route_stall_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  // Wait for a completion at most `limit` cycles; 0 when it did not come.
  task automatic wait_within(ilx_env env, ilx_cmd c, int unsigned limit, output bit ok);
    longint unsigned start = tb_cycle;
    while (!c.done && tb_cycle - start < limit) @(posedge env.vif.clk);
    ok = c.done;
  endtask

  class route_stall_delete_test extends ilx_route_test;
    function new();
      super.new("route_stall_delete");
      max_cycles = 200_000;
    endfunction

    virtual task run();
      ilx_cmd c;
      bit ok;
      int unsigned len;
      int unsigned lens[$];
      logic [63:0] prefixes[$];
      logic [NH_W-1:0] hops[$];
      env.keys.gen.vrfs = '{0, 1};
      env.keys.gap_pct  = 50;
      load_table(40, 20, '{0, 1});
      env.keys.gap_pct = 0;
      settle(500);
      for (int round = 0; round < 4; round++) begin
        bit af = round[0];
        // Fill the pipe and the result FIFO, then hold the output.
        env.sink.hold = 1;
        env.wait_cycles(200);
        if (env.vif.key_ready === 1'b1 && env.keys.holding)
          tb_error("key_ready high with the output stalled and no credits left");
        env.model.routes_of(0, af, lens, prefixes, hops);
        if (lens.size() == 0) begin
          tb_error("no route to delete");
          break;
        end
        c = env.host.delete(0, af, lens[0], prefixes[0]);
        wait_within(env, c, 20_000, ok);
        if (!ok)
          tb_error($sformatf("%s did not complete while the output was stalled", c.describe()));
        len = pick_len(af);
        c   = env.host.insert(0, af, len, pick_prefix(af, len), 20'h5A5A5);
        wait_within(env, c, 20_000, ok);
        if (!ok)
          tb_error($sformatf("%s did not complete while the output was stalled", c.describe()));
        // Results waiting in the FIFO are not in flight: the superseded blocks are free now.
        env.check_free_words("output stalled after a delete and an insert");
        env.wait_cycles(tb_rand(100, 2000));
        env.sink.stall_pct = 0;  // output ready from here on, for the latency bound
        env.sink.hold = 0;
        env.sb.start_latency(tb_cycle);
        env.wait_cycles(600);
        env.sb.stop_latency();
        env.sink.stall_pct = 15;
        if (env.sb.lat_max[0] > 46 || env.sb.lat_max[1] > 46)
          tb_error($sformatf(
                   "latency after a stall %0d/%0d cycles (v4/v6), specified <= 46",
                   env.sb.lat_max[0],
                   env.sb.lat_max[1]
                   ));
      end
    endtask
  endclass

  class route_latency_test extends ilx_route_test;
    function new();
      super.new("route_latency");
      max_cycles = 100_000;
    endfunction

    virtual function void configure();
      super.configure();
      env.sink.stall_pct = 0;
    endfunction

    virtual task run();
      int unsigned worst;
      env.keys.gen.vrfs = '{0, 1};
      env.keys.gap_pct  = 50;
      load_table(30, 30, '{0, 1});
      env.keys.gap_pct = 0;
      settle(200);
      env.sb.start_latency(tb_cycle);
      env.wait_cycles(3000);
      env.sb.stop_latency();
      tb_metric("latency_v4_cycles", env.sb.lat_max[0], "<=48");
      tb_metric("latency_v6_cycles", env.sb.lat_max[1], "<=48");
      if (env.sb.lat_n[0] == 0 || env.sb.lat_n[1] == 0) tb_error("no latency sample");
      if (env.sb.lat_max[0] != env.sb.lat_min[0] || env.sb.lat_max[1] != env.sb.lat_min[1])
        tb_error($sformatf(
                 "latency not fixed with the output ready: v4 %0d..%0d v6 %0d..%0d",
                 env.sb.lat_min[0],
                 env.sb.lat_max[0],
                 env.sb.lat_min[1],
                 env.sb.lat_max[1]
                 ));
      if (env.sb.lat_max[0] != KEY_TO_RESULT_LAT || env.sb.lat_max[1] != KEY_TO_RESULT_LAT)
        tb_error($sformatf(
                 "latency %0d/%0d, specified %0d with the FIFO empty",
                 env.sb.lat_max[0],
                 env.sb.lat_max[1],
                 KEY_TO_RESULT_LAT
                 ));
      // Long stall, then the output ready again: keys accepted from then on.
      worst = 0;
      for (int i = 0; i < 3; i++) begin
        env.sink.hold = 1;
        env.wait_cycles(1000 + 1000 * i);
        env.sink.hold = 0;
        env.sb.start_latency(tb_cycle);
        env.wait_cycles(1000);
        env.sb.stop_latency();
        if (env.sb.lat_max[0] > worst) worst = env.sb.lat_max[0];
        if (env.sb.lat_max[1] > worst) worst = env.sb.lat_max[1];
      end
      tb_metric("latency_after_stall_cycles", worst, "<=48");
      if (worst > 48) tb_error($sformatf("latency after a stall %0d > 48", worst));
    endtask
  endclass

  route_stall_delete_test route_stall_delete_inst = new();
  route_latency_test route_latency_inst = new();
endpackage
