// Assertions for ilx_lpm_upd: port hold rules, one command at a time, visible
// writes only under the grant (V1, V2), push after the epoch moved (R1), every
// block a command allocates either freed or made reachable, a same-next-hop
// replace that writes and takes nothing, scratch never rewritten while a key
// older than its move-out is in flight, reclaim sequence.
`ifndef SYNTHESIS
module ilx_lpm_upd_chk
  import ilx_pkg::*;
#(
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input logic                              clk,
    input logic                              rst_ni,
    input logic                              regs_upd_cmd_valid_i,
    input logic                              upd_regs_cmd_ready_o,
    input ilx_route_cmd_t                    regs_upd_cmd_i,
    input logic                              upd_regs_cpl_valid_o,
    input logic                              regs_upd_cpl_ready_i,
    input ilx_cpl_t                          upd_regs_cpl_o,
    input logic                              upd_key_probe_valid_o,
    input logic                              key_upd_probe_ready_i,
    input ilx_probe_req_t                    upd_key_probe_o,
    // only valid and last are looked at in the response structs
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_probe_rsp_t                    lpm_upd_probe_rsp_i,
    input ilx_vrf_upd_req_t                  upd_lpm_vrf_req_o,
    input logic                              lpm_upd_vrf_ack_i,
    input ilx_node_upd_req_t                 upd_lpm_node_req_o      [       LEVELS],
    input logic                              lpm_upd_node_ack_i      [       LEVELS],
    input ilx_node_upd_rsp_t                 lpm_upd_node_rsp_i      [       LEVELS],
    input ilx_result_upd_req_t               upd_lpm_result_req_o,
    input logic                              lpm_upd_result_ack_i,
    input ilx_result_upd_rsp_t               lpm_upd_result_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              upd_alloc_req_valid_o   [NUM_LPM_POOLS],
    input logic                              alloc_upd_req_ready_i   [NUM_LPM_POOLS],
    input ilx_alloc_req_t                    upd_alloc_req_o         [NUM_LPM_POOLS],
    input logic                              alloc_upd_rsp_valid_i   [NUM_LPM_POOLS],
    input ilx_alloc_rsp_t                    alloc_upd_rsp_i         [NUM_LPM_POOLS],
    input logic                              upd_alloc_dfl_valid_o,
    input logic                              alloc_upd_dfl_ready_i,
    input ilx_dfl_entry_t                    upd_alloc_dfl_o,
    input logic                              upd_commit_vis_req_o,
    input logic                              commit_upd_vis_gnt_i,
    input logic                [EPOCH_W-1:0] commit_upd_epoch_i,
    input logic                              upd_busy_o,
    input logic                [        5:0] alloc_upd_dfl_space_i,
    input logic                              upd_alloc_rebuild_o,
    input logic                              alloc_upd_rebuild_busy_i,
    input logic                              alloc_upd_route_idle_i,
    input logic                              key_upd_older_inflight_i,
    // internal: scratch marks, walk
    input logic                              scratch_mark_valid,
    input logic                [        3:0] scratch_mark_pool,
    input logic                [EPOCH_W-1:0] scratch_mark_epoch,
    input logic                [       11:0] scratch_busy,
    input logic                              walk_busy,
    input logic                              walk_vrf_valid,
    input logic                              ctrl_vrf_valid,
    // internal: the command side of the allocator ports
    input logic                              ctrl_alloc_ready        [NUM_LPM_POOLS],
    input ilx_alloc_req_t                    ctrl_alloc_req          [NUM_LPM_POOLS],
    input logic                              ctrl_rsp_valid          [NUM_LPM_POOLS],
    input logic                              ctrl_busy,
    input logic                              copy_res_busy,
    input logic                              copy_node_busy          [       LEVELS]
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // Requests are held, unchanged, until taken
  // ---------------------------------------------------------------------------
  a_cmd_hold :
  assert property (regs_upd_cmd_valid_i && !upd_regs_cmd_ready_o |=>
                   regs_upd_cmd_valid_i && $stable(
      regs_upd_cmd_i
  ));
  a_cpl_hold :
  assert property (upd_regs_cpl_valid_o && !regs_upd_cpl_ready_i |=>
                   upd_regs_cpl_valid_o && $stable(
      upd_regs_cpl_o
  ));
  a_probe_hold :
  assert property (upd_key_probe_valid_o && !key_upd_probe_ready_i |=>
                   upd_key_probe_valid_o && $stable(
      upd_key_probe_o
  ));
  a_vrf_hold :
  assert property (upd_lpm_vrf_req_o.valid && !lpm_upd_vrf_ack_i |=> $stable(upd_lpm_vrf_req_o));
  a_result_hold :
  assert property (upd_lpm_result_req_o.valid && !lpm_upd_result_ack_i |=> $stable(
      upd_lpm_result_req_o
  ));
  a_dfl_hold :
  assert property (upd_alloc_dfl_valid_o && !alloc_upd_dfl_ready_i |=>
                   upd_alloc_dfl_valid_o && $stable(
      upd_alloc_dfl_o
  ));

  // Hold checks inside generate loops keep their own last value: $past and
  // $stable of a per-iteration signal are not reliable in Verilator 5.052.
  for (genvar k = 0; k < LEVELS; k++) begin : g_node
    ilx_node_upd_req_t node_req;
    ilx_node_upd_req_t node_req_q;
    logic              node_wait_q;
    assign node_req = upd_lpm_node_req_o[k];
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        node_wait_q <= 1'b0;
        node_req_q  <= '0;
      end else begin
        node_wait_q <= node_req.valid && !lpm_upd_node_ack_i[k];
        node_req_q  <= node_req;
      end
    end
    a_node_hold :
    assert property (node_wait_q |-> node_req == node_req_q);
    // Visible node writes only under the grant.
    a_node_vis_gnt :
    assert property (upd_lpm_node_req_o[k].valid && upd_lpm_node_req_o[k].visible |->
                     commit_upd_vis_gnt_i && upd_commit_vis_req_o &&
                     upd_lpm_node_req_o[k].write);
    // Neighbour rule: a read returns UPD_RD_LAT cycles after its ack.
    logic [UPD_RD_LAT-1:0] node_rd_q;
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) node_rd_q <= '0;
      else
        node_rd_q <= {
          node_rd_q[UPD_RD_LAT-2:0], lpm_upd_node_ack_i[k] && node_req.valid && !node_req.write
        };
    end
    m_node_rsp :
    assert property (node_rd_q[UPD_RD_LAT-1] |-> lpm_upd_node_rsp_i[k].valid);
  end

  a_vrf_vis_gnt :
  assert property (upd_lpm_vrf_req_o.valid && upd_lpm_vrf_req_o.write |->
                   upd_lpm_vrf_req_o.visible && commit_upd_vis_gnt_i && upd_commit_vis_req_o);
  // VRF reads are the reclaim walk's, never beside a visible write request.
  a_vrf_read :
  assert property (upd_lpm_vrf_req_o.valid && !upd_lpm_vrf_req_o.write |->
                   !upd_lpm_vrf_req_o.visible && !upd_commit_vis_req_o && ctrl_busy);
  a_vrf_one_source :
  assert property (!(walk_vrf_valid && ctrl_vrf_valid));
  m_result_rsp :
  assert property (lpm_upd_result_ack_i && upd_lpm_result_req_o.valid &&
                   !upd_lpm_result_req_o.write |-> ##UPD_RD_LAT lpm_upd_result_rsp_i.valid);

  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_pool
    logic           outstanding_q;
    ilx_alloc_req_t alloc_req;
    ilx_alloc_req_t alloc_req_q;
    logic           alloc_wait_q;
    assign alloc_req = upd_alloc_req_o[p];
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_wait_q <= 1'b0;
        alloc_req_q  <= '0;
      end else begin
        alloc_wait_q <= upd_alloc_req_valid_o[p] && !alloc_upd_req_ready_i[p];
        alloc_req_q  <= alloc_req;
      end
    end
    a_alloc_hold :
    assert property (alloc_wait_q |-> upd_alloc_req_valid_o[p] && alloc_req == alloc_req_q);
    // One request per pool until its response.
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) outstanding_q <= 1'b0;
      else if (upd_alloc_req_valid_o[p] && alloc_upd_req_ready_i[p]) outstanding_q <= 1'b1;
      else if (alloc_upd_rsp_valid_i[p]) outstanding_q <= 1'b0;
    end
    a_alloc_one :
    assert property (outstanding_q |-> !upd_alloc_req_valid_o[p]);
    m_alloc_rsp_expected :
    assert property (alloc_upd_rsp_valid_i[p] |-> outstanding_q ||
                     (upd_alloc_req_valid_o[p] && alloc_upd_req_ready_i[p]));
  end

  // ---------------------------------------------------------------------------
  // One command at a time; one probe in flight
  // ---------------------------------------------------------------------------
  logic cmd_open_q;
  logic probe_open_q;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q   <= 1'b0;
      probe_open_q <= 1'b0;
    end else begin
      if (regs_upd_cmd_valid_i && upd_regs_cmd_ready_o) cmd_open_q <= 1'b1;
      else if (upd_regs_cpl_valid_o && regs_upd_cpl_ready_i) cmd_open_q <= 1'b0;
      if (upd_key_probe_valid_o && key_upd_probe_ready_i) probe_open_q <= 1'b1;
      else if (lpm_upd_probe_rsp_i.valid && lpm_upd_probe_rsp_i.last) probe_open_q <= 1'b0;
    end
  end
  a_one_cmd :
  assert property (upd_regs_cmd_ready_o |-> !cmd_open_q);
  a_cpl_has_cmd :
  assert property (upd_regs_cpl_valid_o |-> cmd_open_q);
  a_one_probe :
  assert property (probe_open_q |-> !upd_key_probe_valid_o);
  a_busy :
  assert property (ctrl_busy |-> upd_busy_o);

  // ---------------------------------------------------------------------------
  // Visible write: V1 (every copy written first), push after the epoch moved
  // ---------------------------------------------------------------------------
  logic               vis_acked_q;
  logic               vis_moved_q;
  logic               vis_seen_q;
  logic [EPOCH_W-1:0] vis_epoch_q;
  logic               vis_ack;
  logic               copies_busy;

  // Only the visible write: the reclaim walk's VRF reads share the port.
  always_comb begin
    vis_ack = upd_lpm_vrf_req_o.valid && upd_lpm_vrf_req_o.visible && lpm_upd_vrf_ack_i;
    copies_busy = copy_res_busy;
    for (int k = 0; k < LEVELS; k++) begin
      vis_ack = vis_ack || (upd_lpm_node_req_o[k].valid && upd_lpm_node_req_o[k].visible &&
                            lpm_upd_node_ack_i[k]);
      copies_busy = copies_busy || copy_node_busy[k];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vis_acked_q <= 1'b0;
      vis_moved_q <= 1'b0;
      vis_seen_q  <= 1'b0;
      vis_epoch_q <= '0;
    end else begin
      if (vis_ack) begin
        vis_acked_q <= 1'b1;
        vis_moved_q <= 1'b0;
        vis_seen_q  <= 1'b1;
        vis_epoch_q <= commit_upd_epoch_i;
      end else if (vis_acked_q && commit_upd_epoch_i != vis_epoch_q) begin
        vis_acked_q <= 1'b0;
        vis_moved_q <= 1'b1;
      end
      if (upd_regs_cpl_valid_o && regs_upd_cpl_ready_i) begin
        vis_moved_q <= 1'b0;
        vis_seen_q  <= 1'b0;
      end
    end
  end

  a_v1_no_copy :
  assert property ($rose(upd_commit_vis_req_o) |-> !copies_busy);
  a_vis_req_drop :
  assert property (vis_acked_q && commit_upd_epoch_i != vis_epoch_q |-> !upd_commit_vis_req_o);
  // Entries carry the epoch right after this command's visible write (the
  // epoch may have moved on since by other units' writes).
  a_push_after_epoch :
  assert property (upd_alloc_dfl_valid_o |-> vis_moved_q &&
                   upd_alloc_dfl_o.epoch == vis_epoch_q + 1'b1);
  // The epoch of a completion that changed the table is the one after its write.
  a_cpl_visible :
  assert property (upd_regs_cpl_valid_o &&
                   upd_regs_cpl_o.opcode inside {OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_ROUTE_FLUSH} &&
                   upd_regs_cpl_o.status == ST_OK |-> vis_seen_q && !vis_acked_q);
  a_cpl_replaced :
  assert property (upd_regs_cpl_valid_o && upd_regs_cpl_o.status == ST_REPLACED |-> !vis_acked_q);

  // REPLACED without a visible write (same next hop): no block taken, no bank
  // write, nothing queued for deferred free. The walk only frees and claims.
  logic cmd_alloc_q;
  logic cmd_write_q;
  logic cmd_push_q;
  logic any_alloc;
  logic any_write;
  always_comb begin
    any_alloc = 1'b0;
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      any_alloc = any_alloc || (upd_alloc_req_valid_o[p] && alloc_upd_req_ready_i[p] &&
                                upd_alloc_req_o[p].op == ALLOC_OP_ALLOC);
    end
    any_write = upd_lpm_result_req_o.valid && upd_lpm_result_req_o.write && lpm_upd_result_ack_i;
    for (int k = 0; k < LEVELS; k++) begin
      any_write = any_write || (upd_lpm_node_req_o[k].valid && upd_lpm_node_req_o[k].write &&
                                lpm_upd_node_ack_i[k]);
    end
  end
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_alloc_q <= 1'b0;
      cmd_write_q <= 1'b0;
      cmd_push_q  <= 1'b0;
    end else if (regs_upd_cmd_valid_i && upd_regs_cmd_ready_o) begin
      cmd_alloc_q <= 1'b0;
      cmd_write_q <= 1'b0;
      cmd_push_q  <= 1'b0;
    end else begin
      cmd_alloc_q <= cmd_alloc_q || any_alloc;
      cmd_write_q <= cmd_write_q || any_write;
      cmd_push_q  <= cmd_push_q || (upd_alloc_dfl_valid_o && alloc_upd_dfl_ready_i);
    end
  end
  a_replace_same_nh :
  assert property (upd_regs_cpl_valid_o && upd_regs_cpl_o.status == ST_REPLACED && !vis_seen_q |->
                   !cmd_alloc_q && !cmd_write_q && !cmd_push_q && !upd_commit_vis_req_o);
  // ECC_ERROR aborts in the plan or the build, before any visible write; the
  // move out of scratch, after it, completes with the delete's status.
  a_cpl_invisible :
  assert property (upd_regs_cpl_valid_o &&
                   upd_regs_cpl_o.status inside {ST_NOT_FOUND, ST_OUT_OF_MEMORY, ST_BAD_LENGTH,
                                                 ST_BAD_VRF, ST_BAD_COMMAND, ST_ECC_ERROR} |->
                   !vis_seen_q);

  // ---------------------------------------------------------------------------
  // Blocks the command allocates are freed again or made reachable
  // ---------------------------------------------------------------------------
  logic [NUM_LPM_POOLS-1:0] op_free_q;
  logic [              4:0] held_q;
  logic [              4:0] held_d;
  always_comb begin
    held_d = held_q;
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      if (ctrl_rsp_valid[p] && alloc_upd_rsp_i[p].status == ALLOC_OK) begin
        if (op_free_q[p]) held_d = held_d - 1'b1;
        else held_d = held_d + 1'b1;
      end
    end
  end
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      op_free_q <= '0;
      held_q    <= '0;
    end else begin
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        if (ctrl_alloc_ready[p]) op_free_q[p] <= (ctrl_alloc_req[p].op == ALLOC_OP_FREE);
      end
      // The visible write makes every block still held reachable.
      held_q <= (vis_acked_q && commit_upd_epoch_i != vis_epoch_q) ? '0 : held_d;
    end
  end
  a_no_block_left :
  assert property (upd_regs_cpl_valid_o |-> held_q == '0);
  a_held_range :
  assert property (held_q <= 5'd12);

  // ---------------------------------------------------------------------------
  // ROUTE_RECLAIM: one rebuild pulse, only once flush walks are done and every
  // superseded block is released; nothing reaches the allocator while it runs.
  // ---------------------------------------------------------------------------
  a_rebuild_pulse :
  assert property (upd_alloc_rebuild_o |=> !upd_alloc_rebuild_o);
  a_rebuild_quiet :
  assert property (upd_alloc_rebuild_o |-> !walk_busy && !alloc_upd_rebuild_busy_i &&
                   alloc_upd_route_idle_i && alloc_upd_dfl_space_i == 6'(LPM_DFL_DEPTH) &&
                   ctrl_busy);
  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_rebuild
    a_rebuild_no_req :
    assert property ((upd_alloc_rebuild_o || alloc_upd_rebuild_busy_i) |->
                     !upd_alloc_req_valid_o[p]);
    a_claim_in_reclaim :
    assert property (upd_alloc_req_valid_o[p] && upd_alloc_req_o[p].op == ALLOC_OP_CLAIM |->
                     walk_busy && ctrl_busy);
  end
  logic reclaim_q;  // from the rebuild pulse to the reclaim's completion
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) reclaim_q <= 1'b0;
    else if (upd_alloc_rebuild_o) reclaim_q <= 1'b1;
    else if (upd_regs_cpl_valid_o && regs_upd_cpl_ready_i) reclaim_q <= 1'b0;
  end
  a_no_vis_in_reclaim :
  assert property (reclaim_q |-> !upd_commit_vis_req_o);
  a_reclaim_cpl :
  assert property (reclaim_q && upd_regs_cpl_valid_o |-> upd_regs_cpl_o.opcode == OP_ROUTE_RECLAIM &&
                   upd_regs_cpl_o.status == ST_OK);

  // ---------------------------------------------------------------------------
  // Scratch reuse: once a scratch block goes out of reach (move-out write, or
  // its retired array superseded), no build writes it while a key older than
  // that epoch may be in flight. Tracked here apart from ilx_lpm_upd_scratch.
  // ---------------------------------------------------------------------------
  logic [NUM_LPM_POOLS-1:0] guard_q;
  logic [      EPOCH_W-1:0] guard_epoch_q[NUM_LPM_POOLS];
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
      for (int p = 0; p < NUM_LPM_POOLS; p++) guard_epoch_q[p] <= '0;
    end else begin
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        if (scratch_mark_valid && scratch_mark_pool == 4'(p)) begin
          guard_q[p]       <= 1'b1;
          guard_epoch_q[p] <= scratch_mark_epoch;
        end else if (commit_upd_epoch_i != guard_epoch_q[p] || !key_upd_older_inflight_i) begin
          guard_q[p] <= 1'b0;
        end
      end
    end
  end
  // The tracking module holds scratch busy as long (formal/upd_scratch.sby).
  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_scratch_busy
    a_scratch_busy :
    assert property (guard_q[p] |-> scratch_busy[p]);
  end
  for (genvar k = 0; k < LEVELS; k++) begin : g_scratch_node
    a_scratch_node_reuse :
    assert property (upd_lpm_node_req_o[k].valid && upd_lpm_node_req_o[k].write &&
                     !upd_lpm_node_req_o[k].visible && lpm_upd_node_ack_i[k] &&
                     upd_lpm_node_req_o[k].addr >= NODE_PTR_W'(scratch_base(
        node_bank_depth(NODE_DEPTH, k)
    )) |-> !guard_q[k]);
    // Every access stays inside the level's bank (banks differ in depth).
    a_node_addr_in_bank :
    assert property (upd_lpm_node_req_o[k].valid |->
                     32'(upd_lpm_node_req_o[k].addr) < node_bank_depth(
        NODE_DEPTH, k
    ));
  end
  a_scratch_result_reuse :
  assert property (upd_lpm_result_req_o.valid && upd_lpm_result_req_o.write &&
                   lpm_upd_result_ack_i &&
                   upd_lpm_result_req_o.addr >= RESULT_PTR_W'(result_scratch_base(
      RESULT_DEPTH
  )) |-> !guard_q[POOL_RESULT]);
endmodule

bind ilx_lpm_upd ilx_lpm_upd_chk #(
    .NODE_DEPTH  (NODE_DEPTH),
    .RESULT_DEPTH(RESULT_DEPTH)
) u_ilx_lpm_upd_chk (
    .clk                     (clk),
    .rst_ni                  (rst_ni),
    .regs_upd_cmd_valid_i    (regs_upd_cmd_valid_i),
    .upd_regs_cmd_ready_o    (upd_regs_cmd_ready_o),
    .regs_upd_cmd_i          (regs_upd_cmd_i),
    .upd_regs_cpl_valid_o    (upd_regs_cpl_valid_o),
    .regs_upd_cpl_ready_i    (regs_upd_cpl_ready_i),
    .upd_regs_cpl_o          (upd_regs_cpl_o),
    .upd_key_probe_valid_o   (upd_key_probe_valid_o),
    .key_upd_probe_ready_i   (key_upd_probe_ready_i),
    .upd_key_probe_o         (upd_key_probe_o),
    .lpm_upd_probe_rsp_i     (lpm_upd_probe_rsp_i),
    .upd_lpm_vrf_req_o       (upd_lpm_vrf_req_o),
    .lpm_upd_vrf_ack_i       (lpm_upd_vrf_ack_i),
    .upd_lpm_node_req_o      (upd_lpm_node_req_o),
    .lpm_upd_node_ack_i      (lpm_upd_node_ack_i),
    .lpm_upd_node_rsp_i      (lpm_upd_node_rsp_i),
    .upd_lpm_result_req_o    (upd_lpm_result_req_o),
    .lpm_upd_result_ack_i    (lpm_upd_result_ack_i),
    .lpm_upd_result_rsp_i    (lpm_upd_result_rsp_i),
    .upd_alloc_req_valid_o   (upd_alloc_req_valid_o),
    .alloc_upd_req_ready_i   (alloc_upd_req_ready_i),
    .upd_alloc_req_o         (upd_alloc_req_o),
    .alloc_upd_rsp_valid_i   (alloc_upd_rsp_valid_i),
    .alloc_upd_rsp_i         (alloc_upd_rsp_i),
    .upd_alloc_dfl_valid_o   (upd_alloc_dfl_valid_o),
    .alloc_upd_dfl_ready_i   (alloc_upd_dfl_ready_i),
    .upd_alloc_dfl_o         (upd_alloc_dfl_o),
    .upd_commit_vis_req_o    (upd_commit_vis_req_o),
    .commit_upd_vis_gnt_i    (commit_upd_vis_gnt_i),
    .commit_upd_epoch_i      (commit_upd_epoch_i),
    .upd_busy_o              (upd_busy_o),
    .alloc_upd_dfl_space_i   (alloc_upd_dfl_space_i),
    .upd_alloc_rebuild_o     (upd_alloc_rebuild_o),
    .alloc_upd_rebuild_busy_i(alloc_upd_rebuild_busy_i),
    .alloc_upd_route_idle_i  (alloc_upd_route_idle_i),
    .key_upd_older_inflight_i(key_upd_older_inflight_i),
    .scratch_mark_valid      (scratch_mark_valid),
    .scratch_mark_pool       (scratch_mark_pool),
    .scratch_mark_epoch      (scratch_mark_epoch),
    .scratch_busy            (scratch_busy),
    .walk_busy               (walk_busy),
    .walk_vrf_valid          (walk_vrf_req.valid),
    .ctrl_vrf_valid          (ctrl_vrf_req.valid),
    .ctrl_alloc_ready        (ctrl_alloc_ready),
    .ctrl_alloc_req          (ctrl_alloc_req),
    .ctrl_rsp_valid          (ctrl_rsp_valid),
    .ctrl_busy               (ctrl_busy),
    .copy_res_busy           (copy_res_busy),
    .copy_node_busy          (copy_node_busy)
);
`endif
