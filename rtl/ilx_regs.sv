// APB4 registers, command framing and dispatch by class, completion merge,
// ECC error log, counters and interrupt.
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
    input  logic                    clk,
    input  logic                    rst_ni,
    input  logic                    init_done_i,
    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [11:0]             paddr_i,
    input  logic [31:0]             pwdata_i,
    input  logic [3:0]              pstrb_i,
    input  logic [2:0]              pprot_i,
    output logic [31:0]             prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,
    // command and completion streams
    input  logic                    cmd_tvalid_i,
    output logic                    cmd_tready_o,
    input  logic [AXIS_W-1:0]       cmd_tdata_i,
    input  logic                    cmd_tlast_i,
    output logic                    cpl_tvalid_o,
    input  logic                    cpl_tready_i,
    output logic [AXIS_W-1:0]       cpl_tdata_o,
    output logic                    cpl_tlast_o,
    // dispatch
    output logic                    regs_upd_cmd_valid_o,
    input  logic                    upd_regs_cmd_ready_i,
    output ilx_route_cmd_t          regs_upd_cmd_o,
    output logic                    regs_commit_cmd_valid_o,
    input  logic                    commit_regs_cmd_ready_i,
    output ilx_acl_cmd_t            regs_commit_cmd_o,
    // completions
    input  logic                    upd_regs_cpl_valid_i,
    output logic                    regs_upd_cpl_ready_o,
    input  ilx_cpl_t                upd_regs_cpl_i,
    input  logic                    commit_regs_cpl_valid_i,
    output logic                    regs_commit_cpl_ready_o,
    input  ilx_cpl_t                commit_regs_cpl_i,
    // control and status
    output logic [SLOT_RATIO_W-1:0] regs_commit_slot_ratio_o,
    input  logic [EPOCH_W-1:0]      commit_regs_epoch_i,
    input  logic                    upd_regs_busy_i,
    input  logic                    commit_regs_busy_i,
    input  logic [FREE_WORDS_W-1:0] alloc_regs_free_words_i [NUM_POOLS],
    input  logic [31:0]             upd_regs_lost_words_i,
    input  logic                    key_regs_accept_i,
    input  logic                    top_regs_result_i,
    input  ilx_ecc_evt_t            top_regs_ecc_i          [NUM_ECC_SRC]
);
  assign prdata_o = '0;
  assign pready_o = 1'b1;
  assign pslverr_o = 1'b0;
  assign irq_o = 1'b0;
  assign cmd_tready_o = 1'b0;
  assign cpl_tvalid_o = 1'b0;
  assign cpl_tdata_o = '0;
  assign cpl_tlast_o = 1'b0;
  assign regs_upd_cmd_valid_o = 1'b0;
  assign regs_upd_cmd_o = '0;
  assign regs_commit_cmd_valid_o = 1'b0;
  assign regs_commit_cmd_o = '0;
  assign regs_upd_cpl_ready_o = 1'b0;
  assign regs_commit_cpl_ready_o = 1'b0;
  assign regs_commit_slot_ratio_o = SLOT_RATIO_W'(SLOT_RATIO_RESET);
endmodule
