// Exact-match lookup pipeline: key intake and credits, the way banks and their
// update ports, SECDED correction, per-way compare, flush filter and select.
// Stage suffix _tN: held in cycle t+N for a key accepted in cycle t.
module ilx_em_pipe
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS     = EM_DEF_ROWS,
    parameter int unsigned WAYS        = EM_DEF_WAYS,
    parameter int unsigned OUT_CREDITS = EM_DEF_OUT_CREDITS
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    input  logic                          reserved_i,                    // slot generator flop
    // key stream
    input  logic                          key_valid_i,
    output logic                          key_ready_o,
    input  ilx_em_key_t                   key_i,
    input  logic                          credit_return_i,               // result left the FIFO
    // hash unit: intake key in the hash cycle, rows registered for the observation cycle
    output logic                          pipe_hash_valid_o,
    output ilx_em_hkey_t                  pipe_hash_hkey_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilx_em_rows_t                  hash_pipe_rows_i,              // first WAYS used
    /* verilator lint_on UNUSEDSIGNAL */
    // way update ports (ilx_em_upd)
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilx_em_way_req_t               upd_pipe_way_req_i    [WAYS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          pipe_upd_way_ack_o    [WAYS],
    output ilx_em_way_rsp_t               pipe_upd_way_rsp_o    [WAYS],
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [EPOCH_W-1:0] upd_pipe_epoch_i,              // low bits used
    /* verilator lint_on UNUSEDSIGNAL */
    input  ilx_em_filter_t                upd_pipe_filter_i,
    // results, counters, ECC events
    output logic                          pipe_result_valid_o,
    output ilx_em_result_t                pipe_result_o,
    output ilx_ecc_evt_t                  pipe_regs_ecc_o       [WAYS],
    output logic                          pipe_regs_key_accept_o,
    output logic                          pipe_regs_hit_o,
    output logic                          pipe_regs_lookup_err_o
);
  localparam int unsigned ROW_AW = $clog2(EM_ROWS);
  localparam int unsigned CREDIT_W = $clog2(OUT_CREDITS + 1);

  if (EM_ROWS < 4 || EM_ROWS > EM_MAX_ROWS || (EM_ROWS & (EM_ROWS - 1)) != 0) begin : g_rows_check
    $error("EM_ROWS must be a power of two from 4 to 16K");
  end
  if (WAYS < 3 || WAYS > EM_MAX_WAYS) begin : g_ways_check
    $error("WAYS must be 3 to 5");
  end
  if (OUT_CREDITS < 1) begin : g_credit_check
    $error("OUT_CREDITS must be at least 1");
  end

  typedef struct packed {
    logic [NH_W-1:0]      next_hop;
    logic [EM_DATA_W-1:0] data;
  } payload_t;

  // ---------------------------------------------------------------------------
  // Intake and credits (cycle t): ready from flops only.
  // ---------------------------------------------------------------------------
  logic [CREDIT_W-1:0] credits_q;
  logic [CREDIT_W-1:0] credits_d;
  logic                key_accept;

  assign key_ready_o = init_done_i & (credits_q != '0) & ~reserved_i;
  assign key_accept  = key_valid_i & key_ready_o;

  always_comb begin
    credits_d = credits_q;
    if (key_accept && !credit_return_i) begin
      credits_d = credits_q - 1'b1;
    end else if (!key_accept && credit_return_i) begin
      credits_d = credits_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(OUT_CREDITS);
    end else begin
      credits_q <= credits_d;
    end
  end

  // Value masked by kind before the intake register, so hash and compare see it.
  ilx_em_hkey_t key_hkey_raw;
  assign key_hkey_raw.kind     = key_i.kind;
  assign key_hkey_raw.table_id = key_i.table_id;
  assign key_hkey_raw.value    = key_i.value;

  // ---------------------------------------------------------------------------
  // t+1, hash cycle: intake register drives the hash unit.
  // ---------------------------------------------------------------------------
  logic                     valid_t1;
  logic         [TAG_W-1:0] tag_t1;
  ilx_em_hkey_t             hkey_t1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_t1 <= 1'b0;
    end else begin
      valid_t1 <= key_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (key_accept) begin
      tag_t1  <= key_i.tag;
      hkey_t1 <= em_mask_hkey(key_hkey_raw);
    end
  end

  assign pipe_hash_valid_o      = valid_t1;
  assign pipe_hash_hkey_o       = hkey_t1;
  assign pipe_regs_key_accept_o = valid_t1;  // one pulse per accepted key, a cycle late

  // ---------------------------------------------------------------------------
  // t+2, observation cycle: the banks are read with the key's rows; with no key
  // it is an update slot and every way port with a request is acked.
  // ---------------------------------------------------------------------------
  logic                     valid_t2;
  logic                     bad_kind_t2;
  logic         [TAG_W-1:0] tag_t2;
  ilx_em_hkey_t             hkey_t2;
  logic                     lookup_t2;  // the key reads all banks (not kind 3)
  logic                     filtered_t2;
  logic         [ WAYS-1:0] upd_ack_t2;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_t2    <= 1'b0;
      bad_kind_t2 <= 1'b0;
    end else begin
      valid_t2    <= valid_t1;
      bad_kind_t2 <= valid_t1 && (hkey_t1.kind == EM_KIND_RESERVED);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_t1) begin
      tag_t2  <= tag_t1;
      hkey_t2 <= hkey_t1;
    end
  end

  assign lookup_t2 = valid_t2 & ~bad_kind_t2;
  assign filtered_t2 = upd_pipe_filter_i.active && (upd_pipe_filter_i.kind == hkey_t2.kind) &&
      (upd_pipe_filter_i.table_id == hkey_t2.table_id);

  // ---------------------------------------------------------------------------
  // t+3: macro read. Epoch and filter match were sampled in the observation cycle.
  // ---------------------------------------------------------------------------
  logic                           valid_t3;
  logic                           bad_kind_t3;
  logic                           lookup_t3;
  logic                           filtered_t3;
  logic         [RES_EPOCH_W-1:0] epoch_t3;
  logic         [      TAG_W-1:0] tag_t3;
  ilx_em_hkey_t                   hkey_t3;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_t3    <= 1'b0;
      bad_kind_t3 <= 1'b0;
      lookup_t3   <= 1'b0;
      filtered_t3 <= 1'b0;
    end else begin
      valid_t3    <= valid_t2;
      bad_kind_t3 <= bad_kind_t2;
      lookup_t3   <= lookup_t2;
      filtered_t3 <= valid_t2 & filtered_t2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_t2) begin
      epoch_t3 <= upd_pipe_epoch_i[RES_EPOCH_W-1:0];
      tag_t3   <= tag_t2;
      hkey_t3  <= hkey_t2;
    end
  end

  // ---------------------------------------------------------------------------
  // t+4: correction and compare per way (in g_way).
  // ---------------------------------------------------------------------------
  logic                           valid_t4;
  logic                           bad_kind_t4;
  logic                           lookup_t4;
  logic                           filtered_t4;
  logic         [RES_EPOCH_W-1:0] epoch_t4;
  logic         [      TAG_W-1:0] tag_t4;
  ilx_em_hkey_t                   hkey_t4;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_t4    <= 1'b0;
      bad_kind_t4 <= 1'b0;
      lookup_t4   <= 1'b0;
      filtered_t4 <= 1'b0;
    end else begin
      valid_t4    <= valid_t3;
      bad_kind_t4 <= bad_kind_t3;
      lookup_t4   <= lookup_t3;
      filtered_t4 <= filtered_t3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_t3) begin
      epoch_t4 <= epoch_t3;
      tag_t4   <= tag_t3;
      hkey_t4  <= hkey_t3;
    end
  end

  // ---------------------------------------------------------------------------
  // t+5: per-way hit, uncorrectable and payload registered; select.
  // ---------------------------------------------------------------------------
  logic                       valid_t5;
  logic                       bad_kind_t5;
  logic                       filtered_t5;
  logic     [RES_EPOCH_W-1:0] epoch_t5;
  logic     [      TAG_W-1:0] tag_t5;
  logic     [       WAYS-1:0] way_hit_t5;
  logic     [       WAYS-1:0] way_uncorr_t5;
  payload_t                   way_payload_t5[WAYS];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_t5    <= 1'b0;
      bad_kind_t5 <= 1'b0;
      filtered_t5 <= 1'b0;
    end else begin
      valid_t5    <= valid_t4;
      bad_kind_t5 <= bad_kind_t4;
      filtered_t5 <= filtered_t4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_t4) begin
      epoch_t5 <= epoch_t4;
      tag_t5   <= tag_t4;
    end
  end

  // ---------------------------------------------------------------------------
  // Ways: bank, update port, correction, compare, ECC event.
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    ilx_em_way_req_t                  req;
    logic            [    ROW_AW-1:0] bank_row_t2;
    logic                             bank_ce_t2;
    logic                             bank_we_t2;
    logic            [ EM_CODE_W-1:0] bank_code_t3;
    logic            [EM_CHECK_W-1:0] bank_syndrome_t3;
    logic                             eng_rd_t3;
    logic            [    ROW_AW-1:0] row_t3;
    logic                             eng_rd_t4;
    logic            [    ROW_AW-1:0] row_t4;
    logic            [ EM_CODE_W-1:0] code_t4;
    logic            [EM_CHECK_W-1:0] syndrome_t4;
    ilx_em_entry_t                    entry_t4;
    logic                             corr_t4;
    logic                             uncorr_t4;
    logic                             key_match_t4;
    ilx_ecc_evt_t                     ecc_evt;

    assign req = upd_pipe_way_req_i[w];

    // The engine's request is a flop, so the ack and the bank address use it directly.
    assign upd_ack_t2[w] = req.valid & ~valid_t2;
    assign pipe_upd_way_ack_o[w] = upd_ack_t2[w];
    assign bank_row_t2 = lookup_t2 ? hash_pipe_rows_i[w][ROW_AW-1:0] : req.row[ROW_AW-1:0];
    assign bank_ce_t2 = lookup_t2 | upd_ack_t2[w];
    assign bank_we_t2 = upd_ack_t2[w] & req.write;

    ilx_ram_sp_ecc #(
        .DEPTH (EM_ROWS),
        .DATA_W(EM_ENTRY_W)
    ) u_ram (
        .clk        (clk),
        .ce_i       (bank_ce_t2),
        .we_i       (bank_we_t2),
        .addr_i     (bank_row_t2),
        .wdata_i    (req.data),
        .rcode_o    (bank_code_t3),
        .rsyndrome_o(bank_syndrome_t3)
    );

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        eng_rd_t3 <= 1'b0;
        eng_rd_t4 <= 1'b0;
      end else begin
        eng_rd_t3 <= upd_ack_t2[w] & ~req.write;
        eng_rd_t4 <= eng_rd_t3;
      end
    end

    always_ff @(posedge clk) begin
      if (bank_ce_t2 && !bank_we_t2) begin
        row_t3 <= bank_row_t2;
      end
    end

    // Codeword and syndrome registered off the macro (its clock-to-output and tile mux).
    always_ff @(posedge clk) begin
      if (lookup_t3 || eng_rd_t3) begin
        row_t4      <= row_t3;
        code_t4     <= bank_code_t3;
        syndrome_t4 <= bank_syndrome_t3;
      end
    end

    // An uncorrectable word keeps its raw data bits (no column matches its syndrome).
    ilx_secded_cor #(
        .DATA_W(EM_ENTRY_W)
    ) u_cor (
        .code_i    (code_t4),
        .syndrome_i(syndrome_t4),
        .data_o    (entry_t4),
        .corr_o    (corr_t4),
        .uncorr_o  (uncorr_t4)
    );

    assign key_match_t4 = entry_t4.valid && (entry_t4.kind == hkey_t4.kind) &&
        (entry_t4.table_id == hkey_t4.table_id) && (entry_t4.value == hkey_t4.value);

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        way_hit_t5[w]    <= 1'b0;
        way_uncorr_t5[w] <= 1'b0;
      end else begin
        way_hit_t5[w]    <= lookup_t4 & ~uncorr_t4 & key_match_t4;
        way_uncorr_t5[w] <= lookup_t4 & uncorr_t4;
      end
    end

    always_ff @(posedge clk) begin
      if (lookup_t4) begin
        way_payload_t5[w] <= '{next_hop: entry_t4.next_hop, data: entry_t4.data};
      end
    end

    // Engine read response, EM_UPD_RD_LAT after the ack, through the lookup ECC path.
    always_comb begin
      pipe_upd_way_rsp_o[w].valid      = eng_rd_t4;
      pipe_upd_way_rsp_o[w].data       = entry_t4;
      pipe_upd_way_rsp_o[w].ecc_corr   = eng_rd_t4 & corr_t4;
      pipe_upd_way_rsp_o[w].ecc_uncorr = eng_rd_t4 & uncorr_t4;
    end

    ilx_ecc_evt_reg #(
        .RAM_ID(EM_RAM_ID_WAY0 + w)
    ) u_ecc_evt (
        .clk       (clk),
        .rst_ni    (rst_ni),
        .read_i    (lookup_t4 | eng_rd_t4),
        .corr_i    (corr_t4),
        .uncorr_i  (uncorr_t4),
        .addr_i    (ECC_ADDR_W'(row_t4)),
        .syndrome_i(SYNDROME_W'(syndrome_t4)),
        .ctx_i     ('0),
        .evt_o     (ecc_evt)
    );

    // Way RAMs carry no route-table context.
    always_comb begin
      pipe_regs_ecc_o[w]           = ecc_evt;
      pipe_regs_ecc_o[w].ctx_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // t+5 select: lowest hitting way (a move holds the key twice, same payload).
  // ---------------------------------------------------------------------------
  logic           [WAYS-1:0] sel_onehot_t5;
  payload_t                  sel_payload_t5;
  logic                      any_hit_t5;
  ilx_em_result_t            result_t5;

  always_comb begin
    logic lower_hit;  // some way below w hits
    lower_hit = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      sel_onehot_t5[w] = way_hit_t5[w] & ~lower_hit;
      lower_hit = lower_hit | way_hit_t5[w];
    end
  end

  always_comb begin
    sel_payload_t5 = '0;
    for (int w = 0; w < WAYS; w++) begin
      sel_payload_t5 = sel_payload_t5 | (way_payload_t5[w] & {$bits(payload_t) {sel_onehot_t5[w]}});
    end
  end

  assign any_hit_t5 = |way_hit_t5;

  // Kind 3: bad_kind only. Filtered: a miss with no error. Else hit, or ecc when
  // an uncorrectable candidate may have held the key.
  always_comb begin
    result_t5       = '0;
    result_t5.tag   = tag_t5;
    result_t5.epoch = epoch_t5;
    if (bad_kind_t5) begin
      result_t5.errors.bad_kind = 1'b1;
    end else if (!filtered_t5) begin
      if (any_hit_t5) begin
        result_t5.hit      = 1'b1;
        result_t5.next_hop = sel_payload_t5.next_hop;
        result_t5.data     = sel_payload_t5.data;
      end else begin
        result_t5.errors.ecc = |way_uncorr_t5;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // t+6: pipe result into the result FIFO; counters at the pipe.
  // ---------------------------------------------------------------------------
  logic           valid_t6;
  ilx_em_result_t result_t6;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_t6  <= 1'b0;
      result_t6 <= '0;
    end else begin
      valid_t6 <= valid_t5;
      if (valid_t5) begin
        result_t6 <= result_t5;
      end
    end
  end

  assign pipe_result_valid_o    = valid_t6;
  assign pipe_result_o          = result_t6;
  assign pipe_regs_hit_o        = valid_t6 & result_t6.hit;
  assign pipe_regs_lookup_err_o = valid_t6 & (result_t6.errors.ecc | result_t6.errors.bad_kind);

endmodule
