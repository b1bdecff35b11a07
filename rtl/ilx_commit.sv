// Update slots, global epoch and visible-write grant (rule V2); ACL commands in
// order: alloc/free, staged bank writes drained in update slots, root flips.
module ilx_commit
  import ilx_pkg::*;
#(
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned ACL_STAGE_DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    input  logic                                 init_done_i,
    input  logic              [SLOT_RATIO_W-1:0] regs_commit_slot_ratio_i,
    // slots
    output logic                                 commit_key_reserved_o,
    input  logic                                 upd_busy_i,
    // epoch and grant
    output logic              [     EPOCH_W-1:0] commit_epoch_o,
    input  logic                                 key_commit_older_inflight_i,
    input  logic                                 upd_commit_vis_req_i,
    output logic                                 commit_upd_vis_gnt_o,
    input  logic                                 lpm_commit_vis_done_i,
    // ACL commands and completions (ilx_regs)
    input  logic                                 regs_commit_cmd_valid_i,
    output logic                                 commit_regs_cmd_ready_o,
    input  ilx_acl_cmd_t                         regs_commit_cmd_i,
    output logic                                 commit_regs_cpl_valid_o,
    input  logic                                 regs_commit_cpl_ready_i,
    output ilx_cpl_t                             commit_regs_cpl_o,
    // ACL allocator ports, pools 12..18 (ilx_alloc)
    output logic                                 commit_alloc_req_valid_o    [   NUM_ACL_POOLS],
    input  logic                                 alloc_commit_req_ready_i    [   NUM_ACL_POOLS],
    output ilx_alloc_req_t                       commit_alloc_req_o          [   NUM_ACL_POOLS],
    input  logic                                 alloc_commit_rsp_valid_i    [   NUM_ACL_POOLS],
    input  ilx_alloc_rsp_t                       alloc_commit_rsp_i          [   NUM_ACL_POOLS],
    output logic                                 commit_alloc_dfl_valid_o,
    input  logic                                 alloc_commit_dfl_ready_i,
    output ilx_dfl_entry_t                       commit_alloc_dfl_o,
    input  logic                                 alloc_commit_dfl_rsp_valid_i,
    input  ilx_alloc_status_e                    alloc_commit_dfl_rsp_i,
    // ACL pipe write ports
    output ilx_cut_upd_req_t                     commit_acl_cut_req_o        [      CUT_LEVELS],
    input  logic                                 acl_commit_cut_ack_i        [      CUT_LEVELS],
    output ilx_rule_upd_req_t                    commit_acl_rule_req_o       [RULES_PER_BUCKET],
    input  logic                                 acl_commit_rule_ack_i       [RULES_PER_BUCKET],
    output ilx_root_wr_t                         commit_acl_root_wr_o,
    // status
    output logic                                 commit_acl_busy_o
);
  // Cycles after an epoch increment in which no new grant is made: the
  // requester drops its request and the in-flight counters switch tag.
  localparam int unsigned GNT_GAP = 2;
  localparam int unsigned GAP_W = $clog2(GNT_GAP + 1);

  typedef enum logic {
    GNT_ROUTE = 1'b0,
    GNT_FLIP  = 1'b1
  } gnt_owner_e;

  // ---------------------------------------------------------------------------
  // Reserved slot: one cycle in every SLOT_RATIO while update work is pending.
  // A down counter reloads with ratio - 1, so the period is exact.
  // ---------------------------------------------------------------------------
  logic [SLOT_RATIO_W-1:0] slot_ratio;
  logic [SLOT_RATIO_W-1:0] slot_count_q;
  logic                    slot_count_zero;
  logic                    slot_reserved_q;
  logic                    update_pending;
  logic                    acl_busy;

  always_comb begin
    slot_ratio = regs_commit_slot_ratio_i;
    if (regs_commit_slot_ratio_i < SLOT_RATIO_W'(MIN_SLOT_RATIO)) begin
      slot_ratio = SLOT_RATIO_W'(MIN_SLOT_RATIO);
    end else if (regs_commit_slot_ratio_i > SLOT_RATIO_W'(MAX_SLOT_RATIO)) begin
      slot_ratio = SLOT_RATIO_W'(MAX_SLOT_RATIO);
    end
  end

  assign slot_count_zero = slot_count_q == '0;
  assign update_pending  = upd_busy_i | acl_busy;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q    <= '0;
      slot_reserved_q <= 1'b0;
    end else begin
      slot_count_q    <= slot_count_zero ? slot_ratio - 1'b1 : slot_count_q - 1'b1;
      slot_reserved_q <= slot_count_zero & update_pending & init_done_i;
    end
  end

  assign commit_key_reserved_o = slot_reserved_q;

  // ---------------------------------------------------------------------------
  // Epoch and visible-write grant (V2). One grant at a time, only with no older
  // key in flight; held until the write is performed. The epoch increments and
  // the grant drops on the same edge, the cycle after the write.
  // ---------------------------------------------------------------------------
  logic       [EPOCH_W-1:0] epoch_q;
  logic                     gnt_q;
  gnt_owner_e               gnt_owner_q;
  gnt_owner_e               gnt_last_q;
  logic       [  GAP_W-1:0] gnt_gap_q;
  logic                     gnt_free;
  logic                     gnt_issue;
  gnt_owner_e               gnt_pick;
  logic                     vis_write_done;
  logic                     flip_req;
  logic                     flip_gnt;
  logic                     flip_done;

  assign gnt_free  = !gnt_q && (gnt_gap_q == '0) && !key_commit_older_inflight_i;
  assign gnt_issue = gnt_free && (upd_commit_vis_req_i || flip_req);

  // Alternate when both ask: the one not granted last wins.
  always_comb begin
    if (upd_commit_vis_req_i && flip_req) begin
      gnt_pick = (gnt_last_q == GNT_ROUTE) ? GNT_FLIP : GNT_ROUTE;
    end else if (flip_req) begin
      gnt_pick = GNT_FLIP;
    end else begin
      gnt_pick = GNT_ROUTE;
    end
  end

  assign commit_upd_vis_gnt_o = gnt_q && (gnt_owner_q == GNT_ROUTE);
  assign flip_gnt = gnt_q && (gnt_owner_q == GNT_FLIP);
  assign vis_write_done = (commit_upd_vis_gnt_o && lpm_commit_vis_done_i) ||
                          (flip_gnt && flip_done);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q     <= '0;
      gnt_q       <= 1'b0;
      gnt_owner_q <= GNT_ROUTE;
      gnt_last_q  <= GNT_FLIP;
      gnt_gap_q   <= '0;
    end else begin
      if (vis_write_done) begin
        epoch_q   <= epoch_q + 1'b1;
        gnt_q     <= 1'b0;
        gnt_gap_q <= GAP_W'(GNT_GAP);
      end else if (gnt_issue) begin
        gnt_q       <= 1'b1;
        gnt_owner_q <= gnt_pick;
        gnt_last_q  <= gnt_pick;
      end else if (gnt_gap_q != '0) begin
        gnt_gap_q <= gnt_gap_q - 1'b1;
      end
    end
  end

  assign commit_epoch_o = epoch_q;

  // ---------------------------------------------------------------------------
  // ACL command side
  // ---------------------------------------------------------------------------
  assign flip_req = 1'b0;
  assign flip_done = 1'b0;
  assign acl_busy = 1'b0;
  assign commit_regs_cmd_ready_o = 1'b0;
  assign commit_regs_cpl_valid_o = 1'b0;
  assign commit_regs_cpl_o = '0;
  assign commit_alloc_dfl_valid_o = 1'b0;
  assign commit_alloc_dfl_o = '0;
  assign commit_acl_root_wr_o = '0;
  assign commit_acl_busy_o = acl_busy;
  for (genvar p = 0; p < NUM_ACL_POOLS; p++) begin : g_pool
    assign commit_alloc_req_valid_o[p] = 1'b0;
    assign commit_alloc_req_o[p] = '0;
  end
  for (genvar l = 0; l < CUT_LEVELS; l++) begin : g_cut
    assign commit_acl_cut_req_o[l] = '0;
  end
  for (genvar b = 0; b < RULES_PER_BUCKET; b++) begin : g_rule
    assign commit_acl_rule_req_o[b] = '0;
  end
endmodule
