// Route update engine: check, probe, plan, allocate, copy-on-write build,
// visible write under the epoch grant, collapse, scratch deletes, flush walk.
module ilx_lpm_upd
  import ilx_pkg::*;
#(
    parameter int unsigned VRF_COUNT    = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                init_done_i,
    // route commands and completions (ilx_regs)
    input  logic                regs_upd_cmd_valid_i,
    output logic                upd_regs_cmd_ready_o,
    input  ilx_route_cmd_t      regs_upd_cmd_i,
    output logic                upd_regs_cpl_valid_o,
    input  logic                regs_upd_cpl_ready_i,
    output ilx_cpl_t            upd_regs_cpl_o,
    // probe (ilx_key in, ilx_lpm_pipe out)
    output logic                upd_key_probe_valid_o,
    input  logic                key_upd_probe_ready_i,
    output ilx_probe_req_t      upd_key_probe_o,
    input  ilx_probe_rsp_t      lpm_upd_probe_rsp_i,
    // bank update ports (ilx_lpm_pipe)
    output ilx_vrf_upd_req_t    upd_lpm_vrf_req_o,
    input  logic                lpm_upd_vrf_ack_i,
    input  ilx_vrf_upd_rsp_t    lpm_upd_vrf_rsp_i,
    output ilx_node_upd_req_t   upd_lpm_node_req_o    [LEVELS],
    input  logic                lpm_upd_node_ack_i    [LEVELS],
    input  ilx_node_upd_rsp_t   lpm_upd_node_rsp_i    [LEVELS],
    output ilx_result_upd_req_t upd_lpm_result_req_o,
    input  logic                lpm_upd_result_ack_i,
    input  ilx_result_upd_rsp_t lpm_upd_result_rsp_i,
    // allocator ports for pools 0..11 (ilx_alloc)
    output logic                upd_alloc_req_valid_o [NUM_LPM_POOLS],
    input  logic                alloc_upd_req_ready_i [NUM_LPM_POOLS],
    output ilx_alloc_req_t      upd_alloc_req_o       [NUM_LPM_POOLS],
    input  logic                alloc_upd_rsp_valid_i [NUM_LPM_POOLS],
    input  ilx_alloc_rsp_t      alloc_upd_rsp_i       [NUM_LPM_POOLS],
    // deferred free of superseded blocks
    output logic                upd_alloc_dfl_valid_o,
    input  logic                alloc_upd_dfl_ready_i,
    output ilx_dfl_entry_t      upd_alloc_dfl_o,
    input  logic [5:0]          alloc_upd_dfl_space_i,
    // visible-write grant and epoch (ilx_commit)
    output logic                upd_commit_vis_req_o,
    input  logic                commit_upd_vis_gnt_i,
    input  logic [EPOCH_W-1:0]  commit_upd_epoch_i,
    input  logic                key_upd_older_inflight_i,
    // status
    output logic                upd_busy_o,
    output logic [31:0]         upd_regs_lost_words_o
);
  assign upd_regs_cmd_ready_o = 1'b0;
  assign upd_regs_cpl_valid_o = 1'b0;
  assign upd_regs_cpl_o = '0;
  assign upd_key_probe_valid_o = 1'b0;
  assign upd_key_probe_o = '0;
  assign upd_lpm_vrf_req_o = '0;
  assign upd_lpm_result_req_o = '0;
  assign upd_alloc_dfl_valid_o = 1'b0;
  assign upd_alloc_dfl_o = '0;
  assign upd_commit_vis_req_o = 1'b0;
  assign upd_busy_o = 1'b0;
  assign upd_regs_lost_words_o = '0;
  for (genvar k = 0; k < LEVELS; k++) begin : g_node
    assign upd_lpm_node_req_o[k] = '0;
  end
  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_pool
    assign upd_alloc_req_valid_o[p] = 1'b0;
    assign upd_alloc_req_o[p] = '0;
  end
endmodule
