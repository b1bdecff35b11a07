// Testbench top: ilx_top at the build's parameters, 400 MHz clock, and the test runner.
`timescale 1ps / 1ps
`include "ilx_tb_defs.svh"

module ilx_tb;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  logic clk = 1'b0;
  always #1250 clk = ~clk;  // 2.5 ns

  ilx_tb_if tb_if (.clk(clk));

  // A synthesized netlist (ILX_GLS) has its parameters fixed by synthesis.
  ilx_top #(
`ifndef ILX_GLS
      .VRF_COUNT       (`ILX_VRF_COUNT),
      .NODE_DEPTH      (`ILX_NODE_DEPTH),
      .RESULT_DEPTH    (`ILX_RESULT_DEPTH),
      .CUT_DEPTH       (`ILX_CUT_DEPTH),
      .RULE_ROWS       (`ILX_RULE_ROWS),
      .RULES_PER_BUCKET(`ILX_RULES_PER_BUCKET),
      .ACL_TABLES      (`ILX_ACL_TABLES),
      .OUT_CREDITS     (`ILX_OUT_CREDITS),
      .ACL_STAGE_DEPTH (`ILX_ACL_STAGE_DEPTH),
      .SLOT_RATIO_RESET(`ILX_SLOT_RATIO)
`endif
  ) dut (
      .clk           (clk),
      .rst_ni        (tb_if.rst_ni),
      .key_valid_i   (tb_if.key_valid),
      .key_ready_o   (tb_if.key_ready),
      .key_i         (tb_if.key),
      .result_valid_o(tb_if.result_valid),
      .result_ready_i(tb_if.result_ready),
      .result_o      (tb_if.result),
      .cmd_tvalid_i  (tb_if.cmd_tvalid),
      .cmd_tready_o  (tb_if.cmd_tready),
      .cmd_tdata_i   (tb_if.cmd_tdata),
      .cmd_tlast_i   (tb_if.cmd_tlast),
      .cpl_tvalid_o  (tb_if.cpl_tvalid),
      .cpl_tready_i  (tb_if.cpl_tready),
      .cpl_tdata_o   (tb_if.cpl_tdata),
      .cpl_tlast_o   (tb_if.cpl_tlast),
      .psel_i        (tb_if.psel),
      .penable_i     (tb_if.penable),
      .pwrite_i      (tb_if.pwrite),
      .paddr_i       (tb_if.paddr),
      .pwdata_i      (tb_if.pwdata),
      .pstrb_i       (tb_if.pstrb),
      .pprot_i       (tb_if.pprot),
      .prdata_o      (tb_if.prdata),
      .pready_o      (tb_if.pready),
      .pslverr_o     (tb_if.pslverr),
      .irq_o         (tb_if.irq),
      .slot_phase_o  (tb_if.slot_phase)
  );

  ilx_tb_mon_slot_phase #(
      .SLOT_RATIO_RESET(`ILX_SLOT_RATIO)
  ) u_slot_phase_mon (
      .clk       (clk),
      .rst_ni    (tb_if.rst_ni),
      .psel      (tb_if.psel),
      .penable   (tb_if.penable),
      .pwrite    (tb_if.pwrite),
      .paddr     (tb_if.paddr),
      .pwdata    (tb_if.pwdata),
      .pready    (tb_if.pready),
      .pslverr   (tb_if.pslverr),
      .slot_phase(tb_if.slot_phase)
  );

`ifdef ILX_GLS
  assign tb_if.epoch = '0;
`else
  assign tb_if.epoch = dut.commit_epoch;

  // Every macro write reaches the write-invariant monitor.
  bind ilx_sram_sp_model ilx_tb_mon_tap #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tb_tap (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata)
  );

  // Flop arrays of the 1R1W wrapper (small FIFOs) have no macro model: this hook logs their
  // accesses and flips their bits.
  bind ilx_ram_1r1w ilx_tb_mon_flop_ram #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .ALWAYS_MACRO(ALWAYS_MACRO)
  ) u_tb_flop_ram (
      .clk  (clk),
      .we   (we_i),
      .waddr(waddr_i),
      .wdata(wdata_i),
      .re   (re_i),
      .raddr(raddr_i)
  );
`endif

  // Reads and writes of watched RAMs (FIFO error tests) reach the RAM access log.
  bind ilx_sram_sp_model ilx_tb_mon_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tb_ram_tap (
      .clk  (clk),
      .wen  (ce && we),
      .waddr(addr),
      .wdata(wdata),
      .ren  (ce && !we),
      .raddr(addr)
  );
  bind ilx_sram_1r1w_model ilx_tb_mon_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tb_ram_tap (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .ren  (ren),
      .raddr(raddr)
  );

  ilx_env  env;
  ilx_test test;
  string   test_name;

  initial begin
`ifdef ILX_GLS
    tb_ports_only = 1;
`endif
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!ilx_test_registry.exists(test_name)) begin
      $display("ERROR no test named '%s'; registered:", test_name);
      foreach (ilx_test_registry[n]) $display("  %s", n);
      $display("TEST %s FAILED", test_name);
      $finish;
    end
    tb_verbose = $test$plusargs("VERBOSE");
    // Diagnosis only: +NO_RTL_ASSERTIONS turns the design's bound checkers off, so that a run
    // stopped by one shows what the ports do after it.
    if ($test$plusargs("NO_RTL_ASSERTIONS")) $assertoff(0, dut);
    if ($test$plusargs("LIST_RAMS")) begin
      #1;
      foreach (mem_mon.macros[i])
      $display(
          "INFO  macro %s (%0d x %0d)",
          mem_mon.macros[i].path,
          mem_mon.macros[i].depth,
          mem_mon.macros[i].width
      );
      foreach (ilx_sram_fault_pkg::flop_rams[i])
      $display(
          "INFO  flop RAM %s (%0d x %0d)",
          ilx_sram_fault_pkg::flop_rams[i].ram_path,
          ilx_sram_fault_pkg::flop_rams[i].depth,
          ilx_sram_fault_pkg::flop_rams[i].width
      );
    end
    test = ilx_test_registry[test_name];
    env = new(tb_if);
    test.env = env;
    test.configure();
    env.watchdog_cycles = test.max_cycles;
    $display("INFO  test %s, VRF_COUNT %0d NODE_DEPTH %0d RESULT_DEPTH %0d SLOT_RATIO %0d",
             test_name, TB_VRF_COUNT, TB_NODE_DEPTH, TB_RESULT_DEPTH, TB_SLOT_RATIO);
    env.start();
    fork
      begin
        test.run();
        env.drain();
      end
      wait (tb_stop_request);
    join_any
    env.running = 0;
    env.report_summary();
    u_slot_phase_mon.report();
    if (tb_errors == 0 && !tb_stop_request) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
    $finish;
  end
endmodule
