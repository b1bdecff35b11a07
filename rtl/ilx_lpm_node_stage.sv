// Tree-bitmap node stage for one level: bank read and syndrome (cycle 1),
// correct and bitmap match (cycle 2), child and result pointers (cycle 3).
// Depth per cycle: 1: macro read, tile mux, 8-level XOR syndrome; 2: syndrome
// decode and flip, 64:1 bit select, priority of 6, 8-bit popcounts; 3: 3-level
// add of the ext groups, OR, next bank's address mux; 5-level add of 7-bit
// result-index terms, OR (level 10: result address). Timed alone before placement
// (`make synth SYNTH_TOP=ilx_lpm_node_stage`, level 0, 16K words): WC setup slack
// +937 ps, worst on cycle 3's result-index sum.
module ilx_lpm_node_stage
  import ilx_pkg::*;
  import ilx_lpm_pkg::*;
#(
    parameter int unsigned LEVEL      = 0,
    parameter int unsigned BANK_DEPTH = DEF_NODE_DEPTH  // words in this level's bank
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  ilx_lpm_walk_t     walk_i,       // this bank's access cycle
    input  ilx_route_ctx_t    ctx_i,        // the slot's route table, with walk_i
    output ilx_lpm_walk_t     walk_o,       // cycle 3: next bank's access cycle
    output ilx_route_ctx_t    ctx_o,        // with walk_o
    input  ilx_node_upd_req_t upd_req_i,
    output logic              upd_ack_o,
    output ilx_node_upd_rsp_t upd_rsp_o,
    output logic              vis_done_o,
    output ilx_probe_rsp_t    probe_rsp_o,  // cycle 2
    output ilx_ecc_evt_t      ecc_evt_o,
    output logic              lookup_rd_o   // bank read for a key or probe
);
  localparam int unsigned AW = $clog2(BANK_DEPTH);
  localparam int unsigned CHECK_W = secded_check_w(NODE_DATA_W);
  localparam int unsigned CODE_W = NODE_DATA_W + CHECK_W;
  localparam bit LAST_V6 = (LEVEL == LEVELS - 1);
  localparam bit LAST_V4 = (LEVEL == V4_LEVELS - 1);
  // Lengths j held at this level: level 10 has /61../64, IPv4 level 5 /31../32.
  localparam logic [STRIDE-1:0] LEN_OK_ALL = LAST_V6 ? STRIDE'(4'hf) : '1;
  localparam logic [STRIDE-1:0] LEN_OK_V4 = LAST_V4 ? STRIDE'(2'h3) : '1;
  localparam int unsigned CHUNK_HI = PREFIX_W + STRIDE - 1 - STRIDE * LEVEL;
  localparam int unsigned GRPS = EXT_BM_W / POPCNT_GRP_W;  // groups of the widest segment
  localparam int unsigned IDX_W = 7;  // result index 0..125
  localparam int unsigned EXT_CNT_W = 7;
  localparam int unsigned J_W = 3;

  // ---------------------------------------------------------------------------
  // Access cycle: a lookup walk that reaches this level owns the bank;
  // otherwise the update port performs its access.
  // ---------------------------------------------------------------------------
  logic               lookup_c0;
  logic               upd_go_c0;
  logic [     AW-1:0] bank_addr_c0;
  logic [ CODE_W-1:0] bank_code_c1;
  logic [CHECK_W-1:0] bank_syndrome_c1;

  assign lookup_c0 = walk_i.active;
  assign upd_go_c0 = upd_req_i.valid & ~lookup_c0;
  assign bank_addr_c0 = lookup_c0 ? walk_i.node_addr[AW-1:0] : upd_req_i.addr[AW-1:0];
  assign upd_ack_o = upd_go_c0;
  assign vis_done_o = upd_go_c0 & upd_req_i.write & upd_req_i.visible;
  assign lookup_rd_o = lookup_c0;

  ilx_ram_sp_ecc #(
      .DEPTH (BANK_DEPTH),
      .DATA_W(NODE_DATA_W)
  ) u_bank (
      .clk        (clk),
      .ce_i       (lookup_c0 | upd_go_c0),
      .we_i       (upd_go_c0 & upd_req_i.write),
      .addr_i     (bank_addr_c0),
      .wdata_i    (upd_req_i.data),
      .rcode_o    (bank_code_c1),
      .rsyndrome_o(bank_syndrome_c1)
  );

  ilx_lpm_walk_t           walk_q1;
  logic                    lookup_q1;
  logic                    upd_rd_q1;
  logic           [AW-1:0] addr_q1;
  // The slot's table rides with the walk; an update read keeps its command's.
  ilx_route_ctx_t          ctx_q1;
  ilx_route_ctx_t          upd_ctx_q1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q1    <= '0;
      lookup_q1  <= 1'b0;
      upd_rd_q1  <= 1'b0;
      addr_q1    <= '0;
      ctx_q1     <= '0;
      upd_ctx_q1 <= '0;
    end else begin
      walk_q1   <= walk_i;
      lookup_q1 <= lookup_c0;
      upd_rd_q1 <= upd_go_c0 & ~upd_req_i.write;
      if (lookup_c0 || upd_go_c0) addr_q1 <= bank_addr_c0;
      ctx_q1 <= ctx_i;
      if (upd_go_c0) upd_ctx_q1 <= upd_req_i.ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 1: read data and syndrome from the wrapper.
  // ---------------------------------------------------------------------------
  ilx_lpm_walk_t                walk_q2;
  logic                         lookup_q2;
  logic                         upd_rd_q2;
  logic           [     AW-1:0] addr_q2;
  logic           [ CODE_W-1:0] code_q2;
  logic           [CHECK_W-1:0] syndrome_q2;
  ilx_route_ctx_t               ctx_q2;
  ilx_route_ctx_t               upd_ctx_q2;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q2    <= '0;
      lookup_q2  <= 1'b0;
      upd_rd_q2  <= 1'b0;
      addr_q2    <= '0;
      ctx_q2     <= '0;
      upd_ctx_q2 <= '0;
    end else begin
      walk_q2   <= walk_q1;
      lookup_q2 <= lookup_q1;
      upd_rd_q2 <= upd_rd_q1;
      if (lookup_q1 || upd_rd_q1) addr_q2 <= addr_q1;
      ctx_q2 <= ctx_q1;
      if (upd_rd_q1) upd_ctx_q2 <= upd_ctx_q1;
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
  // Cycle 2: correct, internal-bitmap match, external bit and mask, popcount
  // groups. The chunk and its masks come from the key, ahead of the word.
  // ---------------------------------------------------------------------------
  logic      [NODE_DATA_W-1:0] node_data_c2;
  ilx_node_t                   node_c2;
  logic                        corr_c2;
  logic                        uncorr_c2;

  ilx_secded_cor #(
      .DATA_W(NODE_DATA_W)
  ) u_cor (
      .code_i    (code_q2),
      .syndrome_i(syndrome_q2),
      .data_o    (node_data_c2),
      .corr_o    (corr_c2),
      .uncorr_o  (uncorr_c2)
  );
  assign node_c2 = ilx_node_t'(node_data_c2);

  // verilator lint_off UNUSEDSIGNAL
  logic [PREFIX_W+STRIDE-1:0] prefix_ext_c2;  // only this level's chunk is used
  // verilator lint_on UNUSEDSIGNAL
  logic [         STRIDE-1:0] chunk_c2;
  assign prefix_ext_c2 = {walk_q2.prefix, {STRIDE{1'b0}}};  // level 10 pads bits 64, 65
  assign chunk_c2 = prefix_ext_c2[CHUNK_HI-:STRIDE];

  // Per length j: segment of 2^j bits at (2^j - 2); hit bit at the j-bit
  // remainder; popcounts of the segment below the remainder and of the whole.
  logic [          STRIDE-1:0] len_hit_c2;
  logic [POPCNT_GRP_CNT_W-1:0] below_grp_c2[STRIDE][GRPS];
  logic [POPCNT_GRP_CNT_W-1:0] full_grp_c2 [STRIDE][GRPS];

  for (genvar j = 1; j <= STRIDE; j++) begin : g_len
    localparam int unsigned SEG_LO = (1 << j) - 2;
    localparam int unsigned SEG_W = 1 << j;
    localparam int unsigned SEG_GRP_W = (SEG_W < POPCNT_GRP_W) ? SEG_W : POPCNT_GRP_W;
    localparam int unsigned SEG_GRPS = SEG_W / SEG_GRP_W;
    logic [j-1:0] remainder;
    logic [SEG_W-1:0] seg;
    logic [SEG_W-1:0] below_mask;
    logic [SEG_W-1:0] seg_below;

    assign remainder = chunk_c2[STRIDE-1-:j];
    assign seg = node_c2.int_bitmap[SEG_LO+:SEG_W];
    assign below_mask = (SEG_W'(1) << remainder) - SEG_W'(1);
    assign seg_below = seg & below_mask;
    assign len_hit_c2[j-1] = seg[remainder];

    for (genvar g = 0; g < GRPS; g++) begin : g_grp
      if (g < SEG_GRPS) begin : g_used
        assign below_grp_c2[j-1][g] = popcount8(POPCNT_GRP_W'(seg_below[g*SEG_GRP_W+:SEG_GRP_W]));
        // Full segments count only below a longer match: j = 6 never does.
        if (j < STRIDE) begin : g_full
          assign full_grp_c2[j-1][g] = popcount8(POPCNT_GRP_W'(seg[g*SEG_GRP_W+:SEG_GRP_W]));
        end else begin : g_no_full
          assign full_grp_c2[j-1][g] = '0;
        end
      end else begin : g_pad
        assign below_grp_c2[j-1][g] = '0;
        assign full_grp_c2[j-1][g]  = '0;
      end
    end
  end

  logic [STRIDE-1:0] len_ok_c2;
  logic [   J_W-1:0] match_j_c2;
  logic              match_c2;

  always_comb begin
    len_ok_c2 = len_hit_c2 & LEN_OK_ALL;
    if (!walk_q2.af) len_ok_c2 = len_ok_c2 & LEN_OK_V4;
    match_j_c2 = '0;
    for (int j = 1; j <= STRIDE; j++) begin
      if (len_ok_c2[j-1]) match_j_c2 = J_W'(j);  // longest wins
    end
  end
  assign match_c2 = lookup_q2 & ~uncorr_c2 & (|len_ok_c2);

  logic                        ext_bit_c2;
  logic [        EXT_BM_W-1:0] ext_below_c2;
  logic [POPCNT_GRP_CNT_W-1:0] ext_grp_c2                                                 [GRPS];
  logic                        level_more_c2;  // address family continues past this level
  logic                        probe_more_c2;
  logic                        cont_c2;

  assign ext_bit_c2   = node_c2.ext_bitmap[chunk_c2];
  assign ext_below_c2 = node_c2.ext_bitmap & ((EXT_BM_W'(1) << chunk_c2) - EXT_BM_W'(1));
  for (genvar g = 0; g < GRPS; g++) begin : g_ext_grp
    assign ext_grp_c2[g] = popcount8(ext_below_c2[g*POPCNT_GRP_W+:POPCNT_GRP_W]);
  end

  assign level_more_c2 = !LAST_V6 && (walk_q2.af || !LAST_V4);
  assign probe_more_c2 = (walk_q2.kind != SLOT_PROBE) || (walk_q2.last_level > LEVEL_W'(LEVEL));
  assign cont_c2 = lookup_q2 & ~uncorr_c2 & ext_bit_c2 & level_more_c2 & probe_more_c2;

  always_comb begin
    probe_rsp_o = '0;
    probe_rsp_o.valid = lookup_q2 && (walk_q2.kind == SLOT_PROBE);
    probe_rsp_o.level = LEVEL_W'(LEVEL);
    probe_rsp_o.addr = NODE_PTR_W'(walk_q2.node_addr);
    probe_rsp_o.node = node_c2;
    probe_rsp_o.ecc_corr = lookup_q2 & corr_c2;
    probe_rsp_o.ecc_uncorr = lookup_q2 & uncorr_c2;
    probe_rsp_o.last = ~cont_c2;
  end

  always_comb begin
    upd_rsp_o = '0;
    upd_rsp_o.valid = upd_rd_q2;
    upd_rsp_o.data = node_c2;
    upd_rsp_o.ecc_corr = upd_rd_q2 & corr_c2;  // flags known when no read
    upd_rsp_o.ecc_uncorr = upd_rd_q2 & uncorr_c2;
  end

  // ECC event: a lookup reports the key's table, an update read its command's.
  ilx_ecc_evt_reg #(
      .RAM_ID(RAM_ID_NODE0 + LEVEL)
  ) u_ecc_evt (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .read_i    (lookup_q2 | upd_rd_q2),
      .corr_i    (corr_c2),
      .uncorr_i  (uncorr_c2),
      .addr_i    (ECC_ADDR_W'(addr_q2)),
      .syndrome_i(SYNDROME_W'(syndrome_q2)),
      .ctx_i     (lookup_q2 ? ctx_q2 : upd_ctx_q2),
      .evt_o     (ecc_evt_o)
  );

  // ---------------------------------------------------------------------------
  // Cycle 2 -> 3 registers
  // ---------------------------------------------------------------------------
  ilx_lpm_walk_t                         walk_q3;
  ilx_route_ctx_t                        ctx_q3;
  logic                                  cont_q3;
  logic                                  match_q3;
  logic                                  uncorr_q3;
  logic           [             J_W-1:0] match_j_q3;
  logic           [      NODE_PTR_W-1:0] child_base_q3;
  logic           [    RESULT_PTR_W-1:0] result_base_q3;
  logic           [POPCNT_GRP_CNT_W-1:0] ext_grp_q3     [  GRPS];
  logic           [POPCNT_GRP_CNT_W-1:0] below_grp_q3   [STRIDE] [GRPS];
  logic           [POPCNT_GRP_CNT_W-1:0] full_grp_q3    [STRIDE] [GRPS];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q3   <= '0;
      ctx_q3    <= '0;
      cont_q3   <= 1'b0;
      match_q3  <= 1'b0;
      uncorr_q3 <= 1'b0;
    end else begin
      walk_q3   <= walk_q2;
      ctx_q3    <= ctx_q2;
      cont_q3   <= cont_c2;
      match_q3  <= match_c2;
      uncorr_q3 <= lookup_q2 & uncorr_c2;
    end
  end

  // Pointer datapath: meaningful only under cont_q3 or match_q3.
  always_ff @(posedge clk) begin
    if (lookup_q2) begin
      match_j_q3     <= match_j_c2;
      child_base_q3  <= node_c2.child_base;
      result_base_q3 <= node_c2.result_base;
      ext_grp_q3     <= ext_grp_c2;
      below_grp_q3   <= below_grp_c2;
      full_grp_q3    <= full_grp_c2;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 3: popcount end; child and result pointers are ORs into aligned
  // blocks. The child address drives the next bank.
  // ---------------------------------------------------------------------------
  logic [ EXT_CNT_W-1:0] ext_sum_l1_c3 [GRPS/2];
  logic [ EXT_CNT_W-1:0] ext_sum_l2_c3 [GRPS/4];
  logic [ EXT_CNT_W-1:0] ext_cnt_c3;
  logic [NODE_PTR_W-1:0] child_addr_c3;

  always_comb begin
    for (int i = 0; i < GRPS / 2; i++) begin
      ext_sum_l1_c3[i] = EXT_CNT_W'(ext_grp_q3[2*i]) + EXT_CNT_W'(ext_grp_q3[2*i+1]);
    end
    for (int i = 0; i < GRPS / 4; i++) begin
      ext_sum_l2_c3[i] = ext_sum_l1_c3[2*i] + ext_sum_l1_c3[2*i+1];
    end
    ext_cnt_c3 = ext_sum_l2_c3[0] + ext_sum_l2_c3[1];
  end
  assign child_addr_c3 = child_base_q3 | NODE_PTR_W'(ext_cnt_c3);

  // Result index: whole segments shorter than the match, plus the matched
  // segment below the remainder; terms selected by the registered match
  // length, then one adder tree.
  logic [IDX_W-1:0] idx_terms_c3[32];
  logic [IDX_W-1:0] idx_l1_c3   [16];
  logic [IDX_W-1:0] idx_l2_c3   [ 8];
  logic [IDX_W-1:0] idx_l3_c3   [ 4];
  logic [IDX_W-1:0] idx_l4_c3   [ 2];
  logic [IDX_W-1:0] res_idx_c3;

  always_comb begin
    for (int t = 0; t < 32; t++) idx_terms_c3[t] = '0;
    // selected segment: up to GRPS groups
    for (int g = 0; g < GRPS; g++) begin
      for (int j = 1; j <= STRIDE; j++) begin
        if (match_j_q3 == J_W'(j)) idx_terms_c3[g] = IDX_W'(below_grp_q3[j-1][g]);
      end
    end
    // whole shorter segments: lengths 1..5, at most 4 groups each
    for (int j = 1; j < STRIDE; j++) begin
      for (int g = 0; g < 4; g++) begin
        if ((match_j_q3 > J_W'(j)) && (g * POPCNT_GRP_W < (1 << j))) begin
          idx_terms_c3[GRPS+(j-1)*4+g] = IDX_W'(full_grp_q3[j-1][g]);
        end
      end
    end
    for (int i = 0; i < 16; i++) idx_l1_c3[i] = idx_terms_c3[2*i] + idx_terms_c3[2*i+1];
    for (int i = 0; i < 8; i++) idx_l2_c3[i] = idx_l1_c3[2*i] + idx_l1_c3[2*i+1];
    for (int i = 0; i < 4; i++) idx_l3_c3[i] = idx_l2_c3[2*i] + idx_l2_c3[2*i+1];
    for (int i = 0; i < 2; i++) idx_l4_c3[i] = idx_l3_c3[2*i] + idx_l3_c3[2*i+1];
    res_idx_c3 = idx_l4_c3[0] + idx_l4_c3[1];
  end

  always_comb begin
    walk_o = walk_q3;
    walk_o.active = cont_q3;
    walk_o.node_addr = child_addr_c3;
    if (match_q3) begin
      walk_o.match_valid = 1'b1;
      walk_o.match_word  = result_base_q3 | RESULT_PTR_W'(res_idx_c3[IDX_W-1:2]);
      walk_o.match_lane  = res_idx_c3[1:0];
      walk_o.match_len   = LEN_W'(STRIDE * LEVEL) + LEN_W'(match_j_q3);
    end
    if (uncorr_q3) walk_o.ecc_err = 1'b1;
  end
  assign ctx_o = ctx_q3;

endmodule
