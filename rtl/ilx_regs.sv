// APB4 registers, command framing and dispatch by class, completion merge,
// ECC error logs, counters and interrupt.
module ilx_regs
  import ilx_pkg::*;
#(
    parameter int unsigned VRF_COUNT        = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH       = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH     = DEF_RESULT_DEPTH,
    parameter int unsigned CUT_DEPTH        = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS        = DEF_RULE_ROWS,
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES,
    parameter int unsigned OUT_CREDITS      = DEF_OUT_CREDITS,
    parameter int unsigned ACL_STAGE_DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned SLOT_RATIO_RESET = DEF_SLOT_RATIO
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              init_done_i,
    // APB4
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic           [            11:0] paddr_i,
    input  logic           [            31:0] pwdata_i,
    input  logic           [             3:0] pstrb_i,
    input  logic           [             2:0] pprot_i,
    output logic           [            31:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output logic                              irq_o,
    // command and completion streams
    input  logic                              cmd_tvalid_i,
    output logic                              cmd_tready_o,
    input  logic           [      AXIS_W-1:0] cmd_tdata_i,
    input  logic                              cmd_tlast_i,
    output logic                              cpl_tvalid_o,
    input  logic                              cpl_tready_i,
    output logic           [      AXIS_W-1:0] cpl_tdata_o,
    output logic                              cpl_tlast_o,
    // dispatch
    output logic                              regs_upd_cmd_valid_o,
    input  logic                              upd_regs_cmd_ready_i,
    output ilx_route_cmd_t                    regs_upd_cmd_o,
    output logic                              regs_commit_cmd_valid_o,
    input  logic                              commit_regs_cmd_ready_i,
    output ilx_acl_cmd_t                      regs_commit_cmd_o,
    // completions
    input  logic                              upd_regs_cpl_valid_i,
    output logic                              regs_upd_cpl_ready_o,
    input  ilx_cpl_t                          upd_regs_cpl_i,
    input  logic                              commit_regs_cpl_valid_i,
    output logic                              regs_commit_cpl_ready_o,
    input  ilx_cpl_t                          commit_regs_cpl_i,
    // control and status
    output logic           [SLOT_RATIO_W-1:0] regs_commit_slot_ratio_o,
    input  logic           [     EPOCH_W-1:0] commit_regs_epoch_i,
    input  logic                              upd_regs_busy_i,
    input  logic                              commit_regs_busy_i,
    input  logic           [FREE_WORDS_W-1:0] alloc_regs_free_words_i [  NUM_POOLS],
    input  logic                              key_regs_accept_i,
    input  logic                              top_regs_result_i,
    input  ilx_ecc_evt_t                      top_regs_ecc_i          [NUM_ECC_SRC]
);
  localparam int unsigned CMD_FIFO_DEPTH = 16;
  localparam int unsigned CPL_FIFO_DEPTH = 16;
  localparam int unsigned ROUTE_QUEUE_DEPTH = 4;
  localparam int unsigned ACL_QUEUE_DEPTH = 2;  // wide entries; commit drains them fast
  localparam int unsigned CPL_W = $bits(ilx_cpl_t);
  localparam int unsigned ROUTE_CMD_W = $bits(ilx_route_cmd_t);
  localparam int unsigned ACL_CMD_W = $bits(ilx_acl_cmd_t);
  localparam int unsigned NUM_CPL_SRC = 3;  // route engine, commit, framer
  localparam int unsigned CPL_SRC_ROUTE = 0;
  localparam int unsigned CPL_SRC_ACL = 1;
  localparam int unsigned CPL_SRC_FRAMER = 2;
  localparam int unsigned NUM_LOG_SRC = NUM_ECC_SRC + 2;  // plus the two FIFOs here
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned NUM_LOGS = 2;  // corrected, uncorrectable

  // Command path
  logic cmd_accept;
  logic cmd_beat_valid;
  logic cmd_beat_ready;
  logic [AXIS_W-1:0] cmd_beat;
  logic cmd_beat_uncorr;
  logic [$clog2(CMD_FIFO_DEPTH+1)-1:0] cmd_fifo_count;
  logic cmd_beat_tlast;
  ilx_ecc_evt_t cmd_fifo_ecc;
  logic route_push_valid;
  logic route_push_ready;
  ilx_route_cmd_t route_push_cmd;
  logic [ROUTE_CMD_W-1:0] route_pop_data;
  logic [$clog2(ROUTE_QUEUE_DEPTH+1)-1:0] route_queue_count;
  logic acl_push_valid;
  logic acl_push_ready;
  ilx_acl_cmd_t acl_push_cmd;
  logic [ACL_CMD_W-1:0] acl_pop_data;
  logic [$clog2(ACL_QUEUE_DEPTH+1)-1:0] acl_queue_count;
  logic framer_idle;
  logic cmd_empty;

  // Completion path
  logic cpl_src_valid[NUM_CPL_SRC];
  logic cpl_src_ready[NUM_CPL_SRC];
  ilx_cpl_t cpl_src[NUM_CPL_SRC];
  logic cpl_push_valid;
  logic cpl_push_ready;
  ilx_cpl_t cpl_push;
  logic [CPL_W-1:0] cpl_pop_data;
  logic cpl_pop_uncorr;
  ilx_cpl_t cpl_out;
  ilx_cpl_beat_t cpl_beat;
  ilx_ecc_evt_t cpl_fifo_ecc;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CPL_FIFO_DEPTH+1)-1:0] cpl_fifo_count;  // occupancy is not a register
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpl_sent;

  // ECC log and counters
  ilx_ecc_evt_t log_evt[NUM_LOG_SRC];
  ilx_ecc_evt_t ecc_head[NUM_LOGS];
  logic ecc_head_damaged[NUM_LOGS];
  logic [$clog2(LOG_DEPTH+1)-1:0] ecc_count[NUM_LOGS];
  logic ecc_overflow[NUM_LOGS];
  logic ecc_uncorr_seen;
  logic [31:0] ecc_corr_count;
  logic [31:0] ecc_uncorr_count;
  logic ecc_pop[NUM_LOGS];
  logic ecc_clear_overflow[NUM_LOGS];
  logic ecc_filter_clear[NUM_LOGS];
  localparam int unsigned NUM_COUNT_EVENTS = 4;
  localparam int unsigned CNT_KEY = 0;
  localparam int unsigned CNT_RESULT = 1;
  localparam int unsigned CNT_CMD = 2;
  localparam int unsigned CNT_CPL = 3;
  logic count_event[NUM_COUNT_EVENTS];
  logic [31:0] event_count[NUM_COUNT_EVENTS];
  logic [31:0] key_count;
  logic [31:0] result_count;
  logic [31:0] cmd_count;
  logic [31:0] cpl_count;
  logic [31:0] status_count[NUM_STATUS];
  logic cmd_error;

  // ---------------------------------------------------------------------------
  // Command FIFO, framer, class queues
  // ---------------------------------------------------------------------------
  // Command FIFO with each beat's tlast in flops beside it (shared with ilx_em_regs).
  ilx_cmd_intake #(
      .DEPTH (CMD_FIFO_DEPTH),
      .RAM_ID(RAM_ID_CMD_FIFO)
  ) u_cmd_intake (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_i),
      .cmd_tvalid_i (cmd_tvalid_i),
      .cmd_tready_o (cmd_tready_o),
      .cmd_tdata_i  (cmd_tdata_i),
      .cmd_tlast_i  (cmd_tlast_i),
      .cmd_accept_o (cmd_accept),
      .beat_valid_o (cmd_beat_valid),
      .beat_ready_i (cmd_beat_ready),
      .beat_tdata_o (cmd_beat),
      .beat_tlast_o (cmd_beat_tlast),
      .beat_uncorr_o(cmd_beat_uncorr),
      .count_o      (cmd_fifo_count),
      .ecc_evt_o    (cmd_fifo_ecc)
  );

  ilx_regs_framer u_framer (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .beat_valid_i      (cmd_beat_valid),
      .beat_ready_o      (cmd_beat_ready),
      .beat_tdata_i      (cmd_beat),
      .beat_tlast_i      (cmd_beat_tlast),
      .beat_uncorr_i     (cmd_beat_uncorr),
      .route_push_valid_o(route_push_valid),
      .route_push_ready_i(route_push_ready),
      .route_push_cmd_o  (route_push_cmd),
      .acl_push_valid_o  (acl_push_valid),
      .acl_push_ready_i  (acl_push_ready),
      .acl_push_cmd_o    (acl_push_cmd),
      .err_cpl_valid_o   (cpl_src_valid[CPL_SRC_FRAMER]),
      .err_cpl_ready_i   (cpl_src_ready[CPL_SRC_FRAMER]),
      .err_cpl_o         (cpl_src[CPL_SRC_FRAMER]),
      .epoch_i           (commit_regs_epoch_i),
      .idle_o            (framer_idle)
  );

  // Separate class queues: a route command passes an ACL command that waits
  // on the commit unit, and the reverse.
  ilx_regs_queue #(
      .WIDTH(ROUTE_CMD_W),
      .DEPTH(ROUTE_QUEUE_DEPTH)
  ) u_route_queue (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(route_push_valid),
      .push_ready_o(route_push_ready),
      .push_data_i (route_push_cmd),
      .pop_valid_o (regs_upd_cmd_valid_o),
      .pop_ready_i (upd_regs_cmd_ready_i),
      .pop_data_o  (route_pop_data),
      .count_o     (route_queue_count)
  );

  ilx_regs_queue #(
      .WIDTH(ACL_CMD_W),
      .DEPTH(ACL_QUEUE_DEPTH)
  ) u_acl_queue (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(acl_push_valid),
      .push_ready_o(acl_push_ready),
      .push_data_i (acl_push_cmd),
      .pop_valid_o (regs_commit_cmd_valid_o),
      .pop_ready_i (commit_regs_cmd_ready_i),
      .pop_data_o  (acl_pop_data),
      .count_o     (acl_queue_count)
  );

  assign regs_upd_cmd_o = ilx_route_cmd_t'(route_pop_data);
  assign regs_commit_cmd_o = ilx_acl_cmd_t'(acl_pop_data);
  assign cmd_empty = (cmd_fifo_count == '0) && framer_idle && (route_queue_count == '0) &&
      (acl_queue_count == '0);

  // ---------------------------------------------------------------------------
  // Completion merge and FIFO
  // ---------------------------------------------------------------------------
  assign cpl_src_valid[CPL_SRC_ROUTE] = upd_regs_cpl_valid_i;
  assign cpl_src[CPL_SRC_ROUTE] = upd_regs_cpl_i;
  assign regs_upd_cpl_ready_o = cpl_src_ready[CPL_SRC_ROUTE];
  assign cpl_src_valid[CPL_SRC_ACL] = commit_regs_cpl_valid_i;
  assign cpl_src[CPL_SRC_ACL] = commit_regs_cpl_i;
  assign regs_commit_cpl_ready_o = cpl_src_ready[CPL_SRC_ACL];

  ilx_regs_cpl_merge #(
      .NUM_SRC(NUM_CPL_SRC)
  ) u_cpl_merge (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .src_valid_i (cpl_src_valid),
      .src_ready_o (cpl_src_ready),
      .src_cpl_i   (cpl_src),
      .push_valid_o(cpl_push_valid),
      .push_ready_i(cpl_push_ready),
      .push_cpl_o  (cpl_push)
  );

  // Only the 88 meaningful bits are stored; the beat's pad is zero. A word
  // that was uncorrectable leaves as read with its ecc bit set. Register-file
  // macros, though small: 1,536 bits of flops with their muxes cost more.
  ilx_fifo #(
      .WIDTH       (CPL_W),
      .DEPTH       (CPL_FIFO_DEPTH),
      .RAM_ID      (RAM_ID_CPL_FIFO),
      .BYPASS      (1'b1),
      .ALWAYS_MACRO(1'b1)
  ) u_cpl_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(cpl_push_valid),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_push),
      .pop_valid_o (cpl_tvalid_o),
      .pop_ready_i (cpl_tready_i),
      .pop_data_o  (cpl_pop_data),
      .pop_uncorr_o(cpl_pop_uncorr),
      .count_o     (cpl_fifo_count),
      .ecc_evt_o   (cpl_fifo_ecc)
  );

  always_comb begin
    cpl_out = ilx_cpl_t'(cpl_pop_data);
    cpl_beat = '0;
    cpl_beat.data = cpl_out.data;
    cpl_beat.epoch = cpl_out.epoch;
    cpl_beat.tag = cpl_out.tag;
    cpl_beat.status = cpl_out.status;
    cpl_beat.opcode = cpl_out.opcode;
    cpl_beat.ecc = cpl_pop_uncorr;
  end

  assign cpl_tdata_o = cpl_beat;
  assign cpl_tlast_o = 1'b1;  // one beat per completion
  assign cpl_sent = cpl_tvalid_o & cpl_tready_i;

  // ---------------------------------------------------------------------------
  // ECC log, counters, registers
  // ---------------------------------------------------------------------------
  // Log source i is RAM id i: the top's sources up to the result FIFO, this unit's two
  // FIFOs, then the rule staging RAM (the top's last source).
  for (genvar i = 0; i < NUM_ECC_SRC - 1; i++) begin : g_log_src
    assign log_evt[i] = top_regs_ecc_i[i];
  end
  assign log_evt[RAM_ID_CMD_FIFO]  = cmd_fifo_ecc;
  assign log_evt[RAM_ID_CPL_FIFO]  = cpl_fifo_ecc;
  assign log_evt[RAM_ID_ACL_STAGE] = top_regs_ecc_i[NUM_ECC_SRC-1];

  ilx_regs_ecc_log #(
      .NUM_PORT_SRC(NUM_LOG_SRC),
      .LOG_DEPTH   (LOG_DEPTH),
      .FILTER_DEPTH(LOG_DEPTH)
  ) u_ecc_log (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .evt_i           (log_evt),
      .pop_i           (ecc_pop),
      .clear_overflow_i(ecc_clear_overflow),
      .filter_clear_i  (ecc_filter_clear),
      .head_o          (ecc_head),
      .head_damaged_o  (ecc_head_damaged),
      .count_o         (ecc_count),
      .overflow_o      (ecc_overflow),
      .corr_count_o    (ecc_corr_count),
      .uncorr_count_o  (ecc_uncorr_count),
      .uncorr_seen_o   (ecc_uncorr_seen)
  );

  // Counted events: keys, results, command packets (tlast accepted), completions sent.
  assign count_event[CNT_KEY] = key_regs_accept_i;
  assign count_event[CNT_RESULT] = top_regs_result_i;
  assign count_event[CNT_CMD] = cmd_accept & cmd_tlast_i;
  assign count_event[CNT_CPL] = cpl_sent;
  assign key_count = event_count[CNT_KEY];
  assign result_count = event_count[CNT_RESULT];
  assign cmd_count = event_count[CNT_CMD];
  assign cpl_count = event_count[CNT_CPL];

  ilx_regs_counters #(
      .NUM_EVENTS(NUM_COUNT_EVENTS)
  ) u_counters (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .event_i       (count_event),
      .cpl_sent_i    (cpl_sent),
      .cpl_status_i  (cpl_out.status),
      .event_count_o (event_count),
      .status_count_o(status_count),
      .cmd_error_o   (cmd_error)
  );

  ilx_regs_apb #(
      .VRF_COUNT       (VRF_COUNT),
      .NODE_DEPTH      (NODE_DEPTH),
      .RESULT_DEPTH    (RESULT_DEPTH),
      .CUT_DEPTH       (CUT_DEPTH),
      .RULE_ROWS       (RULE_ROWS),
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .ACL_TABLES      (ACL_TABLES),
      .OUT_CREDITS     (OUT_CREDITS),
      .ACL_STAGE_DEPTH (ACL_STAGE_DEPTH),
      .SLOT_RATIO_RESET(SLOT_RATIO_RESET)
  ) u_apb (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .slot_ratio_o        (regs_commit_slot_ratio_o),
      .ecc_pop_o           (ecc_pop),
      .ecc_clear_overflow_o(ecc_clear_overflow),
      .ecc_filter_clear_o  (ecc_filter_clear),
      .init_done_i         (init_done_i),
      .route_busy_i        (upd_regs_busy_i),
      .acl_busy_i          (commit_regs_busy_i),
      .cmd_empty_i         (cmd_empty),
      .epoch_i             (commit_regs_epoch_i),
      .cmd_error_i         (cmd_error),
      .ecc_head_i          (ecc_head),
      .ecc_head_damaged_i  (ecc_head_damaged),
      .ecc_count_i         (ecc_count),
      .ecc_overflow_i      (ecc_overflow),
      .ecc_uncorr_seen_i   (ecc_uncorr_seen),
      .ecc_corr_count_i    (ecc_corr_count),
      .ecc_uncorr_count_i  (ecc_uncorr_count),
      .key_count_i         (key_count),
      .result_count_i      (result_count),
      .cmd_count_i         (cmd_count),
      .cpl_count_i         (cpl_count),
      .status_count_i      (status_count),
      .free_words_i        (alloc_regs_free_words_i)
  );

  // pprot is accepted and ignored: every register is reachable at any level.
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;
endmodule
