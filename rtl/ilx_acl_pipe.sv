// ACL lookup pipe: table roots, six cut-node stages, bucket read across the
// rule banks, parallel comparators, priority select, delay line to the merge.
// Cut levels take 3 cycles each (read, correct, extract); the result is ready
// 25 cycles after the slot and waits in the delay line for PIPE_LAT.
module ilx_acl_pipe
  import ilx_pkg::*;
  import ilx_acl_pipe_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned CUT_DEPTH        = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS        = DEF_RULE_ROWS,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES
) (
    input logic clk,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input ilx_slot_t key_pipe_slot_i,  // entry epoch and probe level: not ACL inputs
    // verilator lint_on UNUSEDSIGNAL
    // result, PIPE_LAT cycles after the slot
    output ilx_acl_res_t acl_top_res_o,
    // write ports (ilx_commit): acked in an update slot; a cut write is
    // performed then, a rule write in the next cycle
    input ilx_cut_upd_req_t commit_acl_cut_req_i[CUT_LEVELS],
    output logic acl_commit_cut_ack_o[CUT_LEVELS],
    input ilx_rule_upd_req_t commit_acl_rule_req_i[RULES_PER_BUCKET],
    output logic acl_commit_rule_ack_o[RULES_PER_BUCKET],
    input ilx_root_wr_t commit_acl_root_wr_i,
    output ilx_ecc_evt_t acl_regs_ecc_o[NUM_ACL_ECC]
);
  // Result register of the bucket stage is valid ACL_RESULT_CYCLE after the
  // slot; the delay line makes up the rest of PIPE_LAT.
  localparam int unsigned DELAY_STAGES = PIPE_LAT - ACL_RESULT_CYCLE;

  if (PIPE_LAT < ACL_RESULT_CYCLE + 1) begin : g_lat_check
    $error("ACL pipe is longer than PIPE_LAT");
  end
  if (RULES_PER_BUCKET != 4 && RULES_PER_BUCKET != 8) begin : g_rpb_check
    $error("RULES_PER_BUCKET must be 4 or 8");
  end
  if (ACL_TABLES > (1 << ACL_TABLE_W)) begin : g_tables_check
    $error("ACL_TABLES exceeds the key's acl_table field");
  end

  // ---------------------------------------------------------------------------
  // Slot register and root read
  // ---------------------------------------------------------------------------
  logic                             key_valid_q1;
  logic          [ ACL_TABLE_W-1:0] table_q1;
  ilx_acl_key_t                     key_q1;
  ilx_acl_root_t                    roots_q       [      ACL_TABLES];
  ilx_acl_root_t                    root_q1;
  logic                             table_ok_q1;
  ilx_acl_walk_t                    walk_root;
  ilx_acl_walk_e                    kind_q2;
  ilx_acl_walk_t                    walk_q2;
  ilx_acl_walk_t                    walk_level    [    CUT_LEVELS+1];
  ilx_acl_key_t                     key_level     [    CUT_LEVELS+1];
  ilx_acl_res_t                     bucket_res;
  logic          [DELAY_STAGES-1:0] delay_valid_q;
  ilx_acl_res_t                     delay_q       [    DELAY_STAGES];
  ilx_ecc_evt_t                     cut_ecc       [      CUT_LEVELS];
  ilx_ecc_evt_t                     rule_ecc      [RULES_PER_BUCKET];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q1 <= 1'b0;
    end else begin
      key_valid_q1 <= (key_pipe_slot_i.kind == SLOT_KEY);
    end
  end

  always_ff @(posedge clk) begin
    if (key_pipe_slot_i.kind == SLOT_KEY) begin
      table_q1 <= key_pipe_slot_i.key.acl_table;
      key_q1   <= acl_key_of(key_pipe_slot_i.key);
    end
  end

  // Roots are flops; a flip is performed in the cycle it is valid.
  for (genvar t = 0; t < ACL_TABLES; t++) begin : g_root
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        roots_q[t] <= '0;
      end else if (commit_acl_root_wr_i.valid && (32'(commit_acl_root_wr_i.table_id) == t)) begin
        roots_q[t] <= commit_acl_root_wr_i.root;
      end
    end
  end

  always_comb begin
    table_ok_q1 = 32'(table_q1) < ACL_TABLES;
    root_q1 = '0;
    for (int t = 0; t < int'(ACL_TABLES); t++) begin
      if (32'(table_q1) == t) root_q1 = roots_q[t];
    end
  end

  always_comb begin
    walk_root.kind           = WALK_IDLE;
    walk_root.row            = root_q1.row;
    walk_root.default_action = root_q1.default_action;
    if (key_valid_q1) begin
      if (!table_ok_q1 || !root_q1.valid) begin
        walk_root.kind = WALK_BAD_TABLE;
      end else begin
        case (root_q1.kind)
          ACL_KIND_CUT: walk_root.kind = WALK_CUT;
          ACL_KIND_LEAF: begin
            walk_root.kind = WALK_LEAF;
            walk_root.row  = CUT_PTR_W'(root_q1.row[RULE_ROW_W-1:0]);
          end
          default:      walk_root.kind = WALK_MISS;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q2 <= WALK_IDLE;
    end else begin
      kind_q2 <= walk_root.kind;
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid_q1) begin
      walk_q2      <= walk_root;
      key_level[0] <= key_q1;
    end
  end

  always_comb begin
    walk_level[0]      = walk_q2;
    walk_level[0].kind = kind_q2;
  end

  // ---------------------------------------------------------------------------
  // Cut levels
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < CUT_LEVELS; l++) begin : g_cut
    ilx_acl_cut_stage #(
        .LEVEL    (l),
        .CUT_DEPTH(CUT_DEPTH)
    ) u_stage (
        .clk                 (clk),
        .rst_ni              (rst_ni),
        .walk_c1_i           (walk_level[l]),
        .key_c1_i            (key_level[l]),
        .walk_o              (walk_level[l+1]),
        .key_o               (key_level[l+1]),
        .commit_acl_cut_req_i(commit_acl_cut_req_i[l]),
        .acl_commit_cut_ack_o(acl_commit_cut_ack_o[l]),
        .ecc_evt_o           (cut_ecc[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Bucket, comparators, priority select
  // ---------------------------------------------------------------------------
  ilx_acl_bucket #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .RULE_ROWS       (RULE_ROWS)
  ) u_bucket (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .walk_b0_i            (walk_level[CUT_LEVELS]),
      .key_b0_i             (key_level[CUT_LEVELS]),
      .res_o                (bucket_res),
      .commit_acl_rule_req_i(commit_acl_rule_req_i),
      .acl_commit_rule_ack_o(acl_commit_rule_ack_o),
      .ecc_evt_o            (rule_ecc)
  );

  // ---------------------------------------------------------------------------
  // Delay line to the merge at PIPE_LAT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DELAY_STAGES-2:0], bucket_res.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_res.valid) delay_q[0] <= bucket_res;
  end
  for (genvar d = 1; d < DELAY_STAGES; d++) begin : g_delay
    always_ff @(posedge clk) begin
      if (delay_valid_q[d-1]) delay_q[d] <= delay_q[d-1];
    end
  end

  always_comb begin
    acl_top_res_o       = delay_q[DELAY_STAGES-1];
    acl_top_res_o.valid = delay_valid_q[DELAY_STAGES-1];
  end

  // ---------------------------------------------------------------------------
  // ECC events: cut banks 0..5, then rule banks
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < CUT_LEVELS; l++) begin : g_ecc_cut
    assign acl_regs_ecc_o[l] = cut_ecc[l];
  end
  for (genvar b = 0; b < MAX_RULE_BANKS; b++) begin : g_ecc_rule
    if (b < RULES_PER_BUCKET) begin : g_used
      assign acl_regs_ecc_o[CUT_LEVELS+b] = rule_ecc[b];
    end else begin : g_unused
      assign acl_regs_ecc_o[CUT_LEVELS+b] = '0;
    end
  end

endmodule
