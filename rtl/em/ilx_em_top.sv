// Exact-match host-route and MPLS label table: 5-way cuckoo hash with hitless
// inserts, deletes, flushes and rehash. Wiring of its units, the slot generator
// shared with ilx_top, the result FIFO and its credit return.
module ilx_em_top
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS          = EM_DEF_ROWS,
    parameter int unsigned EM_SEARCH        = EM_DEF_SEARCH,
    parameter int unsigned OUT_CREDITS      = EM_DEF_OUT_CREDITS,
    parameter int unsigned SLOT_RATIO_RESET = EM_DEF_SLOT_RATIO
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    // keys and results
    input  logic                        key_valid_i,
    output logic                        key_ready_o,
    input  ilx_em_key_t                 key_i,
    output logic                        result_valid_o,
    input  logic                        result_ready_i,
    output ilx_em_result_t              result_o,
    // commands and completions (AXI4-Stream)
    input  logic                        cmd_tvalid_i,
    output logic                        cmd_tready_o,
    input  logic           [AXIS_W-1:0] cmd_tdata_i,
    input  logic                        cmd_tlast_i,
    output logic                        cpl_tvalid_o,
    input  logic                        cpl_tready_i,
    output logic           [AXIS_W-1:0] cpl_tdata_o,
    output logic                        cpl_tlast_o,
    // APB4
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic           [      11:0] paddr_i,
    input  logic           [      31:0] pwdata_i,
    input  logic           [       3:0] pstrb_i,
    input  logic           [       2:0] pprot_i,
    output logic           [      31:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    output logic                        irq_o,
    // ilx_top's slot_phase_o: high in the cycle before each of its slot cycles
    input  logic                        slot_phase_i
);
  localparam int unsigned WAYS = EM_DEF_WAYS;
  localparam int unsigned CREDIT_W = $clog2(OUT_CREDITS + 1);

  if (EM_ROWS < EM_MIN_ROWS || EM_ROWS > EM_MAX_ROWS || (EM_ROWS & (EM_ROWS - 1)) != 0)
  begin : g_rows_check
    $error("EM_ROWS must be a power of two from 1K to 16K");
  end
  if (EM_SEARCH < EM_MIN_SEARCH || EM_SEARCH > EM_MAX_SEARCH) begin : g_search_check
    $error("EM_SEARCH must be 16 to 256");
  end
  if (OUT_CREDITS > EM_RESULT_FIFO_DEPTH) begin : g_credit_check
    $error("the result FIFO must hold every credited result");
  end

  logic rst_n;

  ilx_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------
  // registers <-> update engine
  logic regs_upd_cmd_valid;
  logic upd_regs_cmd_ready;
  ilx_em_cmd_t regs_upd_cmd;
  logic upd_regs_cpl_valid;
  logic regs_upd_cpl_ready;
  ilx_em_cpl_t upd_regs_cpl;
  logic [SLOT_RATIO_W-1:0] regs_slot_ratio;
  logic regs_phase_ext;
  // update engine <-> pipe
  ilx_em_way_req_t upd_pipe_way_req[WAYS];
  logic pipe_upd_way_ack[WAYS];
  ilx_em_way_rsp_t pipe_upd_way_rsp[WAYS];
  logic [EPOCH_W-1:0] upd_epoch;
  ilx_em_filter_t upd_pipe_filter;
  logic upd_busy;
  logic upd_init_done;
  logic [EM_COUNT_W-1:0] upd_regs_entries[EM_NUM_KINDS];
  // update engine <-> hash
  ilx_em_hash_req_t upd_hash_req;
  ilx_em_hash_rsp_t hash_upd_rsp;
  ilx_em_seed_load_t upd_hash_seed;
  logic hash_upd_seed_ready;
  logic hash_upd_seed_done;
  logic hash_init_done;
  logic [EM_SEED_W-1:0] hash_regs_seed[WAYS];
  // pipe <-> hash
  logic pipe_hash_valid;
  ilx_em_hkey_t pipe_hash_hkey;
  ilx_em_rows_t hash_pipe_rows;
  // pipe -> result FIFO, registers
  logic pipe_result_valid;
  ilx_em_result_t pipe_result;
  logic pipe_regs_key_accept;
  logic pipe_regs_hit;
  logic pipe_regs_lookup_err;
  ilx_ecc_evt_t ecc_evt[EM_NUM_ECC_SRC];
  // slot generator -> pipe
  logic slot_reserved;
  /* verilator lint_off UNUSEDSIGNAL */
  logic slot_phase_own;  // ilx_top's slot_phase_o; no port here
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Slot cycles: the shared generator, own counter or ilx_top's phase
  // ---------------------------------------------------------------------------
  ilx_slot_gen u_slot_gen (
      .clk             (clk),
      .rst_ni          (rst_n),
      .enable_i        (upd_init_done),
      .slot_ratio_i    (regs_slot_ratio),
      .phase_ext_i     (regs_phase_ext),
      .phase_i         (slot_phase_i),
      .update_pending_i(upd_busy),
      .slot_phase_o    (slot_phase_own),
      .reserved_o      (slot_reserved)
  );

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  ilx_em_hash #(
      .EM_ROWS(EM_ROWS),
      .WAYS   (WAYS)
  ) u_hash (
      .clk                  (clk),
      .rst_ni               (rst_n),
      .pipe_hash_valid_i    (pipe_hash_valid),
      .pipe_hash_hkey_i     (pipe_hash_hkey),
      .hash_pipe_rows_o     (hash_pipe_rows),
      .upd_hash_req_i       (upd_hash_req),
      .hash_upd_rsp_o       (hash_upd_rsp),
      .upd_hash_seed_i      (upd_hash_seed),
      .hash_upd_seed_ready_o(hash_upd_seed_ready),
      .hash_upd_seed_done_o (hash_upd_seed_done),
      .hash_init_done_o     (hash_init_done),
      .hash_regs_seed_o     (hash_regs_seed)
  );

  ilx_em_pipe #(
      .EM_ROWS    (EM_ROWS),
      .WAYS       (WAYS),
      .OUT_CREDITS(OUT_CREDITS)
  ) u_pipe (
      .clk                   (clk),
      .rst_ni                (rst_n),
      .init_done_i           (upd_init_done),
      .reserved_i            (slot_reserved),
      .key_valid_i           (key_valid_i),
      .key_ready_o           (key_ready_o),
      .key_i                 (key_i),
      .credit_return_i       (result_valid_o & result_ready_i),
      .pipe_hash_valid_o     (pipe_hash_valid),
      .pipe_hash_hkey_o      (pipe_hash_hkey),
      .hash_pipe_rows_i      (hash_pipe_rows),
      .upd_pipe_way_req_i    (upd_pipe_way_req),
      .pipe_upd_way_ack_o    (pipe_upd_way_ack),
      .pipe_upd_way_rsp_o    (pipe_upd_way_rsp),
      .upd_pipe_epoch_i      (upd_epoch),
      .upd_pipe_filter_i     (upd_pipe_filter),
      .pipe_result_valid_o   (pipe_result_valid),
      .pipe_result_o         (pipe_result),
      .pipe_regs_ecc_o       (ecc_evt[EM_RAM_ID_WAY0+:WAYS]),
      .pipe_regs_key_accept_o(pipe_regs_key_accept),
      .pipe_regs_hit_o       (pipe_regs_hit),
      .pipe_regs_lookup_err_o(pipe_regs_lookup_err)
  );

  ilx_em_upd #(
      .EM_ROWS  (EM_ROWS),
      .EM_SEARCH(EM_SEARCH),
      .WAYS     (WAYS)
  ) u_upd (
      .clk                  (clk),
      .rst_ni               (rst_n),
      .regs_upd_cmd_valid_i (regs_upd_cmd_valid),
      .upd_regs_cmd_ready_o (upd_regs_cmd_ready),
      .regs_upd_cmd_i       (regs_upd_cmd),
      .upd_regs_cpl_valid_o (upd_regs_cpl_valid),
      .regs_upd_cpl_ready_i (regs_upd_cpl_ready),
      .upd_regs_cpl_o       (upd_regs_cpl),
      .upd_pipe_way_req_o   (upd_pipe_way_req),
      .pipe_upd_way_ack_i   (pipe_upd_way_ack),
      .pipe_upd_way_rsp_i   (pipe_upd_way_rsp),
      .upd_hash_req_o       (upd_hash_req),
      .hash_upd_rsp_i       (hash_upd_rsp),
      .upd_hash_seed_o      (upd_hash_seed),
      .hash_upd_seed_ready_i(hash_upd_seed_ready),
      .hash_upd_seed_done_i (hash_upd_seed_done),
      .hash_init_done_i     (hash_init_done),
      .upd_epoch_o          (upd_epoch),
      .upd_pipe_filter_o    (upd_pipe_filter),
      .upd_busy_o           (upd_busy),
      .upd_init_done_o      (upd_init_done),
      .upd_regs_entries_o   (upd_regs_entries)
  );

  ilx_em_regs #(
      .EM_ROWS         (EM_ROWS),
      .EM_SEARCH       (EM_SEARCH),
      .OUT_CREDITS     (OUT_CREDITS),
      .SLOT_RATIO_RESET(SLOT_RATIO_RESET)
  ) u_regs (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .init_done_i         (upd_init_done),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .cmd_tvalid_i        (cmd_tvalid_i),
      .cmd_tready_o        (cmd_tready_o),
      .cmd_tdata_i         (cmd_tdata_i),
      .cmd_tlast_i         (cmd_tlast_i),
      .cpl_tvalid_o        (cpl_tvalid_o),
      .cpl_tready_i        (cpl_tready_i),
      .cpl_tdata_o         (cpl_tdata_o),
      .cpl_tlast_o         (cpl_tlast_o),
      .regs_upd_cmd_valid_o(regs_upd_cmd_valid),
      .upd_regs_cmd_ready_i(upd_regs_cmd_ready),
      .regs_upd_cmd_o      (regs_upd_cmd),
      .upd_regs_cpl_valid_i(upd_regs_cpl_valid),
      .regs_upd_cpl_ready_o(regs_upd_cpl_ready),
      .upd_regs_cpl_i      (upd_regs_cpl),
      .regs_slot_ratio_o   (regs_slot_ratio),
      .regs_phase_ext_o    (regs_phase_ext),
      .upd_busy_i          (upd_busy),
      .upd_epoch_i         (upd_epoch),
      .upd_filter_active_i (upd_pipe_filter.active),
      .upd_entries_i       (upd_regs_entries),
      .hash_seed_i         (hash_regs_seed),
      .pipe_key_accept_i   (pipe_regs_key_accept),
      .pipe_hit_i          (pipe_regs_hit),
      .pipe_lookup_err_i   (pipe_regs_lookup_err),
      .result_deliver_i    (result_valid_o & result_ready_i),
      .ecc_evt_i           (ecc_evt)
  );

  // ---------------------------------------------------------------------------
  // Result FIFO: holds every credited result, so the pipe never stalls. A result
  // that reads back uncorrectable keeps its place: tag, epoch and bad_kind as
  // read, ecc set, no hit and no payload.
  // ---------------------------------------------------------------------------
  ilx_em_result_t                                      fifo_result;
  logic                                                fifo_uncorr;
  logic                                                fifo_push_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(EM_RESULT_FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ilx_fifo #(
      .WIDTH (EM_RESULT_W),
      .DEPTH (EM_RESULT_FIFO_DEPTH),
      .RAM_ID(EM_RAM_ID_RESULT_FIFO),
      .BYPASS(1'b1)
  ) u_result_fifo (
      .clk         (clk),
      .rst_ni      (rst_n),
      .push_valid_i(pipe_result_valid),
      .push_ready_o(fifo_push_ready),
      .push_data_i (pipe_result),
      .pop_valid_o (result_valid_o),
      .pop_ready_i (result_ready_i),
      .pop_data_o  (fifo_result),
      .pop_uncorr_o(fifo_uncorr),
      .count_o     (fifo_count),
      .ecc_evt_o   (ecc_evt[EM_RAM_ID_RESULT_FIFO])
  );

  always_comb begin
    result_o = fifo_result;
    if (fifo_uncorr) begin
      result_o.hit = 1'b0;
      result_o.next_hop = '0;
      result_o.data = '0;
      result_o.errors.ecc = 1'b1;
    end
  end

endmodule
