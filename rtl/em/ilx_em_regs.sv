// Exact-match block registers: APB4 map, command FIFO and framer, completion FIFO and
// beat format, ECC error logs, counters and interrupt.
module ilx_em_regs
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS          = EM_DEF_ROWS,
    parameter int unsigned EM_SEARCH        = EM_DEF_SEARCH,
    parameter int unsigned OUT_CREDITS      = EM_DEF_OUT_CREDITS,
    parameter int unsigned SLOT_RATIO_RESET = EM_DEF_SLOT_RATIO
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            init_done_i,
    // APB4
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic         [            11:0] paddr_i,
    input  logic         [            31:0] pwdata_i,
    input  logic         [             3:0] pstrb_i,
    input  logic         [             2:0] pprot_i,
    output logic         [            31:0] prdata_o,
    output logic                            pready_o,
    output logic                            pslverr_o,
    output logic                            irq_o,
    // command and completion streams
    input  logic                            cmd_tvalid_i,
    output logic                            cmd_tready_o,
    input  logic         [      AXIS_W-1:0] cmd_tdata_i,
    input  logic                            cmd_tlast_i,
    output logic                            cpl_tvalid_o,
    input  logic                            cpl_tready_i,
    output logic         [      AXIS_W-1:0] cpl_tdata_o,
    output logic                            cpl_tlast_o,
    // update engine: commands in order, one completion each
    output logic                            regs_upd_cmd_valid_o,
    input  logic                            upd_regs_cmd_ready_i,
    output ilx_em_cmd_t                     regs_upd_cmd_o,
    input  logic                            upd_regs_cpl_valid_i,
    output logic                            regs_upd_cpl_ready_o,
    input  ilx_em_cpl_t                     upd_regs_cpl_i,
    // control and status
    output logic         [SLOT_RATIO_W-1:0] regs_slot_ratio_o,
    output logic                            regs_phase_ext_o,
    input  logic                            upd_busy_i,
    input  logic         [     EPOCH_W-1:0] upd_epoch_i,
    input  logic                            upd_filter_active_i,
    input  logic         [  EM_COUNT_W-1:0] upd_entries_i       [  EM_NUM_KINDS],
    input  logic         [   EM_SEED_W-1:0] hash_seed_i         [   EM_DEF_WAYS],
    input  logic                            pipe_key_accept_i,
    input  logic                            pipe_hit_i,
    input  logic                            pipe_lookup_err_i,
    input  logic                            result_deliver_i,
    input  ilx_ecc_evt_t                    ecc_evt_i           [EM_NUM_ECC_SRC]
);
  localparam int unsigned CMD_FIFO_DEPTH = 16;
  localparam int unsigned CPL_FIFO_DEPTH = 16;
  localparam int unsigned CMD_QUEUE_DEPTH = 2;  // a register stage before the engine
  localparam int unsigned CMD_W = $bits(ilx_em_cmd_t);
  localparam int unsigned CPL_W = $bits(ilx_em_cpl_t);
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned NUM_LOGS = 2;  // corrected, uncorrectable
  localparam int unsigned OUTSTANDING_W = 3;  // commands at the engine (one at a time)
  localparam int unsigned NUM_COUNT_EVENTS = 6;
  localparam int unsigned CNT_KEY = 0;
  localparam int unsigned CNT_RESULT = 1;
  localparam int unsigned CNT_CMD = 2;
  localparam int unsigned CNT_CPL = 3;
  localparam int unsigned CNT_HIT = 4;
  localparam int unsigned CNT_LOOKUP_ERR = 5;

  // Command path
  logic cmd_accept;
  logic cmd_beat_valid;
  logic cmd_beat_ready;
  logic [AXIS_W-1:0] cmd_beat;
  logic cmd_beat_uncorr;
  logic [$clog2(CMD_FIFO_DEPTH+1)-1:0] cmd_fifo_count;
  logic cmd_beat_tlast;
  ilx_ecc_evt_t cmd_fifo_ecc;
  logic framed_valid;
  logic framed_ready;
  ilx_em_cmd_t framed_cmd;
  logic framer_idle;
  logic [CMD_W-1:0] cmd_queue_data;
  logic [$clog2(CMD_QUEUE_DEPTH+1)-1:0] cmd_queue_count;
  logic cmd_to_upd;
  logic cpl_from_upd;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic cmd_busy;
  logic cmd_empty;

  // Completion path
  logic cpl_push_ready;
  logic [CPL_W-1:0] cpl_pop_data;
  logic cpl_pop_uncorr;
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_em_cpl_t cpl_out;  // the row entry's valid and data bits are not in the beat
  /* verilator lint_on UNUSEDSIGNAL */
  ilx_em_cpl_beat_t cpl_beat;
  ilx_ecc_evt_t cpl_fifo_ecc;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CPL_FIFO_DEPTH+1)-1:0] cpl_fifo_count;  // occupancy is not a register
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpl_sent;

  // ECC log and counters
  ilx_ecc_evt_t log_evt[EM_NUM_LOG_SRC];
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
  logic count_event[NUM_COUNT_EVENTS];
  logic [31:0] event_count[NUM_COUNT_EVENTS];
  logic [31:0] status_count[EM_NUM_STATUS];
  logic cmd_error;

  // ---------------------------------------------------------------------------
  // Command FIFO, framer, command queue
  // ---------------------------------------------------------------------------
  // Command FIFO with each beat's tlast in flops beside it (shared with ilx_regs).
  ilx_cmd_intake #(
      .DEPTH (CMD_FIFO_DEPTH),
      .RAM_ID(EM_RAM_ID_CMD_FIFO)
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

  ilx_em_regs_framer #(
      .EM_ROWS(EM_ROWS)
  ) u_framer (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .beat_valid_i (cmd_beat_valid),
      .beat_ready_o (cmd_beat_ready),
      .beat_tdata_i (cmd_beat),
      .beat_tlast_i (cmd_beat_tlast),
      .beat_uncorr_i(cmd_beat_uncorr),
      .cmd_valid_o  (framed_valid),
      .cmd_ready_i  (framed_ready),
      .cmd_o        (framed_cmd),
      .idle_o       (framer_idle)
  );

  ilx_regs_queue #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_QUEUE_DEPTH)
  ) u_cmd_queue (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(framed_valid),
      .push_ready_o(framed_ready),
      .push_data_i (framed_cmd),
      .pop_valid_o (regs_upd_cmd_valid_o),
      .pop_ready_i (upd_regs_cmd_ready_i),
      .pop_data_o  (cmd_queue_data),
      .count_o     (cmd_queue_count)
  );

  assign regs_upd_cmd_o = ilx_em_cmd_t'(cmd_queue_data);

  // Commands handed to the engine and not yet completed, for STATUS.cmd_empty: the
  // engine's busy flag may rise a cycle after it takes a command.
  assign cmd_to_upd = regs_upd_cmd_valid_o & upd_regs_cmd_ready_i;
  assign cpl_from_upd = upd_regs_cpl_valid_i & regs_upd_cpl_ready_o;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (cmd_to_upd != cpl_from_upd) begin
      outstanding_q <= cmd_to_upd ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // The engine's busy flag also covers its init sweep, which is no command.
  assign cmd_busy = upd_busy_i & init_done_i;
  assign cmd_empty = (cmd_fifo_count == '0) && framer_idle && (cmd_queue_count == '0) &&
      (outstanding_q == '0) && !cmd_busy;

  // ---------------------------------------------------------------------------
  // Completion FIFO and beat
  // ---------------------------------------------------------------------------
  // Register-file macros, as ilx_top's completion FIFO. A word that was
  // uncorrectable leaves as read with its ecc bit set.
  ilx_fifo #(
      .WIDTH       (CPL_W),
      .DEPTH       (CPL_FIFO_DEPTH),
      .RAM_ID      (EM_RAM_ID_CPL_FIFO),
      .BYPASS      (1'b1),
      .ALWAYS_MACRO(1'b1)
  ) u_cpl_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(upd_regs_cpl_valid_i),
      .push_ready_o(cpl_push_ready),
      .push_data_i (upd_regs_cpl_i),
      .pop_valid_o (cpl_tvalid_o),
      .pop_ready_i (cpl_tready_i),
      .pop_data_o  (cpl_pop_data),
      .pop_uncorr_o(cpl_pop_uncorr),
      .count_o     (cpl_fifo_count),
      .ecc_evt_o   (cpl_fifo_ecc)
  );

  assign regs_upd_cpl_ready_o = cpl_push_ready;

  always_comb begin
    cpl_out = ilx_em_cpl_t'(cpl_pop_data);
    cpl_beat = '0;
    cpl_beat.changed = cpl_out.changed;
    cpl_beat.row_next_hop = cpl_out.row_entry.next_hop;
    cpl_beat.row_value = cpl_out.row_entry.value;
    cpl_beat.row_table_id = cpl_out.row_entry.table_id;
    cpl_beat.row_kind = cpl_out.row_entry.kind;
    cpl_beat.ecc = cpl_pop_uncorr;
    cpl_beat.data = cpl_out.data;
    cpl_beat.epoch = cpl_out.epoch;
    cpl_beat.tag = cpl_out.tag;
    cpl_beat.status = cpl_out.status;
    cpl_beat.opcode = cpl_out.opcode;
  end

  assign cpl_tdata_o = cpl_beat;
  assign cpl_tlast_o = 1'b1;  // one beat per completion
  assign cpl_sent = cpl_tvalid_o & cpl_tready_i;

  // ---------------------------------------------------------------------------
  // ECC log: source i is RAM id i (ways, result FIFO, then this unit's FIFOs)
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < EM_NUM_ECC_SRC; i++) begin : g_log_src
    assign log_evt[i] = ecc_evt_i[i];
  end
  assign log_evt[EM_RAM_ID_CMD_FIFO] = cmd_fifo_ecc;
  assign log_evt[EM_RAM_ID_CPL_FIFO] = cpl_fifo_ecc;

  ilx_regs_ecc_log #(
      .NUM_PORT_SRC (EM_NUM_LOG_SRC),
      .NUM_CTX_SRC  (0),
      .LOG_DEPTH    (LOG_DEPTH),
      .FILTER_DEPTH (LOG_DEPTH),
      .CE_LOG_RAM_ID(EM_RAM_ID_CE_LOG),
      .UE_LOG_RAM_ID(EM_RAM_ID_UE_LOG)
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

  // ---------------------------------------------------------------------------
  // Counters and registers
  // ---------------------------------------------------------------------------
  assign count_event[CNT_KEY] = pipe_key_accept_i;
  assign count_event[CNT_RESULT] = result_deliver_i;
  assign count_event[CNT_CMD] = cmd_accept & cmd_tlast_i;  // packets, bad ones too
  assign count_event[CNT_CPL] = cpl_sent;
  assign count_event[CNT_HIT] = pipe_hit_i;
  assign count_event[CNT_LOOKUP_ERR] = pipe_lookup_err_i;

  ilx_regs_counters #(
      .NUM_EVENTS    (NUM_COUNT_EVENTS),
      .NUM_STATUS_CNT(EM_NUM_STATUS),
      .ERROR_STATUS  (32'(EM_ST_TABLE_FULL))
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

  ilx_em_regs_apb #(
      .EM_ROWS         (EM_ROWS),
      .EM_SEARCH       (EM_SEARCH),
      .OUT_CREDITS     (OUT_CREDITS),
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
      .slot_ratio_o        (regs_slot_ratio_o),
      .phase_ext_o         (regs_phase_ext_o),
      .ecc_pop_o           (ecc_pop),
      .ecc_clear_overflow_o(ecc_clear_overflow),
      .ecc_filter_clear_o  (ecc_filter_clear),
      .init_done_i         (init_done_i),
      .busy_i              (cmd_busy),
      .filter_active_i     (upd_filter_active_i),
      .cmd_empty_i         (cmd_empty),
      .epoch_i             (upd_epoch_i),
      .cmd_error_i         (cmd_error),
      .ecc_head_i          (ecc_head),
      .ecc_head_damaged_i  (ecc_head_damaged),
      .ecc_count_i         (ecc_count),
      .ecc_overflow_i      (ecc_overflow),
      .ecc_uncorr_seen_i   (ecc_uncorr_seen),
      .ecc_corr_count_i    (ecc_corr_count),
      .ecc_uncorr_count_i  (ecc_uncorr_count),
      .key_count_i         (event_count[CNT_KEY]),
      .result_count_i      (event_count[CNT_RESULT]),
      .cmd_count_i         (event_count[CNT_CMD]),
      .cpl_count_i         (event_count[CNT_CPL]),
      .hit_count_i         (event_count[CNT_HIT]),
      .lookup_err_count_i  (event_count[CNT_LOOKUP_ERR]),
      .status_count_i      (status_count),
      .entries_i           (upd_entries_i),
      .seed_i              (hash_seed_i)
  );

  // pprot is accepted and ignored: every register is reachable at any level.
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;
endmodule
