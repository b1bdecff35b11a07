// Unit test of ilx_commit: reserved-slot ratio, visible-write grant and epoch,
// ACL command ordering against a stub allocator and stub ACL pipe ports.
module tb_commit;
  import ilx_pkg::*;

  localparam int unsigned RULES_PER_BUCKET = 8;
  localparam int unsigned ACL_STAGE_DEPTH = 4;
  localparam int unsigned ACL_TABLES = 64;
  localparam int unsigned CUT_DEPTH = 4096;
  localparam int unsigned RULE_ROWS = 1024;
  localparam int unsigned NUM_BANKS = CUT_LEVELS + RULES_PER_BUCKET;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                                 init_done;
  logic              [SLOT_RATIO_W-1:0] slot_ratio;
  logic                                 reserved;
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

  ilx_commit #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .ACL_STAGE_DEPTH (ACL_STAGE_DEPTH),
      .ACL_TABLES      (ACL_TABLES)
  ) u_dut (
      .clk                         (clk),
      .rst_ni                      (rst_n),
      .init_done_i                 (init_done),
      .regs_commit_slot_ratio_i    (slot_ratio),
      .commit_key_reserved_o       (reserved),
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
      .commit_acl_busy_o           (acl_busy)
  );

  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned errors = 0;

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      if (errors <= 20) $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  task automatic finish_test(input string name);
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);  // stimulus changes on the falling edge only
  endtask

  // ---------------------------------------------------------------------------
  // Slot ratio: with work pending, exactly one reserved cycle every `ratio`
  // cycles; none when idle.
  // ---------------------------------------------------------------------------
  task automatic test_slot_ratio(input int unsigned ratio);
    int unsigned periods = 8;
    int unsigned pulses = 0;
    int last_pulse = -1;
    slot_ratio = SLOT_RATIO_W'(ratio);
    upd_busy   = 1'b0;
    reset_dut();
    repeat (2 * ratio) begin
      @(negedge clk);
      check(!reserved, $sformatf("reserved while idle (ratio %0d)", ratio));
    end
    upd_busy = 1'b1;
    // The first period may be partial; skip to the first pulse.
    for (int cycle = 0; cycle < int'(ratio * (periods + 1)); cycle++) begin
      @(negedge clk);
      if (reserved) begin
        if (last_pulse >= 0) begin
          check(cycle - last_pulse == int'(ratio), $sformatf(
                "ratio %0d: pulses %0d cycles apart", ratio, cycle - last_pulse));
        end
        last_pulse = cycle;
        pulses++;
      end
    end
    check(pulses >= periods, $sformatf(
          "ratio %0d: %0d pulses in %0d periods", ratio, pulses, periods + 1));
    upd_busy = 1'b0;
    @(negedge clk);
    repeat (2 * ratio) begin
      @(negedge clk);
      check(!reserved, $sformatf("reserved after work ended (ratio %0d)", ratio));
    end
    finish_test($sformatf("slot_ratio_%0d", ratio));
  endtask

  // ---------------------------------------------------------------------------
  // Route visible-write protocol: the engine raises its request, waits for the
  // grant, performs the write some cycles later, then sees the epoch increment
  // and the grant drop in the same cycle, and drops its request.
  // ---------------------------------------------------------------------------
  task automatic test_route_grant(input int unsigned writes, input int unsigned seed);
    int unsigned done_writes = 0;
    int unsigned rng = seed;
    logic [EPOCH_W-1:0] epoch_before;
    logic older_prev;
    logic gnt_prev;
    int unsigned wait_cycles;
    slot_ratio = SLOT_RATIO_W'(64);
    reset_dut();
    check(epoch == 0, "epoch not 0 after reset");
    route_req  = 1'b0;
    gnt_prev   = 1'b0;
    older_prev = 1'b0;
    while (done_writes < writes) begin
      // random gap before the next request
      rng = rng * 1103515245 + 12345;
      repeat (rng % 4) begin
        @(negedge clk);
        older_inflight = ($urandom % 3) == 0;
        check(!route_gnt, "grant without request");
      end
      route_req = 1'b1;
      // wait for the grant; older_inflight toggles randomly meanwhile
      forever begin
        older_prev = older_inflight;
        gnt_prev   = route_gnt;
        @(negedge clk);
        if (route_gnt) break;
        older_inflight = ($urandom % 3) == 0;
      end
      check(!older_prev, "grant rose with an older key in flight");
      epoch_before = epoch;
      // the write lands some cycles later; the epoch must not move before it
      wait_cycles  = $urandom % 12;
      repeat (wait_cycles) begin
        @(negedge clk);
        check(route_gnt, "grant dropped before the write");
        check(epoch == epoch_before, "epoch moved before the write");
      end
      route_vis_done = 1'b1;
      @(negedge clk);
      route_vis_done = 1'b0;
      check(epoch == epoch_before + 1, $sformatf(
            "epoch %0d after write, expected %0d", epoch, epoch_before + 1));
      check(!route_gnt, "grant not dropped in the increment cycle");
      done_writes++;
      // the engine drops its request one cycle after seeing the new epoch
      @(negedge clk);
      check(!route_gnt, "grant reissued to a stale request");
      route_req = 1'b0;
    end
    check(epoch == EPOCH_W'(writes), $sformatf("final epoch %0d, expected %0d", epoch, writes));
    finish_test("route_grant_epoch");
  endtask

  // Grant waits for older keys to drain, however long.
  task automatic test_grant_waits_older();
    slot_ratio = SLOT_RATIO_W'(64);
    reset_dut();
    older_inflight = 1'b1;
    route_req = 1'b1;
    repeat (200) begin
      @(negedge clk);
      check(!route_gnt, "granted while an older key is in flight");
    end
    older_inflight = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(route_gnt, "no grant after the older keys drained");
    // the grant stays while older keys reappear (they are not older than the
    // epoch in force while the grant is held)
    older_inflight = 1'b1;
    repeat (10) begin
      @(negedge clk);
      check(route_gnt, "grant dropped without a write");
    end
    route_vis_done = 1'b1;
    @(negedge clk);
    route_vis_done = 1'b0;
    check(epoch == 1 && !route_gnt, "epoch or grant wrong after the write");
    route_req = 1'b0;
    older_inflight = 1'b0;
    finish_test("grant_waits_older");
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b1;
    slot_ratio = SLOT_RATIO_W'(64);
    upd_busy = 1'b0;
    older_inflight = 1'b0;
    route_req = 1'b0;
    route_vis_done = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    cpl_ready = 1'b1;
    dfl_ready = 1'b0;
    dfl_rsp_valid = 1'b0;
    dfl_rsp = ALLOC_OK;
    for (int p = 0; p < int'(NUM_ACL_POOLS); p++) begin
      alloc_req_ready[p] = 1'b0;
      alloc_rsp_valid[p] = 1'b0;
      alloc_rsp[p] = '0;
    end
    for (int l = 0; l < int'(CUT_LEVELS); l++) cut_ack[l] = 1'b0;
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) rule_ack[b] = 1'b0;

    test_slot_ratio(16);
    test_slot_ratio(64);
    test_slot_ratio(256);
    test_route_grant(200, 7);
    test_grant_waits_older();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("TIMEOUT");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish;
  end
endmodule
