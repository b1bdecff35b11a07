// Route lookup pipe: VRF table, 11 tree-bitmap node stages of three cycles,
// result read; bank update ports served in update slots; probe return bus.
module ilx_lpm_pipe
  import ilx_pkg::*;
  import ilx_lpm_pkg::*;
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
    input  ilx_node_upd_req_t   upd_lpm_node_req_i    [     LEVELS],
    output logic                lpm_upd_node_ack_o    [     LEVELS],
    output ilx_node_upd_rsp_t   lpm_upd_node_rsp_o    [     LEVELS],
    input  ilx_result_upd_req_t upd_lpm_result_req_i,
    output logic                lpm_upd_result_ack_o,
    output ilx_result_upd_rsp_t lpm_upd_result_rsp_o,
    // a visible write was performed this cycle (ilx_commit)
    output logic                lpm_commit_vis_done_o,
    // VRF table swept after reset
    output logic                lpm_init_done_o,
    output ilx_ecc_evt_t        lpm_regs_ecc_o        [NUM_LPM_ECC]
);
  // Build ranges of the specification (VRF, node and result pointer widths).
  if (VRF_COUNT < 64 || VRF_COUNT > (1 << VRF_W)) begin : g_bad_vrf_count
    $error("VRF_COUNT %0d outside 64..%0d", VRF_COUNT, 1 << VRF_W);
  end
  // Node banks are shares of NODE_DEPTH in quarters, each a whole number of superblocks.
  if (NODE_DEPTH < MIN_NODE_DEPTH || NODE_DEPTH > MAX_NODE_DEPTH ||
      NODE_DEPTH % (4 * SUPERBLOCK) != 0) begin : g_bad_node_depth
    $error(
        "NODE_DEPTH %0d outside %0d..%0d or not a multiple of %0d",
        NODE_DEPTH,
        MIN_NODE_DEPTH,
        MAX_NODE_DEPTH,
        4 * SUPERBLOCK
    );
  end
  if (RESULT_DEPTH < 64 || RESULT_DEPTH > (1 << RESULT_PTR_W)) begin : g_bad_result_depth
    $error("RESULT_DEPTH %0d outside 64..%0d", RESULT_DEPTH, 1 << RESULT_PTR_W);
  end

  // walk_chain[k]: state in node bank k's access cycle; [LEVELS] at the result bank.
  ilx_lpm_walk_t  walk_chain       [LEVELS+1];
  ilx_route_ctx_t ctx_chain        [LEVELS+1];  // each slot's route table, with the walk
  ilx_probe_rsp_t vrf_probe_rsp;
  ilx_probe_rsp_t node_probe_rsp   [  LEVELS];
  logic           vrf_vis_done;
  logic           node_vis_done    [  LEVELS];
  // Bank reads for keys and probes: read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic           vrf_lookup_rd;
  logic           node_lookup_rd   [  LEVELS];
  logic           result_lookup_rd;
  // verilator lint_on UNUSEDSIGNAL

  ilx_lpm_vrf_stage #(
      .VRF_COUNT(VRF_COUNT)
  ) u_vrf (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .slot_i     (key_pipe_slot_i),
      .walk_o     (walk_chain[0]),
      .ctx_o      (ctx_chain[0]),
      .upd_req_i  (upd_lpm_vrf_req_i),
      .upd_ack_o  (lpm_upd_vrf_ack_o),
      .upd_rsp_o  (lpm_upd_vrf_rsp_o),
      .vis_done_o (vrf_vis_done),
      .probe_rsp_o(vrf_probe_rsp),
      .ecc_evt_o  (lpm_regs_ecc_o[0]),
      .init_done_o(lpm_init_done_o),
      .lookup_rd_o(vrf_lookup_rd)
  );

  for (genvar k = 0; k < LEVELS; k++) begin : g_node
    ilx_lpm_node_stage #(
        .LEVEL     (k),
        .BANK_DEPTH(node_bank_depth(NODE_DEPTH, k))
    ) u_node (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .walk_i     (walk_chain[k]),
        .ctx_i      (ctx_chain[k]),
        .walk_o     (walk_chain[k+1]),
        .ctx_o      (ctx_chain[k+1]),
        .upd_req_i  (upd_lpm_node_req_i[k]),
        .upd_ack_o  (lpm_upd_node_ack_o[k]),
        .upd_rsp_o  (lpm_upd_node_rsp_o[k]),
        .vis_done_o (node_vis_done[k]),
        .probe_rsp_o(node_probe_rsp[k]),
        .ecc_evt_o  (lpm_regs_ecc_o[1+k]),
        .lookup_rd_o(node_lookup_rd[k])
    );
  end

  ilx_lpm_result_stage #(
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_result (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .walk_i        (walk_chain[LEVELS]),
      .ctx_i         (ctx_chain[LEVELS]),
      .res_o         (lpm_top_res_o),
      .retire_valid_o(lpm_key_retire_valid_o),
      .retire_tag_o  (lpm_key_retire_tag_o),
      .upd_req_i     (upd_lpm_result_req_i),
      .upd_ack_o     (lpm_upd_result_ack_o),
      .upd_rsp_o     (lpm_upd_result_rsp_o),
      .ecc_evt_o     (lpm_regs_ecc_o[NUM_LPM_ECC-1]),
      .lookup_rd_o   (result_lookup_rd)
  );

  // One probe is in flight, so at most one stage returns per cycle: AND-OR.
  always_comb begin
    lpm_upd_probe_rsp_o = vrf_probe_rsp.valid ? vrf_probe_rsp : '0;
    for (int k = 0; k < LEVELS; k++) begin
      lpm_upd_probe_rsp_o = lpm_upd_probe_rsp_o |
          (node_probe_rsp[k].valid ? node_probe_rsp[k] : '0);
    end
  end

  // One visible write is granted at a time.
  always_comb begin
    lpm_commit_vis_done_o = vrf_vis_done;
    for (int k = 0; k < LEVELS; k++) lpm_commit_vis_done_o |= node_vis_done[k];
  end

endmodule
