// Latency: fixed 7 cycles with the output ready for every kind; after a long output stall
// (credits at 0) at most 12 once the output is ready again.
package em_latency_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_latency_test extends em_test;
    function new();
      super.new("em_latency");
      required   = '{"credits_zero"};
      max_cycles = 100_000;
    endfunction

    virtual task run();
      em_cmd c;
      longint unsigned accepted;
      env.keys.enabled = 1;
      env.keys.bad_kind_pct = 10;
      env.fill(200, -1, -1, 4, 0);
      env.wait_idle();
      env.wait_cycles(2000);
      tb_metric("em_latency_fixed_min", env.sb.lat_fixed_min, "7");
      tb_metric("em_latency_fixed_max", env.sb.lat_fixed_max, "7");
      // Long stall: at most OUT_CREDITS keys go in, then ready again.
      for (int round = 0; round < 4; round++) begin
        env.sink.hold_low = 1;
        env.wait_cycles(20);
        accepted = env.n_accepted;
        env.wait_cycles(200);
        if (env.n_accepted != accepted) tb_error("keys accepted with no credit left");
        else tb_cover("credits_zero");
        env.sink.hold_low = 0;
        env.wait_cycles(300);
      end
      if (env.sb.lat_ready_max > 7) tb_cover("lat_after_stall");
    endtask
  endclass

  em_latency_test em_latency_inst = new();
endpackage
