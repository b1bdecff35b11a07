// ACL lookup pipe: table roots, six cut-node stages, bucket read across the
// rule banks, parallel comparators, priority select, delay line to the merge.
module ilx_acl_pipe
  import ilx_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned CUT_DEPTH        = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS        = DEF_RULE_ROWS,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  ilx_slot_t         key_pipe_slot_i,
    // result, PIPE_LAT cycles after the slot
    output ilx_acl_res_t      acl_top_res_o,
    // write ports (ilx_commit): performed in an update slot, acked then
    input  ilx_cut_upd_req_t  commit_acl_cut_req_i  [CUT_LEVELS],
    output logic              acl_commit_cut_ack_o  [CUT_LEVELS],
    input  ilx_rule_upd_req_t commit_acl_rule_req_i [RULES_PER_BUCKET],
    output logic              acl_commit_rule_ack_o [RULES_PER_BUCKET],
    input  ilx_root_wr_t      commit_acl_root_wr_i,
    output ilx_ecc_evt_t      acl_regs_ecc_o        [NUM_ACL_ECC]
);
  assign acl_top_res_o = '0;
  for (genvar l = 0; l < CUT_LEVELS; l++) begin : g_cut
    assign acl_commit_cut_ack_o[l] = 1'b0;
  end
  for (genvar b = 0; b < RULES_PER_BUCKET; b++) begin : g_rule
    assign acl_commit_rule_ack_o[b] = 1'b0;
  end
  for (genvar i = 0; i < NUM_ACL_ECC; i++) begin : g_ecc
    assign acl_regs_ecc_o[i] = '0;
  end
endmodule
