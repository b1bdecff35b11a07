// Joint testbench: ilx_top and ilx_em_top on one key stream (each IP key to ilx_top and, through
// a two-key queue, to ilx_em_top), ilx_top's slot_phase_o into ilx_em_top, each block with its
// own agents, reference model and scoreboard.
`timescale 1ps / 1ps
`include "ilx_tb_defs.svh"
`include "ilx_em_tb_defs.svh"

module ilx_em_joint_tb;
  import ilx_pkg::*;
  import ilx_em_pkg::*;

  logic clk = 1'b0;
  always #1250 clk = ~clk;  // 2.5 ns

  ilx_tb_if tb_if (.clk(clk));  // ilx_top agents: the parser's input, ilx_top's handshake
  ilx_em_tb_if em_if (.clk(clk));  // exact-match agents; their key port is observed only
  ilx_em_joint_if joint_if (.clk(clk));  // parser state for the joint test

  localparam int unsigned EM_QUEUE_DEPTH = 2;

  logic              top_key_valid;
  logic              top_key_ready;
  logic              top_key_taken;
  logic              em_push;
  ilx_em_key_t       em_push_key;
  logic              em_key_valid;
  logic              em_key_ready;
  logic              em_key_taken;
  logic              top_slot_phase;
  ilx_em_key_t       em_key_in;
  ilx_em_key_t       em_queue       [EM_QUEUE_DEPTH];
  logic        [1:0] em_queue_count;
  logic              em_queue_room;

  // The exact-match key of an IP key: host of its destination in its VRF.
  always_comb begin
    em_key_in.tag      = tb_if.key.tag;
    em_key_in.kind     = tb_if.key.af ? EM_KIND_IPV6 : EM_KIND_IPV4;
    em_key_in.table_id = EM_TABLE_W'(tb_if.key.vrf);
    em_key_in.value    = tb_if.key.dst;
  end

  // Parser: ilx_top takes a key while the queue has room, and the queue holds the exact-match
  // copy until ilx_em_top takes it. Room changes only with the pushing handshake and the queue
  // head only with ilx_em_top's, so both streams keep valid and data until their transfer.
  // With joint_if.em_only (ilx_top in reset) the test's keys go to ilx_em_top alone; with
  // joint_if.top_only (ilx_em_top in reset) ilx_top's keys are not queued for ilx_em_top.
  assign em_queue_room = em_queue_count < EM_QUEUE_DEPTH;
  assign top_key_valid = tb_if.key_valid && (em_queue_room || joint_if.top_only) &&
      !joint_if.em_only;
  assign tb_if.key_ready = top_key_ready && (em_queue_room || joint_if.top_only) &&
      !joint_if.em_only;
  assign top_key_taken = top_key_valid && top_key_ready;
  assign em_push = joint_if.em_only ? joint_if.em_key_valid && em_queue_room :
      top_key_taken && !joint_if.top_only;
  assign em_push_key = joint_if.em_only ? joint_if.em_key : em_key_in;
  assign em_key_valid = em_queue_count != 0;
  assign em_key_taken = em_key_valid && em_key_ready;

  always_ff @(posedge clk or negedge em_if.rst_ni) begin
    if (!em_if.rst_ni) begin
      em_queue_count <= '0;
      em_queue       <= '{default: '0};
    end else begin
      if (em_key_taken) em_queue[0] <= em_queue[1];
      if (em_push) em_queue[em_queue_count-2'(em_key_taken)] <= em_push_key;
      em_queue_count <= em_queue_count + 2'(em_push) - 2'(em_key_taken);
    end
  end

  ilx_top #(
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
  ) dut (
      .clk           (clk),
      .rst_ni        (tb_if.rst_ni),
      .key_valid_i   (top_key_valid),
      .key_ready_o   (top_key_ready),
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
      .slot_phase_o  (top_slot_phase)
  );

  ilx_em_top #(
      .EM_ROWS         (`ILX_EM_ROWS),
      .EM_SEARCH       (`ILX_EM_SEARCH),
      .SLOT_RATIO_RESET(`ILX_EM_SLOT_RATIO)
  ) em_dut (
      .clk           (clk),
      .rst_ni        (em_if.rst_ni),
      .key_valid_i   (em_key_valid),
      .key_ready_o   (em_key_ready),
      .key_i         (em_queue[0]),
      .result_valid_o(em_if.result_valid),
      .result_ready_i(em_if.result_ready),
      .result_o      (em_if.result),
      .cmd_tvalid_i  (em_if.cmd_tvalid),
      .cmd_tready_o  (em_if.cmd_tready),
      .cmd_tdata_i   (em_if.cmd_tdata),
      .cmd_tlast_i   (em_if.cmd_tlast),
      .cpl_tvalid_o  (em_if.cpl_tvalid),
      .cpl_tready_i  (em_if.cpl_tready),
      .cpl_tdata_o   (em_if.cpl_tdata),
      .cpl_tlast_o   (em_if.cpl_tlast),
      .psel_i        (em_if.psel),
      .penable_i     (em_if.penable),
      .pwrite_i      (em_if.pwrite),
      .paddr_i       (em_if.paddr),
      .pwdata_i      (em_if.pwdata),
      .pstrb_i       (em_if.pstrb),
      .pprot_i       (em_if.pprot),
      .prdata_o      (em_if.prdata),
      .pready_o      (em_if.pready),
      .pslverr_o     (em_if.pslverr),
      .irq_o         (em_if.irq),
      .slot_phase_i  (top_slot_phase)
  );

  assign tb_if.epoch = dut.commit_epoch;

  // The exact-match agents sample their key port at the clock edge; these copies of the
  // block's key handshake and phase input are written between edges, after the agents'
  // own (idle) key drive, so that the agents see what the block saw.
  always @(negedge clk) begin
    em_if.key_valid        <= em_key_valid;
    em_if.key_ready        <= em_key_ready;
    em_if.key              <= em_queue[0];
    em_if.slot_phase       <= top_slot_phase;
    joint_if.top_key_valid <= top_key_valid;
    joint_if.top_key_ready <= top_key_ready;
    joint_if.em_room       <= em_queue_room;
    joint_if.phase_seen    <= top_slot_phase;
    joint_if.em_valid_seen <= em_key_valid;
    joint_if.em_ready_seen <= em_key_ready;
  end
  assign joint_if.slot_phase = top_slot_phase;

  // Monitors of both testbenches, as in their own tops.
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

  ilx_tb_pkg::ilx_env top_env;
  ilx_em_tb_pkg::em_env em_tb_env;
  em_joint_pkg::em_joint_test test;
  em_joint_pkg::em_joint_top_reset_test top_reset_test;
  em_joint_pkg::em_joint_reset_random_test reset_random_test;
  string test_name;

  initial begin
    joint_if.em_only = 1'b0;
    joint_if.top_only = 1'b0;
    joint_if.em_key_valid = 1'b0;
    joint_if.em_key = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "em_joint_ilx_top";
    if (test_name == "em_joint_ilx_top") test = new(test_name, 1);
    else if (test_name == "em_joint_own_phase") test = new(test_name, 0);
    else if (test_name == "em_joint_top_reset") begin
      top_reset_test = new(test_name);
      test = top_reset_test;
    end else if (test_name == "em_joint_reset_random") begin
      reset_random_test = new(test_name);
      test = reset_random_test;
    end else begin
      $display(
          "ERROR no test named '%s' (em_joint_ilx_top, em_joint_own_phase, em_joint_top_reset, em_joint_reset_random)",
          test_name);
      $display("TEST %s FAILED", test_name);
      $finish;
    end
    ilx_tb_pkg::tb_verbose = $test$plusargs("VERBOSE");
    ilx_em_tb_pkg::tb_verbose = $test$plusargs("VERBOSE");
    top_env = new(tb_if);
    em_tb_env = new(em_if);
    test.env = top_env;
    test.em_env = em_tb_env;
    test.joint_vif = joint_if;
    test.configure();
    top_env.watchdog_cycles   = test.max_cycles;
    em_tb_env.watchdog_cycles = test.max_cycles;
    $display("INFO  test %s, VRF_COUNT %0d NODE_DEPTH %0d, EM_ROWS %0d EM_SEARCH %0d", test_name,
             `ILX_VRF_COUNT, `ILX_NODE_DEPTH, `ILX_EM_ROWS, `ILX_EM_SEARCH);
    fork
      begin
        if (ilx_em_hash_model_pkg::em_hash_self_check() != 0)
          ilx_em_tb_pkg::tb_error("hash model differs from the worked vectors");
        fork
          top_env.start();
          em_tb_env.start();
        join
        if (!ilx_tb_pkg::tb_stop_request && !ilx_em_tb_pkg::tb_stop_request) test.run();
        top_env.drain();
        em_tb_env.drain();
      end
      wait (ilx_tb_pkg::tb_stop_request || ilx_em_tb_pkg::tb_stop_request);
    join_any
    top_env.running   = 0;
    em_tb_env.running = 0;
    top_env.report_summary();
    em_tb_env.report_summary();
    if (ilx_tb_pkg::tb_errors == 0 && ilx_em_tb_pkg::tb_errors == 0 &&
        !ilx_tb_pkg::tb_stop_request && !ilx_em_tb_pkg::tb_stop_request)
      $display("TEST %s PASSED", test_name);
    else
      $display(
          "TEST %s FAILED (%0d ilx_top errors, %0d exact-match errors)",
          test_name,
          ilx_tb_pkg::tb_errors,
          ilx_em_tb_pkg::tb_errors
      );
    $finish;
  end
endmodule
