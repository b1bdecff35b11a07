// ilx_commit reserved-slot ratio outside the register's 16..256 range: the spacing
// of reserved cycles stays at the nearest bound.
module tb_commit_clamp;
  import ilx_pkg::*;

  localparam int unsigned RULES_PER_BUCKET = 8;
  localparam int unsigned ACL_STAGE_DEPTH = 4;
  localparam int unsigned ACL_TABLES = 16;
  localparam int unsigned CUT_DEPTH = 512;
  localparam int unsigned RULE_ROWS = 256;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                 init_done;
  logic              [SLOT_RATIO_W-1:0] slot_ratio;
  logic                                 reserved;
  logic                                 slot_phase;
  logic                                 upd_busy;
  logic              [     EPOCH_W-1:0] epoch;
  logic                                 older_inflight;
  logic                                 route_req;
  logic                                 route_gnt;
  logic                                 route_vis_done;
  logic                                 cmd_valid;
  logic                                 cmd_ready;
  ilx_acl_cmd_t                         cmd;
  logic                                 cpl_valid;
  logic                                 cpl_ready;
  ilx_cpl_t                             cpl;
  logic                                 alloc_req_valid[   NUM_ACL_POOLS];
  logic                                 alloc_req_ready[   NUM_ACL_POOLS];
  ilx_alloc_req_t                       alloc_req      [   NUM_ACL_POOLS];
  logic                                 alloc_rsp_valid[   NUM_ACL_POOLS];
  ilx_alloc_rsp_t                       alloc_rsp      [   NUM_ACL_POOLS];
  logic                                 dfl_valid;
  logic                                 dfl_ready;
  ilx_dfl_entry_t                       dfl;
  logic                                 dfl_rsp_valid;
  ilx_alloc_status_e                    dfl_rsp;
  ilx_cut_upd_req_t                     cut_req        [      CUT_LEVELS];
  logic                                 cut_ack        [      CUT_LEVELS];
  ilx_rule_upd_req_t                    rule_req       [RULES_PER_BUCKET];
  logic                                 rule_ack       [RULES_PER_BUCKET];
  ilx_root_wr_t                         root_wr;
  logic                                 acl_busy;
  ilx_ecc_evt_t                         stage_ecc;

  ilx_commit #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .ACL_STAGE_DEPTH (ACL_STAGE_DEPTH),
      .ACL_TABLES      (ACL_TABLES),
      .CUT_DEPTH       (CUT_DEPTH),
      .RULE_ROWS       (RULE_ROWS)
  ) u_dut (
      .clk                         (clk),
      .rst_ni                      (rst_n),
      .init_done_i                 (init_done),
      .regs_commit_slot_ratio_i    (slot_ratio),
      .commit_key_reserved_o       (reserved),
      .commit_slot_phase_o         (slot_phase),
      .upd_busy_i                  (upd_busy),
      .commit_epoch_o              (epoch),
      .key_commit_older_inflight_i (older_inflight),
      .upd_commit_vis_req_i        (route_req),
      .commit_upd_vis_gnt_o        (route_gnt),
      .lpm_commit_vis_done_i       (route_vis_done),
      .regs_commit_cmd_valid_i     (cmd_valid),
      .commit_regs_cmd_ready_o     (cmd_ready),
      .regs_commit_cmd_i           (cmd),
      .commit_regs_cpl_valid_o     (cpl_valid),
      .regs_commit_cpl_ready_i     (cpl_ready),
      .commit_regs_cpl_o           (cpl),
      .commit_alloc_req_valid_o    (alloc_req_valid),
      .alloc_commit_req_ready_i    (alloc_req_ready),
      .commit_alloc_req_o          (alloc_req),
      .alloc_commit_rsp_valid_i    (alloc_rsp_valid),
      .alloc_commit_rsp_i          (alloc_rsp),
      .commit_alloc_dfl_valid_o    (dfl_valid),
      .alloc_commit_dfl_ready_i    (dfl_ready),
      .commit_alloc_dfl_o          (dfl),
      .alloc_commit_dfl_rsp_valid_i(dfl_rsp_valid),
      .alloc_commit_dfl_rsp_i      (dfl_rsp),
      .commit_acl_cut_req_o        (cut_req),
      .acl_commit_cut_ack_i        (cut_ack),
      .commit_acl_rule_req_o       (rule_req),
      .acl_commit_rule_ack_i       (rule_ack),
      .commit_acl_root_wr_o        (root_wr),
      .commit_acl_busy_o           (acl_busy),
      .commit_regs_ecc_o           (stage_ecc)
  );

  int unsigned errors = 0;

  // Only the slot counter is exercised: every other input is idle.
  always_comb begin
    init_done      = 1'b1;
    older_inflight = 1'b0;
    route_req      = 1'b0;
    route_vis_done = 1'b0;
    cmd_valid      = 1'b0;
    cmd            = '0;
    cpl_ready      = 1'b1;
    dfl_ready      = 1'b1;
    dfl_rsp_valid  = 1'b0;
    dfl_rsp        = ilx_alloc_status_e'(0);
    for (int p = 0; p < NUM_ACL_POOLS; p++) begin
      alloc_req_ready[p] = 1'b1;
      alloc_rsp_valid[p] = 1'b0;
      alloc_rsp[p]       = '0;
    end
    for (int l = 0; l < CUT_LEVELS; l++) cut_ack[l] = 1'b0;
    for (int b = 0; b < RULES_PER_BUCKET; b++) rule_ack[b] = 1'b0;
  end

  // Reserved cycles must come every `expected` cycles while work is pending.
  task automatic check_spacing(input int unsigned ratio, input int unsigned expected);
    int last_pulse = -1;
    int unsigned pulses = 0;
    slot_ratio = SLOT_RATIO_W'(ratio);
    upd_busy   = 1'b0;
    rst_n      = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    upd_busy = 1'b1;
    for (int cycle = 0; cycle < int'(expected * 6); cycle++) begin
      @(negedge clk);
      if (reserved) begin
        if (last_pulse >= 0 && cycle - last_pulse != int'(expected)) begin
          errors++;
          $display("ERROR: ratio %0d: reserved cycles %0d apart, expected %0d", ratio,
                   cycle - last_pulse, expected);
        end
        last_pulse = cycle;
        pulses++;
      end
    end
    if (pulses < 5) begin
      errors++;
      $display("ERROR: ratio %0d: %0d reserved cycles in %0d", ratio, pulses, expected * 6);
    end
  endtask

  initial begin
    check_spacing(1, MIN_SLOT_RATIO);
    check_spacing(MIN_SLOT_RATIO - 1, MIN_SLOT_RATIO);
    check_spacing(MIN_SLOT_RATIO, MIN_SLOT_RATIO);
    check_spacing(MAX_SLOT_RATIO, MAX_SLOT_RATIO);
    check_spacing(MAX_SLOT_RATIO + 1, MAX_SLOT_RATIO);
    check_spacing((1 << SLOT_RATIO_W) - 1, MAX_SLOT_RATIO);
    if (errors == 0) begin
      $display("PASS commit_clamp");
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("FAIL commit_clamp (%0d errors)", errors);
      $display("0 passed, 1 failed");
      $fatal(1, "commit_clamp failed");
    end
  end

  // Cycle watchdog
  initial begin
    repeat (20000) @(posedge clk);
    $fatal(1, "FAIL commit_clamp: cycle watchdog");
  end
endmodule
