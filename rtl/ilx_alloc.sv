// Buddy allocators, one per bank (pools 0..18), with the deferred-free lists
// that release superseded blocks once no older key is in flight.
module ilx_alloc
  import ilx_pkg::*;
#(
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH,
    parameter int unsigned CUT_DEPTH    = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS    = DEF_RULE_ROWS
) (
    input  logic                    clk,
    input  logic                    rst_ni,
    // per-pool request ports: 0..11 ilx_lpm_upd, 12..18 ilx_commit
    input  logic                    req_valid_i     [NUM_POOLS],
    output logic                    req_ready_o     [NUM_POOLS],
    input  ilx_alloc_req_t          req_i           [NUM_POOLS],
    output logic                    rsp_valid_o     [NUM_POOLS],
    output ilx_alloc_rsp_t          rsp_o           [NUM_POOLS],
    // LPM deferred-free list
    input  logic                    upd_alloc_dfl_valid_i,
    output logic                    alloc_upd_dfl_ready_o,
    input  ilx_dfl_entry_t          upd_alloc_dfl_i,
    output logic [5:0]              alloc_upd_dfl_space_o,
    // ACL deferred free (ACL_FREE): block checked now, released later
    input  logic                    commit_alloc_dfl_valid_i,
    output logic                    alloc_commit_dfl_ready_o,
    input  ilx_dfl_entry_t          commit_alloc_dfl_i,
    output logic                    alloc_commit_dfl_rsp_valid_o,
    output ilx_alloc_status_e       alloc_commit_dfl_rsp_o,
    // reclamation condition
    input  logic [EPOCH_W-1:0]      commit_alloc_epoch_i,
    input  logic                    key_alloc_older_inflight_i,
    // status
    output logic [FREE_WORDS_W-1:0] alloc_regs_free_words_o [NUM_POOLS],
    output logic                    alloc_init_done_o,
    output logic                    alloc_busy_o,
    output ilx_ecc_evt_t            alloc_regs_ecc_o        [NUM_POOLS]
);
  assign alloc_upd_dfl_ready_o = 1'b0;
  assign alloc_upd_dfl_space_o = '0;
  assign alloc_commit_dfl_ready_o = 1'b0;
  assign alloc_commit_dfl_rsp_valid_o = 1'b0;
  assign alloc_commit_dfl_rsp_o = ALLOC_OK;
  assign alloc_init_done_o = 1'b0;
  assign alloc_busy_o = 1'b0;
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    assign req_ready_o[p] = 1'b0;
    assign rsp_valid_o[p] = 1'b0;
    assign rsp_o[p] = '0;
    assign alloc_regs_free_words_o[p] = '0;
    assign alloc_regs_ecc_o[p] = '0;
  end
endmodule
