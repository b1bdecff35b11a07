// VRF table stage: read {vrf, af} (cycle 1), correct and drive the root
// pointer to node bank 0 (cycle 2); update port and the empty sweep after reset.
module ilx_lpm_vrf_stage
  import ilx_pkg::*;
  import ilx_lpm_pkg::*;
#(
    parameter int unsigned VRF_COUNT = DEF_VRF_COUNT
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  ilx_slot_t        slot_i,       // access cycle
    output ilx_lpm_walk_t    walk_o,       // cycle 2: node bank 0 access cycle
    output ilx_route_ctx_t   ctx_o,        // the slot's route table, with walk_o
    input  ilx_vrf_upd_req_t upd_req_i,
    output logic             upd_ack_o,
    output ilx_vrf_upd_rsp_t upd_rsp_o,
    output logic             vis_done_o,
    output ilx_probe_rsp_t   probe_rsp_o,  // cycle 2
    output ilx_ecc_evt_t     ecc_evt_o,
    output logic             init_done_o,
    output logic             lookup_rd_o
);
  localparam int unsigned DEPTH = 2 * VRF_COUNT;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CHECK_W = secded_check_w(VRF_DATA_W);
  localparam int unsigned CODE_W = VRF_DATA_W + CHECK_W;

  // ---------------------------------------------------------------------------
  // Access cycle: lookup read, else the sweep, else the update port.
  // ---------------------------------------------------------------------------
  logic               bad_vrf_c0;
  logic               lookup_c0;
  logic               sweep_go_c0;
  logic               upd_go_c0;
  logic [     AW-1:0] bank_addr_c0;
  logic               sweeping_q;
  logic [     AW-1:0] sweep_idx_q;
  logic [ CODE_W-1:0] bank_code_c1;
  logic [CHECK_W-1:0] bank_syndrome_c1;

  assign bad_vrf_c0  = {1'b0, slot_i.key.vrf} >= (VRF_W + 1)'(VRF_COUNT);
  assign lookup_c0   = (slot_i.kind != SLOT_EMPTY) && !bad_vrf_c0;
  assign sweep_go_c0 = sweeping_q & ~lookup_c0;
  assign upd_go_c0   = upd_req_i.valid & ~sweeping_q & ~lookup_c0;
  assign upd_ack_o   = upd_go_c0;
  assign vis_done_o  = upd_go_c0 & upd_req_i.write & upd_req_i.visible;
  assign lookup_rd_o = lookup_c0;
  assign init_done_o = ~sweeping_q;

  always_comb begin
    if (lookup_c0) bank_addr_c0 = {slot_i.key.vrf[AW-2:0], slot_i.key.af};
    else if (sweeping_q) bank_addr_c0 = sweep_idx_q;
    else bank_addr_c0 = upd_req_i.addr[AW-1:0];
  end

  ilx_ram_sp_ecc #(
      .DEPTH (DEPTH),
      .DATA_W(VRF_DATA_W)
  ) u_bank (
      .clk        (clk),
      .ce_i       (lookup_c0 | sweep_go_c0 | upd_go_c0),
      .we_i       (sweep_go_c0 | (upd_go_c0 & upd_req_i.write)),
      .addr_i     (bank_addr_c0),
      .wdata_i    (sweep_go_c0 ? VRF_DATA_W'(0) : upd_req_i.data),
      .rcode_o    (bank_code_c1),
      .rsyndrome_o(bank_syndrome_c1)
  );

  // Sweep: one empty entry per cycle the bank is free; keys wait for init.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q  <= 1'b1;
      sweep_idx_q <= '0;
    end else if (sweep_go_c0) begin
      sweep_idx_q <= sweep_idx_q + AW'(1);
      if (sweep_idx_q == AW'(DEPTH - 1)) sweeping_q <= 1'b0;
    end
  end

  ilx_lpm_walk_t walk_c0;
  always_comb begin
    walk_c0 = '0;
    walk_c0.kind = slot_i.kind;
    walk_c0.epoch = slot_i.epoch;
    walk_c0.tag = slot_i.key.tag;
    walk_c0.af = slot_i.key.af;
    walk_c0.last_level = slot_i.last_level;
    walk_c0.prefix = slot_i.key.dst[ADDR_W-1-:PREFIX_W];
    walk_c0.bad_vrf = (slot_i.kind != SLOT_EMPTY) && bad_vrf_c0;
  end

  ilx_route_ctx_t ctx_c0;
  assign ctx_c0.vrf = slot_i.key.vrf;
  assign ctx_c0.af  = slot_i.key.af;

  ilx_lpm_walk_t           walk_q1;
  ilx_route_ctx_t          ctx_q1;
  logic                    lookup_q1;
  logic                    upd_rd_q1;
  logic           [AW-1:0] addr_q1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q1   <= '0;
      ctx_q1    <= '0;
      lookup_q1 <= 1'b0;
      upd_rd_q1 <= 1'b0;
      addr_q1   <= '0;
    end else begin
      walk_q1   <= walk_c0;
      ctx_q1    <= ctx_c0;
      lookup_q1 <= lookup_c0;
      upd_rd_q1 <= upd_go_c0 & ~upd_req_i.write;
      if (lookup_c0 || upd_go_c0) addr_q1 <= bank_addr_c0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 1: read data and syndrome.
  // ---------------------------------------------------------------------------
  ilx_lpm_walk_t                walk_q2;
  ilx_route_ctx_t               ctx_q2;
  logic                         lookup_q2;
  logic                         upd_rd_q2;
  logic           [     AW-1:0] addr_q2;
  logic           [ CODE_W-1:0] code_q2;
  logic           [CHECK_W-1:0] syndrome_q2;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q2   <= '0;
      ctx_q2    <= '0;
      lookup_q2 <= 1'b0;
      upd_rd_q2 <= 1'b0;
      addr_q2   <= '0;
    end else begin
      walk_q2   <= walk_q1;
      ctx_q2    <= ctx_q1;
      lookup_q2 <= lookup_q1;
      upd_rd_q2 <= upd_rd_q1;
      if (lookup_q1 || upd_rd_q1) addr_q2 <= addr_q1;
    end
  end

  // Read data needs no reset: it is used only under lookup_q2 or upd_rd_q2.
  always_ff @(posedge clk) begin
    if (lookup_q1 || upd_rd_q1) begin
      code_q2     <= bank_code_c1;
      syndrome_q2 <= bank_syndrome_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 2: correct; root pointer and default route.
  // ---------------------------------------------------------------------------
  logic           [VRF_DATA_W-1:0] entry_data_c2;
  ilx_vrf_entry_t                  entry_c2;
  logic                            corr_c2;
  logic                            uncorr_c2;
  logic                            entry_ok_c2;

  ilx_secded_cor #(
      .DATA_W(VRF_DATA_W)
  ) u_cor (
      .code_i    (code_q2),
      .syndrome_i(syndrome_q2),
      .data_o    (entry_data_c2),
      .corr_o    (corr_c2),
      .uncorr_o  (uncorr_c2)
  );
  assign entry_c2 = ilx_vrf_entry_t'(entry_data_c2);
  assign entry_ok_c2 = lookup_q2 & ~uncorr_c2;

  always_comb begin
    walk_o = walk_q2;
    walk_o.active = entry_ok_c2 & entry_c2.root_valid;
    walk_o.node_addr = NODE_PTR_W'(entry_c2.root_ptr);
    walk_o.default_valid = entry_ok_c2 & entry_c2.default_valid;
    walk_o.default_nh = entry_c2.default_nh;
    walk_o.ecc_err = lookup_q2 & uncorr_c2;
  end
  assign ctx_o = ctx_q2;

  // A probe always returns its VRF entry; a bad VRF returns an empty one.
  always_comb begin
    probe_rsp_o = '0;
    probe_rsp_o.valid = (walk_q2.kind == SLOT_PROBE);
    probe_rsp_o.is_vrf = 1'b1;
    probe_rsp_o.vrf_entry = lookup_q2 ? entry_c2 : '0;
    probe_rsp_o.ecc_corr = lookup_q2 & corr_c2;
    probe_rsp_o.ecc_uncorr = lookup_q2 & uncorr_c2;
    probe_rsp_o.last = ~(entry_ok_c2 & entry_c2.root_valid);
  end

  always_comb begin
    upd_rsp_o = '0;
    upd_rsp_o.valid = upd_rd_q2;
    upd_rsp_o.data = entry_c2;
    upd_rsp_o.ecc_corr = upd_rd_q2 & corr_c2;  // flags known when no read
    upd_rsp_o.ecc_uncorr = upd_rd_q2 & uncorr_c2;
  end

  // The entry's address is its table: {vrf, af}, for lookups and update reads.
  ilx_route_ctx_t ecc_ctx_c2;
  assign ecc_ctx_c2.vrf = VRF_W'(addr_q2[AW-1:1]);
  assign ecc_ctx_c2.af  = addr_q2[0];

  ilx_ecc_evt_reg #(
      .RAM_ID(RAM_ID_VRF)
  ) u_ecc_evt (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .read_i    (lookup_q2 | upd_rd_q2),
      .corr_i    (corr_c2),
      .uncorr_i  (uncorr_c2),
      .addr_i    (ECC_ADDR_W'(addr_q2)),
      .syndrome_i(SYNDROME_W'(syndrome_q2)),
      .ctx_i     (ecc_ctx_c2),
      .evt_o     (ecc_evt_o)
  );

endmodule
