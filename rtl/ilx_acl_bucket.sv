// ACL bucket: read or write picked per slot (b0) into the bank access
// registers, one row of every rule bank read together (b1), corrected (b2),
// compared against the key (b3), priority select into the result (b4).
module ilx_acl_bucket
  import ilx_pkg::*;
  import ilx_acl_pipe_pkg::*;
#(
    parameter  int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter  int unsigned RULE_ROWS        = DEF_RULE_ROWS,
    localparam int unsigned RULE_AW          = $clog2(RULE_ROWS),
    localparam int unsigned CHECK_W          = secded_check_w(RULE_DATA_W)
) (
    input  logic              clk,
    input  logic              rst_ni,
    // walk after the last cut level (b0 cycle)
    input  ilx_acl_walk_t     walk_b0_i,
    input  ilx_acl_key_t      key_b0_i,
    // registered result
    output ilx_acl_res_t      res_o,
    // write ports: acked in b0, written into the macro in b1
    input  ilx_rule_upd_req_t commit_acl_rule_req_i[RULES_PER_BUCKET],
    output logic              acl_commit_rule_ack_o[RULES_PER_BUCKET],
    output ilx_ecc_evt_t      ecc_evt_o            [RULES_PER_BUCKET]
);
  typedef logic [RULE_DATA_W+CHECK_W-1:0] rule_code_t;

  // b0: slot decides the banks' access
  logic                                                 read_b0;
  logic          [RULES_PER_BUCKET-1:0]                 write_b0;

  // b1: bank access from registers, so no port reaches a macro pin
  ilx_acl_walk_e                                        kind_b1_q;
  logic          [        ACTION_W-1:0]                 default_action_b1_q;
  ilx_acl_key_t                                         key_b1_q;
  logic                                                 read_b1_q;
  logic          [RULES_PER_BUCKET-1:0]                 write_b1_q;
  logic          [         RULE_AW-1:0]                 addr_b1_q           [RULES_PER_BUCKET];
  ilx_rule_t                                            wdata_b1_q          [RULES_PER_BUCKET];
  rule_code_t                                           rcode_b2            [RULES_PER_BUCKET];
  logic          [         CHECK_W-1:0]                 rsyndrome_b2        [RULES_PER_BUCKET];

  // b2: correction
  ilx_acl_walk_e                                        kind_b2_q;
  logic          [        ACTION_W-1:0]                 default_action_b2_q;
  ilx_acl_key_t                                         key_b2_q;
  logic          [         RULE_AW-1:0]                 addr_b2_q;
  logic                                                 read_b2_q;
  ilx_rule_t                                            rule_b2             [RULES_PER_BUCKET];
  logic          [RULES_PER_BUCKET-1:0]                 corr_b2;
  logic          [RULES_PER_BUCKET-1:0]                 uncorr_b2;

  // b3: compare
  ilx_acl_walk_e                                        kind_b3_q;
  logic          [        ACTION_W-1:0]                 default_action_b3_q;
  ilx_acl_key_t                                         key_b3_q;
  ilx_rule_t                                            rule_b3_q           [RULES_PER_BUCKET];
  logic                                                 uncorr_b3_q;
  logic          [RULES_PER_BUCKET-1:0]                 match_b3;

  // b4: priority select
  ilx_acl_walk_e                                        kind_b4_q;
  logic          [        ACTION_W-1:0]                 default_action_b4_q;
  logic                                                 uncorr_b4_q;
  logic          [RULES_PER_BUCKET-1:0]                 match_b4_q;
  logic          [RULES_PER_BUCKET-1:0][    PRIO_W-1:0] prio_b4_q;
  logic          [RULES_PER_BUCKET-1:0][  ACTION_W-1:0] action_b4_q;
  logic          [RULES_PER_BUCKET-1:0][RULE_NUM_W-1:0] rule_num_b4_q;
  logic          [RULES_PER_BUCKET-1:0]                 winner_b4;
  logic          [        ACTION_W-1:0]                 win_action_b4;
  logic          [      RULE_NUM_W-1:0]                 win_rule_num_b4;
  ilx_acl_res_t                                         res_b4;
  ilx_acl_res_t                                         res_q;

  ilx_ecc_evt_t                                         ecc_evt_q           [RULES_PER_BUCKET];

  // Only a key that reached a leaf reads the bucket; any other slot lets the
  // banks' pending writes in. The slot's access is registered and performed
  // in b1, reads and writes alike, so the bank still does one access per
  // slot: a write acked in b0 lands in b1, in a cycle no key reads the bank.
  assign read_b0 = (walk_b0_i.kind == WALK_LEAF);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_b1_q  <= WALK_IDLE;
      read_b1_q  <= 1'b0;
      write_b1_q <= '0;
    end else begin
      kind_b1_q  <= walk_b0_i.kind;
      read_b1_q  <= read_b0;
      write_b1_q <= write_b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_b0_i.kind != WALK_IDLE) begin
      default_action_b1_q <= walk_b0_i.default_action;
    end
    if (read_b0) begin
      key_b1_q <= key_b0_i;
    end
  end

  for (genvar b = 0; b < RULES_PER_BUCKET; b++) begin : g_bank
    assign write_b0[b] = !read_b0 && commit_acl_rule_req_i[b].valid;
    assign acl_commit_rule_ack_o[b] = write_b0[b];

    always_ff @(posedge clk) begin
      if (read_b0 || write_b0[b]) begin
        addr_b1_q[b] <= read_b0 ? walk_b0_i.row[RULE_AW-1:0] :
                                  commit_acl_rule_req_i[b].addr[RULE_AW-1:0];
      end
      if (write_b0[b]) begin
        wdata_b1_q[b] <= commit_acl_rule_req_i[b].data;
      end
    end

    ilx_ram_sp_ecc #(
        .DEPTH (RULE_ROWS),
        .DATA_W(RULE_DATA_W)
    ) u_bank (
        .clk        (clk),
        .ce_i       (read_b1_q | write_b1_q[b]),
        .we_i       (write_b1_q[b]),
        .addr_i     (addr_b1_q[b]),
        .wdata_i    (wdata_b1_q[b]),
        .rcode_o    (rcode_b2[b]),
        .rsyndrome_o(rsyndrome_b2[b])
    );

    ilx_secded_cor #(
        .DATA_W(RULE_DATA_W)
    ) u_cor (
        .code_i    (rcode_b2[b]),
        .syndrome_i(rsyndrome_b2[b]),
        .data_o    (rule_b2[b]),
        .corr_o    (corr_b2[b]),
        .uncorr_o  (uncorr_b2[b])
    );

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ecc_evt_q[b] <= '0;
      end else begin
        ecc_evt_q[b].valid <= read_b2_q && (corr_b2[b] || uncorr_b2[b]);
        if (read_b2_q) begin
          ecc_evt_q[b].uncorr   <= uncorr_b2[b];
          ecc_evt_q[b].ram_id   <= 6'(RAM_ID_RULE0 + b);
          ecc_evt_q[b].addr     <= ECC_ADDR_W'(addr_b2_q);
          ecc_evt_q[b].syndrome <= SYNDROME_W'(rsyndrome_b2[b]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_b2_q) begin
        rule_b3_q[b] <= rule_b2[b];
      end
    end

    ilx_acl_rule_match u_match (
        .rule_i (rule_b3_q[b]),
        .key_i  (key_b3_q),
        .match_o(match_b3[b])
    );

    always_ff @(posedge clk) begin
      if (kind_b3_q == WALK_LEAF) begin
        prio_b4_q[b]     <= rule_b3_q[b].prio;
        action_b4_q[b]   <= rule_b3_q[b].action;
        rule_num_b4_q[b] <= rule_b3_q[b].rule_num;
      end
    end

    assign ecc_evt_o[b] = ecc_evt_q[b];
  end

  // Walk state and key follow the bucket read.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_b2_q   <= WALK_IDLE;
      read_b2_q   <= 1'b0;
      kind_b3_q   <= WALK_IDLE;
      uncorr_b3_q <= 1'b0;
      kind_b4_q   <= WALK_IDLE;
      uncorr_b4_q <= 1'b0;
      match_b4_q  <= '0;
    end else begin
      kind_b2_q   <= kind_b1_q;
      read_b2_q   <= read_b1_q;
      kind_b3_q   <= kind_b2_q;
      uncorr_b3_q <= read_b2_q && (|uncorr_b2);
      kind_b4_q   <= kind_b3_q;
      uncorr_b4_q <= uncorr_b3_q;
      match_b4_q  <= (kind_b3_q == WALK_LEAF) ? match_b3 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_b1_q != WALK_IDLE) begin
      default_action_b2_q <= default_action_b1_q;
    end
    if (read_b1_q) begin
      key_b2_q  <= key_b1_q;
      addr_b2_q <= addr_b1_q[0];
    end
    if (kind_b2_q != WALK_IDLE) begin
      default_action_b3_q <= default_action_b2_q;
    end
    if (read_b2_q) begin
      key_b3_q <= key_b2_q;
    end
    if (kind_b3_q != WALK_IDLE) begin
      default_action_b4_q <= default_action_b3_q;
    end
  end

  ilx_acl_prio_sel #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET)
  ) u_prio (
      .match_i (match_b4_q),
      .prio_i  (prio_b4_q),
      .winner_o(winner_b4)
  );

  // One-hot winner: OR the selected lanes.
  always_comb begin
    win_action_b4   = '0;
    win_rule_num_b4 = '0;
    for (int b = 0; b < int'(RULES_PER_BUCKET); b++) begin
      if (winner_b4[b]) begin
        win_action_b4   = win_action_b4 | action_b4_q[b];
        win_rule_num_b4 = win_rule_num_b4 | rule_num_b4_q[b];
      end
    end
  end

  always_comb begin
    res_b4        = '0;
    res_b4.valid  = (kind_b4_q != WALK_IDLE);
    res_b4.action = default_action_b4_q;
    case (kind_b4_q)
      WALK_BAD_TABLE: begin
        res_b4.action        = '0;
        res_b4.bad_acl_table = 1'b1;
      end
      WALK_ECC: res_b4.acl_ecc = 1'b1;
      WALK_LEAF: begin
        if (uncorr_b4_q) begin
          // no partial answer from a bucket with an unreadable rule
          res_b4.acl_ecc = 1'b1;
        end else if (|winner_b4) begin
          res_b4.action   = win_action_b4;
          res_b4.rule_num = win_rule_num_b4;
          res_b4.hit      = 1'b1;
        end
      end
      default:  ;  // empty node or root: default action, no hit
    endcase
    if (kind_b4_q == WALK_IDLE) begin
      res_b4.action = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q <= '0;
    end else begin
      res_q <= res_b4;
    end
  end

  assign res_o = res_q;

endmodule
