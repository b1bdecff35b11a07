// Route update engine: check, probe, plan, allocate, copy-on-write build,
// visible write under the epoch grant, collapse, scratch deletes, flush walk,
// ROUTE_RECLAIM. The flush walk runs in the background; later commands take
// the ports first.
module ilx_lpm_upd
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
#(
    parameter int unsigned VRF_COUNT    = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              init_done_i,
    // route commands and completions (ilx_regs)
    input  logic                              regs_upd_cmd_valid_i,
    output logic                              upd_regs_cmd_ready_o,
    input  ilx_route_cmd_t                    regs_upd_cmd_i,
    output logic                              upd_regs_cpl_valid_o,
    input  logic                              regs_upd_cpl_ready_i,
    output ilx_cpl_t                          upd_regs_cpl_o,
    // probe (ilx_key in, ilx_lpm_pipe out)
    output logic                              upd_key_probe_valid_o,
    input  logic                              key_upd_probe_ready_i,
    output ilx_probe_req_t                    upd_key_probe_o,
    input  ilx_probe_rsp_t                    lpm_upd_probe_rsp_i,
    // bank update ports (ilx_lpm_pipe)
    // visible writes; reads by the reclaim walk
    output ilx_vrf_upd_req_t                  upd_lpm_vrf_req_o,
    input  logic                              lpm_upd_vrf_ack_i,
    input  ilx_vrf_upd_rsp_t                  lpm_upd_vrf_rsp_i,
    output ilx_node_upd_req_t                 upd_lpm_node_req_o      [       LEVELS],
    input  logic                              lpm_upd_node_ack_i      [       LEVELS],
    input  ilx_node_upd_rsp_t                 lpm_upd_node_rsp_i      [       LEVELS],
    output ilx_result_upd_req_t               upd_lpm_result_req_o,
    input  logic                              lpm_upd_result_ack_i,
    input  ilx_result_upd_rsp_t               lpm_upd_result_rsp_i,
    // allocator ports for pools 0..11 (ilx_alloc)
    output logic                              upd_alloc_req_valid_o   [NUM_LPM_POOLS],
    input  logic                              alloc_upd_req_ready_i   [NUM_LPM_POOLS],
    output ilx_alloc_req_t                    upd_alloc_req_o         [NUM_LPM_POOLS],
    input  logic                              alloc_upd_rsp_valid_i   [NUM_LPM_POOLS],
    input  ilx_alloc_rsp_t                    alloc_upd_rsp_i         [NUM_LPM_POOLS],
    // deferred free of superseded blocks
    output logic                              upd_alloc_dfl_valid_o,
    input  logic                              alloc_upd_dfl_ready_i,
    output ilx_dfl_entry_t                    upd_alloc_dfl_o,
    input  logic                [        5:0] alloc_upd_dfl_space_i,
    // map rebuild for ROUTE_RECLAIM: busy from the cycle after the pulse
    output logic                              upd_alloc_rebuild_o,
    input  logic                              alloc_upd_rebuild_busy_i,
    input  logic                              alloc_upd_route_idle_i,
    // visible-write grant and epoch (ilx_commit)
    output logic                              upd_commit_vis_req_o,
    input  logic                              commit_upd_vis_gnt_i,
    input  logic                [EPOCH_W-1:0] commit_upd_epoch_i,
    input  logic                              key_upd_older_inflight_i,
    // status
    output logic                              upd_busy_o
);
  // ---------------------------------------------------------------------------
  // Command control (with the planner), copy engines, flush walker
  // ---------------------------------------------------------------------------
  logic                                    ctrl_node_start    [       LEVELS];
  node_job_t                               ctrl_node_job      [       LEVELS];
  logic                [   NODE_PTR_W-1:0] ctrl_node_dst      [       LEVELS];
  ilx_node_t                               ctrl_node_ins      [       LEVELS];
  logic                                    copy_node_busy     [       LEVELS];
  logic                                    copy_node_err      [       LEVELS];
  ilx_node_upd_req_t                       copy_node_req      [       LEVELS];
  logic                                    copy_node_ack      [       LEVELS];
  logic                                    ctrl_res_start;
  res_job_t                                ctrl_res_job;
  logic                [ RESULT_PTR_W-1:0] ctrl_res_dst;
  logic                                    copy_res_busy;
  logic                                    copy_res_err;
  ilx_result_upd_req_t                     ctrl_nh_rd_req;
  logic                                    ctrl_nh_rd_ack;
  ilx_node_upd_req_t                       ctrl_vis_node_req;
  logic                [      LEVEL_W-1:0] ctrl_vis_node_bank;
  logic                                    ctrl_vis_node_ack;
  logic                                    ctrl_alloc_valid   [NUM_LPM_POOLS];
  logic                                    ctrl_alloc_ready   [NUM_LPM_POOLS];
  ilx_alloc_req_t                          ctrl_alloc_req     [NUM_LPM_POOLS];
  logic                                    ctrl_rsp_valid     [NUM_LPM_POOLS];
  logic                                    ctrl_walk_start;
  logic                [   NODE_PTR_W-1:0] ctrl_walk_root;
  logic                                    ctrl_walk_af;
  logic                [      EPOCH_W-1:0] ctrl_walk_epoch;
  logic                                    ctrl_walk_reclaim;
  logic                [        VRF_W-1:0] ctrl_walk_vrf;
  ilx_route_ctx_t                          ctrl_ctx;
  ilx_vrf_upd_req_t                        ctrl_vrf_req;
  logic                                    ctrl_vrf_ack;
  logic                                    scratch_mark_valid;
  logic                [   LPM_POOL_W-1:0] scratch_mark_pool;
  logic                [      EPOCH_W-1:0] scratch_mark_epoch;
  logic                [NUM_LPM_POOLS-1:0] scratch_busy;
  logic                                    ctrl_busy;
  logic                                    walk_busy;
  ilx_node_upd_req_t                       walk_node_req;
  logic                [      LEVEL_W-1:0] walk_node_bank;
  logic                                    walk_node_ack;
  logic                                    walk_free_valid;
  logic                                    walk_free_ready;
  logic                [       POOL_W-1:0] walk_free_pool;
  ilx_alloc_req_t                          walk_free_req;
  logic                                    walk_rsp_valid     [NUM_LPM_POOLS];
  logic                [NUM_LPM_POOLS-1:0] walk_scratch_met;
  logic                [             31:0] walk_words;
  ilx_vrf_upd_req_t                        walk_vrf_req;
  logic                                    walk_vrf_ack;

  ilx_lpm_upd_ctrl #(
      .VRF_COUNT   (VRF_COUNT),
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_ctrl (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done_i),
      .cmd_valid_i         (regs_upd_cmd_valid_i),
      .cmd_ready_o         (upd_regs_cmd_ready_o),
      .cmd_i               (regs_upd_cmd_i),
      .cpl_valid_o         (upd_regs_cpl_valid_o),
      .cpl_ready_i         (regs_upd_cpl_ready_i),
      .cpl_o               (upd_regs_cpl_o),
      .probe_valid_o       (upd_key_probe_valid_o),
      .probe_ready_i       (key_upd_probe_ready_i),
      .probe_o             (upd_key_probe_o),
      .probe_rsp_i         (lpm_upd_probe_rsp_i),
      .node_start_o        (ctrl_node_start),
      .node_job_o          (ctrl_node_job),
      .node_dst_o          (ctrl_node_dst),
      .node_ins_o          (ctrl_node_ins),
      .node_busy_i         (copy_node_busy),
      .node_err_i          (copy_node_err),
      .res_start_o         (ctrl_res_start),
      .res_job_o           (ctrl_res_job),
      .res_dst_o           (ctrl_res_dst),
      .res_busy_i          (copy_res_busy),
      .res_err_i           (copy_res_err),
      .nh_rd_req_o         (ctrl_nh_rd_req),
      .nh_rd_ack_i         (ctrl_nh_rd_ack),
      .nh_rd_rsp_i         (lpm_upd_result_rsp_i),
      .vis_vrf_req_o       (ctrl_vrf_req),
      .vis_vrf_ack_i       (ctrl_vrf_ack),
      .vis_node_req_o      (ctrl_vis_node_req),
      .vis_node_bank_o     (ctrl_vis_node_bank),
      .vis_node_ack_i      (ctrl_vis_node_ack),
      .alloc_valid_o       (ctrl_alloc_valid),
      .alloc_ready_i       (ctrl_alloc_ready),
      .alloc_req_o         (ctrl_alloc_req),
      .alloc_rsp_valid_i   (ctrl_rsp_valid),
      .alloc_rsp_i         (alloc_upd_rsp_i),
      .dfl_valid_o         (upd_alloc_dfl_valid_o),
      .dfl_ready_i         (alloc_upd_dfl_ready_i),
      .dfl_o               (upd_alloc_dfl_o),
      .dfl_space_i         (alloc_upd_dfl_space_i),
      .vis_req_o           (upd_commit_vis_req_o),
      .vis_gnt_i           (commit_upd_vis_gnt_i),
      .epoch_i             (commit_upd_epoch_i),
      .older_inflight_i    (key_upd_older_inflight_i),
      .walk_start_o        (ctrl_walk_start),
      .walk_reclaim_o      (ctrl_walk_reclaim),
      .walk_root_o         (ctrl_walk_root),
      .walk_vrf_o          (ctrl_walk_vrf),
      .walk_af_o           (ctrl_walk_af),
      .walk_epoch_o        (ctrl_walk_epoch),
      .walk_busy_i         (walk_busy),
      .walk_scratch_met_i  (walk_scratch_met),
      .walk_words_i        (walk_words),
      .rebuild_o           (upd_alloc_rebuild_o),
      .rebuild_busy_i      (alloc_upd_rebuild_busy_i),
      .alloc_idle_i        (alloc_upd_route_idle_i),
      .scratch_mark_valid_o(scratch_mark_valid),
      .scratch_mark_pool_o (scratch_mark_pool),
      .scratch_mark_epoch_o(scratch_mark_epoch),
      .scratch_busy_i      (scratch_busy),
      .ctx_o               (ctrl_ctx),
      .busy_o              (ctrl_busy)
  );

  ilx_lpm_upd_scratch #(
      .POOLS(NUM_LPM_POOLS),
      .IDX_W(LPM_POOL_W)
  ) u_scratch (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .mark_valid_i    (scratch_mark_valid),
      .mark_pool_i     (scratch_mark_pool),
      .mark_epoch_i    (scratch_mark_epoch),
      .epoch_i         (commit_upd_epoch_i),
      .older_inflight_i(key_upd_older_inflight_i),
      .busy_o          (scratch_busy)
  );

  for (genvar k = 0; k < LEVELS; k++) begin : g_copy
    ilx_lpm_upd_node_copy u_node_copy (
        .clk       (clk),
        .rst_ni    (rst_ni),
        .start_i   (ctrl_node_start[k]),
        .job_i     (ctrl_node_job[k]),
        .dst_base_i(ctrl_node_dst[k]),
        .ins_word_i(ctrl_node_ins[k]),
        .busy_o    (copy_node_busy[k]),
        .err_o     (copy_node_err[k]),
        .req_o     (copy_node_req[k]),
        .ack_i     (copy_node_ack[k]),
        .rsp_i     (lpm_upd_node_rsp_i[k])
    );
  end

  ilx_result_upd_req_t copy_res_req;
  ilx_result_upd_req_t res_next;
  ilx_result_upd_req_t res_port_q;
  logic                res_port_valid_q;
  logic                res_port_plan_q;  // the held request is the planner's read
  ilx_lpm_upd_result_copy u_result_copy (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .start_i   (ctrl_res_start),
      .job_i     (ctrl_res_job),
      .dst_base_i(ctrl_res_dst),
      .busy_o    (copy_res_busy),
      .err_o     (copy_res_err),
      .req_o     (copy_res_req),
      .ack_i     (lpm_upd_result_ack_i && res_port_valid_q && !res_port_plan_q),
      .rsp_i     (lpm_upd_result_rsp_i)
  );

  // Bank requests leave from flops, so that the bank's SECDED encoder and the
  // macro fan-out have the whole access cycle. A port register loads when empty
  // and empties on its ack; the source keeps its request until that ack. The
  // planner reads only before a build starts, so the two never meet.
  assign res_next = copy_res_req.valid ? copy_res_req : ctrl_nh_rd_req;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      res_port_valid_q <= 1'b0;
      res_port_plan_q  <= 1'b0;
    end else if (!res_port_valid_q) begin
      res_port_valid_q <= res_next.valid;
      res_port_plan_q  <= !copy_res_req.valid;
    end else if (lpm_upd_result_ack_i) begin
      res_port_valid_q <= 1'b0;
    end
  end
  always_ff @(posedge clk) begin
    if (!res_port_valid_q) begin
      res_port_q     <= res_next;
      res_port_q.ctx <= ctrl_ctx;  // route-table context, named in ECC log records
    end
  end
  assign ctrl_nh_rd_ack = lpm_upd_result_ack_i && res_port_valid_q && res_port_plan_q;
  always_comb begin
    upd_lpm_result_req_o       = res_port_q;
    upd_lpm_result_req_o.valid = res_port_valid_q;
  end

  ilx_lpm_upd_walk #(
      .VRF_COUNT   (VRF_COUNT),
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_walk (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .start_i         (ctrl_walk_start),
      .reclaim_i       (ctrl_walk_reclaim),
      .root_i          (ctrl_walk_root),
      .vrf_i           (ctrl_walk_vrf),
      .af_i            (ctrl_walk_af),
      .epoch_i         (ctrl_walk_epoch),
      .cur_epoch_i     (commit_upd_epoch_i),
      .older_inflight_i(key_upd_older_inflight_i),
      .busy_o          (walk_busy),
      .vrf_req_o       (walk_vrf_req),
      .vrf_ack_i       (walk_vrf_ack),
      .vrf_rsp_i       (lpm_upd_vrf_rsp_i),
      .node_req_o      (walk_node_req),
      .node_bank_o     (walk_node_bank),
      .node_ack_i      (walk_node_ack),
      .node_rsp_i      (lpm_upd_node_rsp_i),
      .free_valid_o    (walk_free_valid),
      .free_ready_i    (walk_free_ready),
      .free_pool_o     (walk_free_pool),
      .free_req_o      (walk_free_req),
      .rsp_valid_i     (walk_rsp_valid),
      .rsp_i           (alloc_upd_rsp_i),
      .scratch_met_o   (walk_scratch_met),
      .claim_words_o   (walk_words)
  );

  // VRF port: the command's visible write, or a reclaim walk read. They never
  // meet: the reclaim command holds the controller until its walk ends.
  ilx_vrf_upd_req_t vrf_next;
  ilx_vrf_upd_req_t vrf_port_q;
  logic             vrf_port_valid_q;
  logic             vrf_port_walk_q;
  assign vrf_next = walk_vrf_req.valid ? walk_vrf_req : ctrl_vrf_req;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vrf_port_valid_q <= 1'b0;
      vrf_port_walk_q  <= 1'b0;
    end else if (!vrf_port_valid_q) begin
      vrf_port_valid_q <= vrf_next.valid;
      vrf_port_walk_q  <= walk_vrf_req.valid;
    end else if (lpm_upd_vrf_ack_i) begin
      vrf_port_valid_q <= 1'b0;
    end
  end
  always_ff @(posedge clk) begin
    if (!vrf_port_valid_q) vrf_port_q <= vrf_next;
  end
  always_comb begin
    upd_lpm_vrf_req_o       = vrf_port_q;
    upd_lpm_vrf_req_o.valid = vrf_port_valid_q;
  end
  assign walk_vrf_ack = lpm_upd_vrf_ack_i && vrf_port_valid_q && vrf_port_walk_q;
  assign ctrl_vrf_ack = lpm_upd_vrf_ack_i && vrf_port_valid_q && !vrf_port_walk_q;

  // ---------------------------------------------------------------------------
  // Node ports: the command side (copy engine, then the visible write) has
  // priority over the walk. Each port's request leaves from a flop that loads
  // when empty and empties on its ack (as the result port above); the owner of
  // the held request gets the ack.
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OWNER_COPY,
    OWNER_VIS,
    OWNER_WALK
  } port_owner_e;

  logic [LEVELS-1:0] walk_node_sel;
  logic [LEVELS-1:0] vis_node_ack_vec;
  for (genvar k = 0; k < LEVELS; k++) begin : g_node_port
    ilx_node_upd_req_t next_req;
    ilx_node_upd_req_t port_q;
    logic              port_valid_q;
    port_owner_e       next_owner;
    port_owner_e       owner_q;
    logic              vis_here;
    logic              walk_want;
    logic              port_ack;

    assign vis_here  = ctrl_vis_node_req.valid && (ctrl_vis_node_bank == LEVEL_W'(k));
    assign walk_want = walk_node_req.valid && (walk_node_bank == LEVEL_W'(k));
    always_comb begin
      if (copy_node_req[k].valid) begin
        next_req     = copy_node_req[k];
        next_req.ctx = ctrl_ctx;
        next_owner   = OWNER_COPY;
      end else if (vis_here) begin
        next_req     = ctrl_vis_node_req;
        next_req.ctx = ctrl_ctx;
        next_owner   = OWNER_VIS;
      end else begin
        next_req       = walk_node_req;
        next_req.valid = walk_want;
        next_owner     = OWNER_WALK;
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        port_valid_q <= 1'b0;
        owner_q      <= OWNER_COPY;
      end else if (!port_valid_q) begin
        port_valid_q <= next_req.valid;
        owner_q      <= next_owner;
      end else if (lpm_upd_node_ack_i[k]) begin
        port_valid_q <= 1'b0;
      end
    end
    always_ff @(posedge clk) begin
      if (!port_valid_q) port_q <= next_req;
    end

    always_comb begin
      upd_lpm_node_req_o[k]       = port_q;
      upd_lpm_node_req_o[k].valid = port_valid_q;
    end
    assign port_ack = lpm_upd_node_ack_i[k] && port_valid_q;
    assign copy_node_ack[k] = port_ack && (owner_q == OWNER_COPY);
    assign vis_node_ack_vec[k] = port_ack && (owner_q == OWNER_VIS);
    assign walk_node_sel[k] = port_ack && (owner_q == OWNER_WALK);
  end
  assign walk_node_ack = (walk_node_sel != '0);

  assign ctrl_vis_node_ack = (vis_node_ack_vec != '0);

  // ---------------------------------------------------------------------------
  // Allocator ports: command side first; one request outstanding per pool, its
  // response returned to whoever issued it. A request is taken into the port's
  // request register at once and leaves from it, so the allocator's ready never
  // reaches back into the command or walk state in the same cycle.
  // ---------------------------------------------------------------------------
  logic [NUM_LPM_POOLS-1:0] walk_free_taken;
  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_pool_port
    logic           walk_want;
    logic           sel_walk;
    logic           accept;
    logic           outstanding_q;  // taken, response not yet back
    logic           owner_walk_q;
    logic           out_valid_q;  // in the request register, not yet taken by the pool
    ilx_alloc_req_t out_req_q;

    assign walk_want = walk_free_valid && (walk_free_pool == POOL_W'(p));
    assign sel_walk = !ctrl_alloc_valid[p];
    assign accept = !outstanding_q && (ctrl_alloc_valid[p] || walk_want);
    assign ctrl_alloc_ready[p] = !outstanding_q;
    assign walk_free_taken[p] = !outstanding_q && sel_walk && walk_want;
    assign upd_alloc_req_valid_o[p] = out_valid_q;
    assign upd_alloc_req_o[p] = out_req_q;
    // The pool answers at the earliest a cycle after it takes the request.
    assign ctrl_rsp_valid[p] = alloc_upd_rsp_valid_i[p] && !owner_walk_q;
    assign walk_rsp_valid[p] = alloc_upd_rsp_valid_i[p] && owner_walk_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= 1'b0;
        owner_walk_q  <= 1'b0;
        out_valid_q   <= 1'b0;
        out_req_q     <= '0;
      end else begin
        if (accept) begin
          owner_walk_q <= sel_walk;
          out_req_q    <= sel_walk ? walk_free_req : ctrl_alloc_req[p];
        end
        out_valid_q   <= accept || (out_valid_q && !alloc_upd_req_ready_i[p]);
        outstanding_q <= accept || (outstanding_q && !alloc_upd_rsp_valid_i[p]);
      end
    end
  end
  assign walk_free_ready = (walk_free_taken != '0);

  // A command in progress or a walk pending needs update slots.
  assign upd_busy_o = ctrl_busy || walk_busy || regs_upd_cmd_valid_i;

endmodule
