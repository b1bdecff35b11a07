// Route engine probe: the read of a command's path through the lookup pipe, and
// the capture of what it returns (VRF entry, node addresses, the last node read
// and the deepest node that keeps content without the path child).
module ilx_lpm_upd_probe
  import ilx_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    // request: held from req_i until probe_ready_i
    input logic req_i,
    input logic [VRF_W-1:0] vrf_i,
    input logic af_i,
    input logic [PREFIX_W-1:0] prefix_i,  // masked to the command's length
    input logic [LEVEL_W-1:0] level_i,  // L, the node that holds the prefix
    input logic [LEVEL_W-1:0] last_level_i,  // deepest level to read
    input logic wait_i,  // responses are captured while set
    output logic probe_valid_o,
    input logic probe_ready_i,
    output ilx_probe_req_t probe_o,
    // correctable words on the path need nothing: the pipe returns them corrected
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_probe_rsp_t probe_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic done_o,  // last level returned
    // captured path
    output ilx_vrf_entry_t vrf_entry_o,
    output logic vrf_uncorr_o,
    output logic node_uncorr_o,
    output logic [LEVEL_W-1:0] last_level_o,
    output ilx_node_t last_node_o,
    output logic keep_valid_o,
    output logic [LEVEL_W-1:0] keep_level_o,
    output ilx_node_t keep_node_o,
    output logic [NODE_PTR_W-1:0] addr_o[LEVELS]
);

  ilx_vrf_entry_t probe_vrf_q;
  logic probe_vrf_uncorr_q;
  logic probe_node_uncorr_q;
  logic [LEVEL_W-1:0] probe_last_level_q;
  ilx_node_t probe_last_node_q;
  logic probe_keep_valid_q;
  logic [LEVEL_W-1:0] probe_keep_level_q;
  ilx_node_t probe_keep_node_q;
  logic [NODE_PTR_W-1:0] probe_addr_q[LEVELS];

  assign probe_valid_o = req_i;
  always_comb begin
    probe_o            = '0;
    probe_o.vrf        = vrf_i;
    probe_o.af         = af_i;
    probe_o.prefix     = prefix_i;
    probe_o.last_level = last_level_i;
  end

  logic probe_capture;
  logic probe_node_keeps;
  logic [STRIDE-1:0] probe_chunk;
  assign probe_capture = wait_i && probe_rsp_i.valid;
  assign done_o = wait_i && probe_rsp_i.valid && probe_rsp_i.last;
  assign probe_chunk = prefix_chunk(prefix_i, probe_rsp_i.level);
  // The node keeps content when the path child is taken away.
  assign probe_node_keeps = (probe_rsp_i.node.int_bitmap != '0) ||
      ((probe_rsp_i.node.ext_bitmap & ~(EXT_BM_W'(1) << probe_chunk)) != '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_vrf_uncorr_q  <= 1'b0;
      probe_node_uncorr_q <= 1'b0;
      probe_keep_valid_q  <= 1'b0;
    end else if (probe_valid_o && probe_ready_i) begin
      probe_vrf_uncorr_q  <= 1'b0;
      probe_node_uncorr_q <= 1'b0;
      probe_keep_valid_q  <= 1'b0;
    end else if (probe_capture) begin
      if (probe_rsp_i.is_vrf) begin
        probe_vrf_uncorr_q <= probe_rsp_i.ecc_uncorr;
      end else begin
        probe_node_uncorr_q <= probe_rsp_i.ecc_uncorr;
        if (!probe_rsp_i.ecc_uncorr && (probe_rsp_i.level < level_i) && probe_node_keeps) begin
          probe_keep_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_capture) begin
      if (probe_rsp_i.is_vrf) begin
        probe_vrf_q <= probe_rsp_i.vrf_entry;
      end else begin
        probe_addr_q[probe_rsp_i.level] <= probe_rsp_i.addr;
        probe_last_node_q               <= probe_rsp_i.node;
        probe_last_level_q              <= probe_rsp_i.level;
        if (!probe_rsp_i.ecc_uncorr && (probe_rsp_i.level < level_i) && probe_node_keeps) begin
          probe_keep_node_q  <= probe_rsp_i.node;
          probe_keep_level_q <= probe_rsp_i.level;
        end
      end
    end
  end

  assign vrf_entry_o   = probe_vrf_q;
  assign vrf_uncorr_o  = probe_vrf_uncorr_q;
  assign node_uncorr_o = probe_node_uncorr_q;
  assign last_level_o  = probe_last_level_q;
  assign last_node_o   = probe_last_node_q;
  assign keep_valid_o  = probe_keep_valid_q;
  assign keep_level_o  = probe_keep_level_q;
  assign keep_node_o   = probe_keep_node_q;
  assign addr_o        = probe_addr_q;

endmodule
