// Testbench top: ilx_em_top at the build's parameters, 400 MHz clock, and the test runner.
`timescale 1ps / 1ps
`include "ilx_em_tb_defs.svh"

module ilx_em_tb;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  logic clk = 1'b0;
  always #1250 clk = ~clk;  // 2.5 ns

  ilx_em_tb_if tb_if (.clk(clk));

  ilx_em_top #(
      .EM_ROWS         (`ILX_EM_ROWS),
      .EM_SEARCH       (`ILX_EM_SEARCH),
      .SLOT_RATIO_RESET(`ILX_EM_SLOT_RATIO)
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
      .slot_phase_i  (tb_if.slot_phase)
  );

  bind ilx_sram_sp_model ilx_em_tb_tap #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_em_tap (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata)
  );

  bind ilx_sram_1r1w_model ilx_em_tb_tap_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_em_tap (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .ren  (ren),
      .raddr(raddr)
  );

  bind ilx_ram_1r1w ilx_em_tb_flop_hook #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .ALWAYS_MACRO(ALWAYS_MACRO)
  ) u_em_flop_hook (
      .clk  (clk),
      .we   (we_i),
      .waddr(waddr_i)
  );

  em_env  env;
  em_test test;
  string  test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!em_test_registry.exists(test_name)) begin
      $display("ERROR no test named '%s'; registered:", test_name);
      foreach (em_test_registry[n]) $display("  %s", n);
      $display("TEST %s FAILED", test_name);
      $finish;
    end
    tb_verbose = $test$plusargs("VERBOSE");
    if ($test$plusargs("NO_RTL_ASSERTIONS")) $assertoff(0, dut);
    if ($test$plusargs("LIST_RAMS")) begin
      #2;
      foreach (ilx_sram_fault_pkg::macros[i])
      $display(
          "INFO  macro %s (%0d x %0d)",
          ilx_sram_fault_pkg::macros[i].macro_path,
          ilx_sram_fault_pkg::macros[i].depth,
          ilx_sram_fault_pkg::macros[i].width
      );
      foreach (ilx_sram_fault_pkg::flop_rams[i])
      $display("INFO  flop RAM %s (%0d x %0d)", ilx_sram_fault_pkg::flop_rams[i].ram_path,
               ilx_sram_fault_pkg::flop_rams[i].depth, ilx_sram_fault_pkg::flop_rams[i].width);
      for (int w = 0; w < EM_WAYS; w++)
      $display("INFO  way %0d: %0d macros", w, ram_mon.way_macros(w));
    end
    test = em_test_registry[test_name];
    env = new(tb_if);
    test.env = env;
    test.configure();
    env.watchdog_cycles = test.max_cycles;
    $display("INFO  test %s, EM_ROWS %0d EM_SEARCH %0d SLOT_RATIO %0d", test_name, TB_EM_ROWS,
             TB_EM_SEARCH, TB_SLOT_RATIO);
    fork
      begin
        if (ilx_em_hash_model_pkg::em_hash_self_check() != 0)
          tb_error("hash model differs from the worked vectors of the specification");
        if (test.needs_dut) env.start();
        if (!test.needs_dut) test.run();
        else if (!tb_stop_request) begin
          if (ram_mon.way_macros(0) == 0) tb_error("no SRAM macro model found for way 0");
          test.run();
          env.drain();
        end
      end
      wait (tb_stop_request);
    join_any
    env.running = 0;
    env.report_summary();
    foreach (test.required[i])
    if (!tb_cover_hits.exists(test.required[i]))
      tb_error($sformatf("cover point %s not reached", test.required[i]));
    if (tb_errors == 0 && !tb_stop_request) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, tb_errors);
    $finish;
  end
endmodule
