// Assertions for ilx_regs: stream handshakes, completion merge grants, APB
// response rules, ECC log bounds, filters and sources; uncorrectable command
// beats are never decoded (the tlast store: ilx_cmd_intake_chk).
`ifndef SYNTHESIS
module ilx_regs_chk
  import ilx_pkg::*;
(
    input logic                        clk,
    input logic                        rst_ni,
    input logic                        init_done_i,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pready_o,
    input logic                        pslverr_o,
    input logic                        cmd_tready_o,
    input logic                        cmd_beat_valid,
    input logic                        cmd_beat_ready,
    input logic                        cmd_beat_tlast,
    input logic                        cmd_beat_uncorr,
    input logic                        cpl_tvalid_o,
    input logic                        cpl_tready_i,
    input logic           [AXIS_W-1:0] cpl_tdata_o,
    input logic                        cpl_tlast_o,
    input logic                        route_valid,
    input logic                        route_ready,
    input ilx_route_cmd_t              route_cmd,
    input logic                        acl_valid,
    input logic                        acl_ready,
    input ilx_acl_cmd_t                acl_cmd,
    input logic                        route_push_valid,
    input logic                        route_push_ready,
    input ilx_route_cmd_t              route_push_cmd,
    input logic                        acl_push_valid,
    input logic                        acl_push_ready,
    input ilx_acl_cmd_t                acl_push_cmd,
    input logic           [       2:0] cpl_src_valid,
    input logic           [       2:0] cpl_src_ready,
    input ilx_cpl_t                    framer_cpl,
    input logic                        cpl_push_valid,
    input logic                        cpl_push_ready,
    input logic           [       4:0] ecc_ce_count,
    input logic                        ecc_ce_head_valid,
    input logic                        ecc_ce_head_uncorr,
    input logic           [       4:0] ecc_ue_count,
    input logic                        ecc_ue_head_valid,
    input logic                        ecc_ue_head_uncorr,
    input logic                        ecc_ce_push,
    input logic                        ecc_ce_filter_hit,
    input logic                        ecc_ue_push,
    input logic                        ecc_ue_filter_hit,
    input ilx_ecc_evt_t                log_evt           [NUM_ECC_SRC+2]
);
  localparam int unsigned CPL_PAD_LSB = $bits(ilx_cpl_t) + 1;  // above the ecc bit

  default clocking @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  // Commands are refused until init is done.
  a_cmd_ready_after_init :
  assert property (!init_done_i |-> !cmd_tready_o);

  // Completion stream: valid holds with stable data until taken; one beat each.
  a_cpl_hold :
  assert property (cpl_tvalid_o && !cpl_tready_i |=> cpl_tvalid_o && $stable(cpl_tdata_o));
  a_cpl_tlast :
  assert property (cpl_tvalid_o |-> cpl_tlast_o);
  a_cpl_pad_zero :
  assert property (cpl_tvalid_o |-> cpl_tdata_o[AXIS_W-1:CPL_PAD_LSB] == '0);

  // Dispatch ports hold a command until the engine takes it.
  a_route_hold :
  assert property (route_valid && !route_ready |=> route_valid && $stable(route_cmd));
  a_acl_hold :
  assert property (acl_valid && !acl_ready |=> acl_valid && $stable(acl_cmd));
  a_route_opcode :
  assert property (route_valid |-> route_cmd.opcode inside {OP_ROUTE_INSERT, OP_ROUTE_DELETE,
                                                             OP_ROUTE_FLUSH, OP_ROUTE_RECLAIM});
  a_acl_opcode :
  assert property (acl_valid |-> acl_cmd.opcode inside {OP_ACL_ALLOC, OP_ACL_FREE,
                                                         OP_ACL_WRITE_NODE, OP_ACL_WRITE_RULE,
                                                         OP_ACL_FLIP, OP_ACL_REBUILD,
                                                         OP_ACL_CLAIM});

  // Framer: one class per beat, and a waiting push holds its command.
  a_one_class :
  assert property (!(route_push_valid && acl_push_valid));
  a_route_push_hold :
  assert property (route_push_valid && !route_push_ready |=> route_push_valid && $stable(
      route_push_cmd
  ));
  a_acl_push_hold :
  assert property (acl_push_valid && !acl_push_ready |=> acl_push_valid && $stable(acl_push_cmd));
  a_framer_cpl_hold :
  assert property (cpl_src_valid[2] && !cpl_src_ready[2] |=> cpl_src_valid[2] && $stable(
      framer_cpl
  ));
  a_framer_cpl_status :
  assert property (cpl_src_valid[2] |-> framer_cpl.status inside {ST_BAD_COMMAND, ST_ECC_ERROR});

  // Uncorrectable command beats: from such a beat to the packet's tlast
  // nothing reaches the class queues, and the packet completes ECC_ERROR with
  // its last beat.
  logic cmd_beat_take;
  logic bad_packet_q;  // an uncorrectable beat was taken, tlast not yet
  assign cmd_beat_take = cmd_beat_valid && cmd_beat_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) bad_packet_q <= 1'b0;
    else if (cmd_beat_take) bad_packet_q <= !cmd_beat_tlast && (bad_packet_q || cmd_beat_uncorr);
  end

  a_uncorr_beat_not_decoded :
  assert property (cmd_beat_valid && cmd_beat_uncorr |-> !route_push_valid && !acl_push_valid);
  a_uncorr_packet_not_decoded :
  assert property (bad_packet_q |-> !route_push_valid && !acl_push_valid);
  a_uncorr_packet_completes :
  assert property (cmd_beat_take && cmd_beat_tlast && (cmd_beat_uncorr || bad_packet_q) |=>
                   cpl_src_valid[2] && framer_cpl.status == ST_ECC_ERROR);

  // Merge: at most one source taken per cycle, only a valid one, only when
  // the completion FIFO has room; a request always produces a push.
  a_merge_onehot :
  assert property ($onehot0(cpl_src_ready));
  a_merge_ready_valid :
  assert property ((cpl_src_ready & ~cpl_src_valid) == '0);
  a_merge_ready_room :
  assert property (|cpl_src_ready |-> cpl_push_ready);
  a_merge_progress :
  assert property (|cpl_src_valid && cpl_push_ready |-> |cpl_src_ready);
  a_merge_push :
  assert property (cpl_push_valid == |cpl_src_valid);

  // APB: zero wait states; an error only in an access phase.
  a_pready :
  assert property (pready_o);
  a_pslverr_access :
  assert property (pslverr_o |-> psel_i && penable_i);

  // ECC logs: occupancy, head, kind of record held; a record is logged in at
  // most one log per cycle, and never when its filter holds its word.
  a_ecc_ce_count :
  assert property (ecc_ce_count <= 5'd16);
  a_ecc_ue_count :
  assert property (ecc_ue_count <= 5'd16);
  a_ecc_ce_head :
  assert property (ecc_ce_head_valid == (ecc_ce_count != '0));
  a_ecc_ue_head :
  assert property (ecc_ue_head_valid == (ecc_ue_count != '0));
  a_ecc_ce_kind :
  assert property (ecc_ce_head_valid |-> !ecc_ce_head_uncorr);
  a_ecc_ue_kind :
  assert property (ecc_ue_head_valid |-> ecc_ue_head_uncorr);
  a_ecc_one_log :
  assert property (!(ecc_ce_push && ecc_ue_push));
  a_ecc_ce_filtered :
  assert property (ecc_ce_filter_hit |-> !ecc_ce_push);
  a_ecc_ue_filtered :
  assert property (ecc_ue_filter_hit |-> !ecc_ue_push);

  // The log keeps neither RAM id nor table per record waiting: source i is RAM
  // id i, and only the route RAMs (VRF, node, result) name a table.
  for (genvar i = 0; i < NUM_ECC_SRC + 2; i++) begin : g_src
    a_ecc_src_ram_id :
    assert property (log_evt[i].valid |-> log_evt[i].ram_id == 6'(i));
    if (i >= NUM_LPM_ECC) begin : g_no_ctx
      a_ecc_src_no_ctx :
      assert property (log_evt[i].valid |-> !log_evt[i].ctx_valid);
    end
  end
endmodule

bind ilx_regs ilx_regs_chk u_ilx_regs_chk (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_i),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .cmd_tready_o      (cmd_tready_o),
    .cmd_beat_valid    (cmd_beat_valid),
    .cmd_beat_ready    (cmd_beat_ready),
    .cmd_beat_tlast    (cmd_beat_tlast),
    .cmd_beat_uncorr   (cmd_beat_uncorr),
    .cpl_tvalid_o      (cpl_tvalid_o),
    .cpl_tready_i      (cpl_tready_i),
    .cpl_tdata_o       (cpl_tdata_o),
    .cpl_tlast_o       (cpl_tlast_o),
    .route_valid       (regs_upd_cmd_valid_o),
    .route_ready       (upd_regs_cmd_ready_i),
    .route_cmd         (regs_upd_cmd_o),
    .acl_valid         (regs_commit_cmd_valid_o),
    .acl_ready         (commit_regs_cmd_ready_i),
    .acl_cmd           (regs_commit_cmd_o),
    .route_push_valid  (route_push_valid),
    .route_push_ready  (route_push_ready),
    .route_push_cmd    (route_push_cmd),
    .acl_push_valid    (acl_push_valid),
    .acl_push_ready    (acl_push_ready),
    .acl_push_cmd      (acl_push_cmd),
    .cpl_src_valid     ({cpl_src_valid[2], cpl_src_valid[1], cpl_src_valid[0]}),
    .cpl_src_ready     ({cpl_src_ready[2], cpl_src_ready[1], cpl_src_ready[0]}),
    .framer_cpl        (cpl_src[2]),
    .cpl_push_valid    (cpl_push_valid),
    .cpl_push_ready    (cpl_push_ready),
    .ecc_ce_count      (ecc_count[0]),
    .ecc_ce_head_valid (ecc_head[0].valid),
    .ecc_ce_head_uncorr(ecc_head[0].uncorr),
    .ecc_ue_count      (ecc_count[1]),
    .ecc_ue_head_valid (ecc_head[1].valid),
    .ecc_ue_head_uncorr(ecc_head[1].uncorr),
    .ecc_ce_push       (u_ecc_log.g_log[0].push),
    .ecc_ce_filter_hit (u_ecc_log.g_log[0].filter_hit),
    .ecc_ue_push       (u_ecc_log.g_log[1].push),
    .ecc_ue_filter_hit (u_ecc_log.g_log[1].filter_hit),
    .log_evt           (log_evt)
);
`endif
