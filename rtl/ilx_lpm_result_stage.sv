// Result stage: one result-bank read for the deepest match (cycle 1, retire),
// correct and lane select (cycle 2), registered route result.
module ilx_lpm_result_stage
  import ilx_pkg::*;
  import ilx_lpm_pkg::*;
#(
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input  logic                clk,
    input  logic                rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  ilx_lpm_walk_t       walk_i,          // prefix and node fields end at level 10
    // verilator lint_on UNUSEDSIGNAL
    input  ilx_route_ctx_t      ctx_i,           // the slot's route table, with walk_i
    output ilx_lpm_res_t        res_o,
    output logic                retire_valid_o,
    output logic                retire_tag_o,
    input  ilx_result_upd_req_t upd_req_i,
    output logic                upd_ack_o,
    output ilx_result_upd_rsp_t upd_rsp_o,
    output ilx_ecc_evt_t        ecc_evt_o,
    output logic                lookup_rd_o
);
  localparam int unsigned AW = $clog2(RESULT_DEPTH);
  localparam int unsigned CHECK_W = secded_check_w(RESULT_DATA_W);
  localparam int unsigned CODE_W = RESULT_DATA_W + CHECK_W;

  // The walk fields used here; prefix, node pointer and probe fields end at
  // the last node stage.
  typedef struct packed {
    logic                   key;
    logic [RES_EPOCH_W-1:0] epoch;
    logic [TAG_W-1:0]       tag;
    logic                   match_valid;
    logic [1:0]             match_lane;
    logic [LEN_W-1:0]       match_len;
    logic                   default_valid;
    logic [NH_W-1:0]        default_nh;
    logic                   bad_vrf;
    logic                   ecc_err;
  } res_walk_t;

  // ---------------------------------------------------------------------------
  // Access cycle
  // ---------------------------------------------------------------------------
  res_walk_t               walk_c0;
  logic                    lookup_c0;
  logic                    upd_go_c0;
  logic      [     AW-1:0] bank_addr_c0;
  logic      [ CODE_W-1:0] bank_code_c1;
  logic      [CHECK_W-1:0] bank_syndrome_c1;

  always_comb begin
    walk_c0.key = (walk_i.kind == SLOT_KEY);
    walk_c0.epoch = walk_i.epoch;
    walk_c0.tag = walk_i.tag;
    walk_c0.match_valid = walk_i.match_valid;
    walk_c0.match_lane = walk_i.match_lane;
    walk_c0.match_len = walk_i.match_len;
    walk_c0.default_valid = walk_i.default_valid;
    walk_c0.default_nh = walk_i.default_nh;
    walk_c0.bad_vrf = walk_i.bad_vrf;
    walk_c0.ecc_err = walk_i.ecc_err;
  end

  assign lookup_c0 = (walk_i.kind == SLOT_KEY) && walk_i.match_valid;
  assign upd_go_c0 = upd_req_i.valid & ~lookup_c0;
  assign bank_addr_c0 = lookup_c0 ? walk_i.match_word[AW-1:0] : upd_req_i.addr[AW-1:0];
  assign upd_ack_o = upd_go_c0;
  assign lookup_rd_o = lookup_c0;

  ilx_ram_sp_ecc #(
      .DEPTH (RESULT_DEPTH),
      .DATA_W(RESULT_DATA_W)
  ) u_bank (
      .clk        (clk),
      .ce_i       (lookup_c0 | upd_go_c0),
      .we_i       (upd_go_c0 & upd_req_i.write),
      .addr_i     (bank_addr_c0),
      .wdata_i    (upd_req_i.data),
      .rcode_o    (bank_code_c1),
      .rsyndrome_o(bank_syndrome_c1)
  );

  res_walk_t               walk_q1;
  logic                    lookup_q1;
  logic                    upd_rd_q1;
  logic           [AW-1:0] addr_q1;
  // Table of the read: the key's for a lookup, the command's for an update.
  ilx_route_ctx_t          ctx_q1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q1   <= '0;
      lookup_q1 <= 1'b0;
      upd_rd_q1 <= 1'b0;
      addr_q1   <= '0;
      ctx_q1    <= '0;
    end else begin
      walk_q1   <= walk_c0;
      lookup_q1 <= lookup_c0;
      upd_rd_q1 <= upd_go_c0 & ~upd_req_i.write;
      if (lookup_c0 || upd_go_c0) begin
        addr_q1 <= bank_addr_c0;
        ctx_q1  <= lookup_c0 ? ctx_i : upd_req_i.ctx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 1: read data and syndrome; the key retires (last table read).
  // ---------------------------------------------------------------------------
  assign retire_valid_o = walk_q1.key;
  assign retire_tag_o   = walk_q1.epoch[0];

  res_walk_t                    walk_q2;
  logic                         lookup_q2;
  logic                         upd_rd_q2;
  logic           [     AW-1:0] addr_q2;
  logic           [ CODE_W-1:0] code_q2;
  logic           [CHECK_W-1:0] syndrome_q2;
  ilx_route_ctx_t               ctx_q2;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q2   <= '0;
      lookup_q2 <= 1'b0;
      upd_rd_q2 <= 1'b0;
      addr_q2   <= '0;
      ctx_q2    <= '0;
    end else begin
      walk_q2   <= walk_q1;
      lookup_q2 <= lookup_q1;
      upd_rd_q2 <= upd_rd_q1;
      if (lookup_q1 || upd_rd_q1) begin
        addr_q2 <= addr_q1;
        ctx_q2  <= ctx_q1;
      end
    end
  end

  // Read data needs no reset: it is used only under lookup_q2 or upd_rd_q2.
  always_ff @(posedge clk) begin
    if (lookup_q1 || upd_rd_q1) begin
      code_q2     <= bank_code_c1;
      syndrome_q2 <= bank_syndrome_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 2: correct, lane select, route result.
  // ---------------------------------------------------------------------------
  logic             [RESULT_DATA_W-1:0] word_data_c2;
  ilx_result_word_t                     word_c2;
  logic                                 corr_c2;
  logic                                 uncorr_c2;
  ilx_lpm_res_t                         res_c2;

  ilx_secded_cor #(
      .DATA_W(RESULT_DATA_W)
  ) u_cor (
      .code_i    (code_q2),
      .syndrome_i(syndrome_q2),
      .data_o    (word_data_c2),
      .corr_o    (corr_c2),
      .uncorr_o  (uncorr_c2)
  );
  assign word_c2 = ilx_result_word_t'(word_data_c2);

  always_comb begin
    res_c2 = '0;
    res_c2.valid = walk_q2.key;
    res_c2.tag = walk_q2.tag;
    res_c2.epoch = walk_q2.epoch;
    res_c2.bad_vrf = walk_q2.bad_vrf;
    res_c2.lpm_ecc = walk_q2.ecc_err;
    if (walk_q2.match_valid) begin
      res_c2.route_len = walk_q2.match_len;
      if (uncorr_c2) begin
        res_c2.lpm_ecc = 1'b1;  // matched length kept, no next hop
      end else begin
        res_c2.route_hit = 1'b1;
        res_c2.next_hop  = word_c2.nh[walk_q2.match_lane];
      end
    end else if (walk_q2.default_valid) begin
      res_c2.route_hit = 1'b1;
      res_c2.next_hop  = walk_q2.default_nh;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      res_o <= '0;
    end else begin
      res_o <= res_c2;
    end
  end

  always_comb begin
    upd_rsp_o = '0;
    upd_rsp_o.valid = upd_rd_q2;
    upd_rsp_o.data = word_c2;
    upd_rsp_o.ecc_corr = upd_rd_q2 & corr_c2;  // flags known when no read
    upd_rsp_o.ecc_uncorr = upd_rd_q2 & uncorr_c2;
  end

  // ECC event: the key's table for a lookup, the command's for an update read.
  ilx_ecc_evt_reg #(
      .RAM_ID(RAM_ID_RESULT)
  ) u_ecc_evt (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .read_i    (lookup_q2 | upd_rd_q2),
      .corr_i    (corr_c2),
      .uncorr_i  (uncorr_c2),
      .addr_i    (ECC_ADDR_W'(addr_q2)),
      .syndrome_i(SYNDROME_W'(syndrome_q2)),
      .ctx_i     (ctx_q2),
      .evt_o     (ecc_evt_o)
  );

endmodule
