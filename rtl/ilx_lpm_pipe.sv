// Route lookup pipe: VRF table, 11 tree-bitmap node stages of three cycles,
// result read; bank update ports served in update slots; probe return bus.
module ilx_lpm_pipe
  import ilx_pkg::*;
#(
    parameter int unsigned VRF_COUNT    = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  ilx_slot_t           key_pipe_slot_i,
    // result, PIPE_LAT cycles after the slot
    output ilx_lpm_res_t        lpm_top_res_o,
    // retire at the result read
    output logic                lpm_key_retire_valid_o,
    output logic                lpm_key_retire_tag_o,
    // probe return
    output ilx_probe_rsp_t      lpm_upd_probe_rsp_o,
    // update ports (ilx_lpm_upd)
    input  ilx_vrf_upd_req_t    upd_lpm_vrf_req_i,
    output logic                lpm_upd_vrf_ack_o,
    output ilx_vrf_upd_rsp_t    lpm_upd_vrf_rsp_o,
    input  ilx_node_upd_req_t   upd_lpm_node_req_i  [LEVELS],
    output logic                lpm_upd_node_ack_o  [LEVELS],
    output ilx_node_upd_rsp_t   lpm_upd_node_rsp_o  [LEVELS],
    input  ilx_result_upd_req_t upd_lpm_result_req_i,
    output logic                lpm_upd_result_ack_o,
    output ilx_result_upd_rsp_t lpm_upd_result_rsp_o,
    // a visible write was performed this cycle (ilx_commit)
    output logic                lpm_commit_vis_done_o,
    // VRF table swept after reset
    output logic                lpm_init_done_o,
    output ilx_ecc_evt_t        lpm_regs_ecc_o      [NUM_LPM_ECC]
);
  assign lpm_top_res_o = '0;
  assign lpm_key_retire_valid_o = 1'b0;
  assign lpm_key_retire_tag_o = 1'b0;
  assign lpm_upd_probe_rsp_o = '0;
  assign lpm_upd_vrf_ack_o = 1'b0;
  assign lpm_upd_vrf_rsp_o = '0;
  assign lpm_upd_result_ack_o = 1'b0;
  assign lpm_upd_result_rsp_o = '0;
  assign lpm_commit_vis_done_o = 1'b0;
  assign lpm_init_done_o = 1'b0;
  for (genvar k = 0; k < LEVELS; k++) begin : g_node
    assign lpm_upd_node_ack_o[k] = 1'b0;
    assign lpm_upd_node_rsp_o[k] = '0;
  end
  for (genvar i = 0; i < NUM_LPM_ECC; i++) begin : g_ecc
    assign lpm_regs_ecc_o[i] = '0;
  end
endmodule
