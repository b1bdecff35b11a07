// Output credit at the ports: with the output held and keys offered every cycle, the block
// takes keys until OUT_CREDITS results wait inside it, and no further.
package sys_output_credit_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class sys_output_credit_test extends ilx_route_test;
    function new();
      super.new("sys_output_credit");
      max_cycles = 100_000;
    endfunction

    virtual function void configure();
      super.configure();
      env.sink.stall_pct = 0;
    endfunction

    virtual task run();
      ilx_cmd c;
      ins(0, 0, 8, v4(10, 0, 0, 0), 20'hA, c);
      env.keys.gen.vrfs = '{0};
      for (int round = 0; round < 8; round++) begin
        int unsigned held;
        env.wait_cycles(tb_rand(50, 400));
        env.sink.hold = 1;
        env.wait_cycles(200);
        held = env.sb.inflight.size();  // accepted, result not yet delivered
        tb_info($sformatf("round %0d: %0d results held with the output stalled", round, held));
        if (held != TB_OUT_CREDITS)
          tb_error($sformatf(
                   "%0d keys taken and not delivered with the output held; output credit is %0d",
                   held,
                   TB_OUT_CREDITS
                   ));
        env.sink.hold = 0;
      end
    endtask
  endclass

  sys_output_credit_test sys_output_credit_inst = new();
endpackage
