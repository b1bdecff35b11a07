// Update slots, global epoch and visible-write grant (rule V2); ACL commands in
// order: alloc/free, staged bank writes drained in update slots, root flips.
module ilx_commit
  import ilx_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned ACL_STAGE_DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES
) (
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      init_done_i,
    input  logic [SLOT_RATIO_W-1:0]   regs_commit_slot_ratio_i,
    // slots
    output logic                      commit_key_reserved_o,
    input  logic                      upd_busy_i,
    // epoch and grant
    output logic [EPOCH_W-1:0]        commit_epoch_o,
    input  logic                      key_commit_older_inflight_i,
    input  logic                      upd_commit_vis_req_i,
    output logic                      commit_upd_vis_gnt_o,
    input  logic                      lpm_commit_vis_done_i,
    // ACL commands and completions (ilx_regs)
    input  logic                      regs_commit_cmd_valid_i,
    output logic                      commit_regs_cmd_ready_o,
    input  ilx_acl_cmd_t              regs_commit_cmd_i,
    output logic                      commit_regs_cpl_valid_o,
    input  logic                      regs_commit_cpl_ready_i,
    output ilx_cpl_t                  commit_regs_cpl_o,
    // ACL allocator ports, pools 12..18 (ilx_alloc)
    output logic                      commit_alloc_req_valid_o [NUM_ACL_POOLS],
    input  logic                      alloc_commit_req_ready_i [NUM_ACL_POOLS],
    output ilx_alloc_req_t            commit_alloc_req_o       [NUM_ACL_POOLS],
    input  logic                      alloc_commit_rsp_valid_i [NUM_ACL_POOLS],
    input  ilx_alloc_rsp_t            alloc_commit_rsp_i       [NUM_ACL_POOLS],
    output logic                      commit_alloc_dfl_valid_o,
    input  logic                      alloc_commit_dfl_ready_i,
    output ilx_dfl_entry_t            commit_alloc_dfl_o,
    input  logic                      alloc_commit_dfl_rsp_valid_i,
    input  ilx_alloc_status_e         alloc_commit_dfl_rsp_i,
    // ACL pipe write ports
    output ilx_cut_upd_req_t          commit_acl_cut_req_o     [CUT_LEVELS],
    input  logic                      acl_commit_cut_ack_i     [CUT_LEVELS],
    output ilx_rule_upd_req_t         commit_acl_rule_req_o    [RULES_PER_BUCKET],
    input  logic                      acl_commit_rule_ack_i    [RULES_PER_BUCKET],
    output ilx_root_wr_t              commit_acl_root_wr_o,
    // status
    output logic                      commit_acl_busy_o
);
  assign commit_key_reserved_o = 1'b0;
  assign commit_epoch_o = '0;
  assign commit_upd_vis_gnt_o = 1'b0;
  assign commit_regs_cmd_ready_o = 1'b0;
  assign commit_regs_cpl_valid_o = 1'b0;
  assign commit_regs_cpl_o = '0;
  assign commit_alloc_dfl_valid_o = 1'b0;
  assign commit_alloc_dfl_o = '0;
  assign commit_acl_root_wr_o = '0;
  assign commit_acl_busy_o = 1'b0;
  for (genvar p = 0; p < NUM_ACL_POOLS; p++) begin : g_pool
    assign commit_alloc_req_valid_o[p] = 1'b0;
    assign commit_alloc_req_o[p] = '0;
  end
  for (genvar l = 0; l < CUT_LEVELS; l++) begin : g_cut
    assign commit_acl_cut_req_o[l] = '0;
  end
  for (genvar b = 0; b < RULES_PER_BUCKET; b++) begin : g_rule
    assign commit_acl_rule_req_o[b] = '0;
  end
endmodule
