// Assertions for ilx_lpm_pipe: update-port handshakes and read timing, visible
// write report, probe return order, result and retire timing, bank exclusivity.
`ifndef SYNTHESIS
// disable iff samples the asynchronous reset: assertion-only use
// verilator lint_off SYNCASYNCNET
module ilx_lpm_pipe_chk
  import ilx_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the checker looks at valid, kind and handshake fields only
    input logic                clk,
    input logic                rst_ni,
    input ilx_slot_t           key_pipe_slot_i,
    input ilx_lpm_res_t        lpm_top_res_o,
    input logic                lpm_key_retire_valid_o,
    input logic                lpm_key_retire_tag_o,
    input ilx_probe_rsp_t      lpm_upd_probe_rsp_o,
    input ilx_vrf_upd_req_t    upd_lpm_vrf_req_i,
    input logic                lpm_upd_vrf_ack_o,
    input ilx_vrf_upd_rsp_t    lpm_upd_vrf_rsp_o,
    input ilx_node_upd_req_t   upd_lpm_node_req_i    [     LEVELS],
    input logic                lpm_upd_node_ack_o    [     LEVELS],
    input ilx_node_upd_rsp_t   lpm_upd_node_rsp_o    [     LEVELS],
    input ilx_result_upd_req_t upd_lpm_result_req_i,
    input logic                lpm_upd_result_ack_o,
    input ilx_result_upd_rsp_t lpm_upd_result_rsp_o,
    input logic                lpm_commit_vis_done_o,
    input logic                lpm_init_done_o,
    input ilx_ecc_evt_t        lpm_regs_ecc_o        [NUM_LPM_ECC],
    input logic                vrf_lookup_rd,
    input logic                node_lookup_rd        [     LEVELS],
    input logic                result_lookup_rd
    // verilator lint_on UNUSEDSIGNAL
);
  localparam int unsigned RETIRE_LAT = PIPE_LAT - 2;  // result-read cycle
  localparam int unsigned VRF_TO_NODE0 = 2;  // probe return gaps
  localparam int unsigned NODE_TO_NODE = NODE_STAGE_CYCLES;
  localparam int unsigned NUM_BANKS = LEVELS + 2;  // VRF, nodes, result
  localparam int unsigned REQ_W = $bits(ilx_node_upd_req_t);  // widest request

  // Slot history: bit i is the slot i + 1 cycles ago.
  logic [PIPE_LAT-1:0] key_hist_q;
  logic [PIPE_LAT-1:0] key_tag_hist_q;
  logic [         1:0] probe_hist_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      key_hist_q     <= '0;
      key_tag_hist_q <= '0;
      probe_hist_q   <= '0;
    end else begin
      key_hist_q     <= {key_hist_q[PIPE_LAT-2:0], key_pipe_slot_i.kind == SLOT_KEY};
      key_tag_hist_q <= {key_tag_hist_q[PIPE_LAT-2:0], key_pipe_slot_i.epoch[0]};
      probe_hist_q   <= {probe_hist_q[0], key_pipe_slot_i.kind == SLOT_PROBE};
    end
  end

  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_ni)
      key_pipe_slot_i.kind inside {SLOT_EMPTY, SLOT_KEY, SLOT_PROBE});

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_ni)
      lpm_top_res_o.valid == key_hist_q[PIPE_LAT-1]);

  a_retire_timing :
  assert property (@(posedge clk) disable iff (!rst_ni)
      lpm_key_retire_valid_o == key_hist_q[RETIRE_LAT-1]);

  a_retire_tag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      lpm_key_retire_valid_o |-> lpm_key_retire_tag_o == key_tag_hist_q[RETIRE_LAT-1]);

  a_no_key_in_init :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !lpm_init_done_o |-> key_pipe_slot_i.kind == SLOT_EMPTY);

  // Every route-table RAM names the table of its read.
  for (genvar s = 0; s < NUM_LPM_ECC; s++) begin : g_ecc_ctx
    a_ecc_ctx_valid :
    assert property (@(posedge clk) disable iff (!rst_ni)
        lpm_regs_ecc_o[s].valid |-> lpm_regs_ecc_o[s].ctx_valid);
  end

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_ni) lpm_init_done_o |=> lpm_init_done_o);

  // ---------------------------------------------------------------------------
  // Update ports, flattened: 0 VRF, 1 + k node k, LEVELS + 1 result.
  // ---------------------------------------------------------------------------
  // Packed per-port views (Verilator's $stable needs packed operands).
  logic [NUM_BANKS-1:0]                 port_valid;
  logic [NUM_BANKS-1:0]                 port_write;
  logic [NUM_BANKS-1:0]                 port_visible;
  logic [NUM_BANKS-1:0][     REQ_W-1:0] port_req;  // whole request, zero-extended
  logic [NUM_BANKS-1:0]                 port_ack;
  logic [NUM_BANKS-1:0]                 port_rsp;
  logic [NUM_BANKS-1:0]                 port_lookup;
  logic [NUM_BANKS-1:0][UPD_RD_LAT-1:0] rd_hist_q;
  logic                                 vis_expect;

  always_comb begin
    port_valid[0] = upd_lpm_vrf_req_i.valid;
    port_write[0] = upd_lpm_vrf_req_i.write;
    port_visible[0] = upd_lpm_vrf_req_i.visible;
    port_req[0] = REQ_W'(upd_lpm_vrf_req_i);
    port_ack[0] = lpm_upd_vrf_ack_o;
    port_rsp[0] = lpm_upd_vrf_rsp_o.valid;
    port_lookup[0] = vrf_lookup_rd;
    for (int k = 0; k < LEVELS; k++) begin
      port_valid[1+k] = upd_lpm_node_req_i[k].valid;
      port_write[1+k] = upd_lpm_node_req_i[k].write;
      port_visible[1+k] = upd_lpm_node_req_i[k].visible;
      port_req[1+k] = REQ_W'(upd_lpm_node_req_i[k]);
      port_ack[1+k] = lpm_upd_node_ack_o[k];
      port_rsp[1+k] = lpm_upd_node_rsp_o[k].valid;
      port_lookup[1+k] = node_lookup_rd[k];
    end
    port_valid[LEVELS+1] = upd_lpm_result_req_i.valid;
    port_write[LEVELS+1] = upd_lpm_result_req_i.write;
    port_visible[LEVELS+1] = 1'b0;  // result words are never a visible write
    port_req[LEVELS+1] = REQ_W'(upd_lpm_result_req_i);
    port_ack[LEVELS+1] = lpm_upd_result_ack_o;
    port_rsp[LEVELS+1] = lpm_upd_result_rsp_o.valid;
    port_lookup[LEVELS+1] = result_lookup_rd;
    vis_expect = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      vis_expect |= port_ack[b] & port_write[b] & port_visible[b];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hist_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_hist_q[b] <= {rd_hist_q[b][UPD_RD_LAT-2:0], port_ack[b] & ~port_write[b]};
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_ni)
        port_valid[b] && !port_ack[b] |=> port_valid[b] && $stable(
        port_req[b]
    ));

    a_ack_valid :
    assert property (@(posedge clk) disable iff (!rst_ni) port_ack[b] |-> port_valid[b]);

    // One bank access per cycle: a lookup read or one update access.
    a_bank_exclusive :
    assert property (@(posedge clk) disable iff (!rst_ni) !(port_lookup[b] && port_ack[b]));

    // Exactly one response per read ack, UPD_RD_LAT later.
    a_rsp_timing :
    assert property (@(posedge clk) disable iff (!rst_ni)
        port_rsp[b] == rd_hist_q[b][UPD_RD_LAT-1]);
  end

  a_vis_done :
  assert property (@(posedge clk) disable iff (!rst_ni) lpm_commit_vis_done_o == vis_expect);

  // ---------------------------------------------------------------------------
  // Probe returns: VRF entry two cycles after the slot, then levels in order at
  // fixed gaps, exactly one last.
  // ---------------------------------------------------------------------------
  logic               probe_walking_q;
  logic [LEVEL_W-1:0] probe_next_level_q;
  logic [        1:0] probe_gap_q;  // cycles since the last return
  logic               probe_rsp_due;

  assign probe_rsp_due = probe_walking_q &&
      (probe_gap_q == 2'((probe_next_level_q == '0) ? VRF_TO_NODE0 : NODE_TO_NODE));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_walking_q    <= 1'b0;
      probe_next_level_q <= '0;
      probe_gap_q        <= '0;
    end else if (lpm_upd_probe_rsp_o.valid) begin
      probe_walking_q    <= ~lpm_upd_probe_rsp_o.last;
      probe_next_level_q <= lpm_upd_probe_rsp_o.is_vrf ? '0 : lpm_upd_probe_rsp_o.level + 1'b1;
      probe_gap_q        <= 2'd1;
    end else if (probe_walking_q && probe_gap_q != 2'd3) begin
      probe_gap_q <= probe_gap_q + 2'd1;
    end
  end

  a_probe_vrf_timing :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (lpm_upd_probe_rsp_o.valid && lpm_upd_probe_rsp_o.is_vrf) == probe_hist_q[1]);

  a_probe_vrf_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      lpm_upd_probe_rsp_o.valid && lpm_upd_probe_rsp_o.is_vrf |-> !probe_walking_q);

  a_probe_node_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      lpm_upd_probe_rsp_o.valid && !lpm_upd_probe_rsp_o.is_vrf |->
      probe_rsp_due && lpm_upd_probe_rsp_o.level == probe_next_level_q);

  a_probe_node_on_time :
  assert property (@(posedge clk) disable iff (!rst_ni)
      probe_rsp_due |-> lpm_upd_probe_rsp_o.valid && !lpm_upd_probe_rsp_o.is_vrf);

  a_probe_last_level :
  assert property (@(posedge clk) disable iff (!rst_ni)
      lpm_upd_probe_rsp_o.valid && !lpm_upd_probe_rsp_o.is_vrf &&
      (lpm_upd_probe_rsp_o.level == LEVEL_W'(LEVELS - 1) || lpm_upd_probe_rsp_o.ecc_uncorr) |->
      lpm_upd_probe_rsp_o.last);

endmodule

bind ilx_lpm_pipe ilx_lpm_pipe_chk u_lpm_pipe_chk (.*);
`endif
