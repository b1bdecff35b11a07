// Ilex-LPM top: unit wiring, merge of the route and ACL results, result FIFO.
module ilx_top
  import ilx_pkg::*;
#(
    parameter int unsigned VRF_COUNT        = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH       = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH     = DEF_RESULT_DEPTH,
    parameter int unsigned CUT_DEPTH        = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS        = DEF_RULE_ROWS,
    parameter int unsigned RULES_PER_BUCKET = DEF_RULES_PER_BUCKET,
    parameter int unsigned ACL_TABLES       = DEF_ACL_TABLES,
    parameter int unsigned OUT_CREDITS      = DEF_OUT_CREDITS,
    parameter int unsigned ACL_STAGE_DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned SLOT_RATIO_RESET = DEF_SLOT_RATIO
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    // key and result streams
    input  logic                     key_valid_i,
    output logic                     key_ready_o,
    input  ilx_key_t                 key_i,
    output logic                     result_valid_o,
    input  logic                     result_ready_i,
    output ilx_result_t              result_o,
    // command and completion streams (AXI4-Stream)
    input  logic                     cmd_tvalid_i,
    output logic                     cmd_tready_o,
    input  logic        [AXIS_W-1:0] cmd_tdata_i,
    input  logic                     cmd_tlast_i,
    output logic                     cpl_tvalid_o,
    input  logic                     cpl_tready_i,
    output logic        [AXIS_W-1:0] cpl_tdata_o,
    output logic                     cpl_tlast_o,
    // APB4
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic        [      11:0] paddr_i,
    input  logic        [      31:0] pwdata_i,
    input  logic        [       3:0] pstrb_i,
    input  logic        [       2:0] pprot_i,
    output logic        [      31:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o,
    // high in the cycle before each update slot cycle, with or without update work
    output logic                     slot_phase_o
);

  logic rst_sync_n;
  logic init_done;

  // ilx_key
  ilx_slot_t key_pipe_slot;
  logic key_older_inflight;
  logic key_accept;
  logic key_upd_probe_ready;

  // ilx_lpm_pipe
  ilx_lpm_res_t lpm_top_res;
  logic lpm_key_retire_valid;
  logic lpm_key_retire_tag;
  ilx_probe_rsp_t lpm_upd_probe_rsp;
  logic lpm_upd_vrf_ack;
  ilx_vrf_upd_rsp_t lpm_upd_vrf_rsp;
  logic lpm_upd_node_ack[LEVELS];
  ilx_node_upd_rsp_t lpm_upd_node_rsp[LEVELS];
  logic lpm_upd_result_ack;
  ilx_result_upd_rsp_t lpm_upd_result_rsp;
  logic lpm_commit_vis_done;
  logic lpm_init_done;
  ilx_ecc_evt_t lpm_regs_ecc[NUM_LPM_ECC];

  // ilx_lpm_upd
  logic upd_regs_cmd_ready;
  logic upd_regs_cpl_valid;
  ilx_cpl_t upd_regs_cpl;
  logic upd_key_probe_valid;
  ilx_probe_req_t upd_key_probe;
  ilx_vrf_upd_req_t upd_lpm_vrf_req;
  ilx_node_upd_req_t upd_lpm_node_req[LEVELS];
  ilx_result_upd_req_t upd_lpm_result_req;
  logic upd_alloc_req_valid[NUM_LPM_POOLS];
  ilx_alloc_req_t upd_alloc_req[NUM_LPM_POOLS];
  logic upd_alloc_dfl_valid;
  ilx_dfl_entry_t upd_alloc_dfl;
  logic upd_commit_vis_req;
  logic upd_busy;
  logic upd_alloc_rebuild;  // ROUTE_RECLAIM: rebuild the maps of pools 0..11
  logic alloc_upd_rebuild_busy;
  logic alloc_upd_route_idle;

  // ilx_alloc
  logic alloc_req_valid[NUM_POOLS];
  logic alloc_req_ready[NUM_POOLS];
  ilx_alloc_req_t alloc_req[NUM_POOLS];
  logic alloc_rsp_valid[NUM_POOLS];
  ilx_alloc_rsp_t alloc_rsp[NUM_POOLS];
  logic alloc_upd_req_ready[NUM_LPM_POOLS];
  logic alloc_upd_rsp_valid[NUM_LPM_POOLS];
  ilx_alloc_rsp_t alloc_upd_rsp[NUM_LPM_POOLS];
  logic alloc_commit_req_ready[NUM_ACL_POOLS];
  logic alloc_commit_rsp_valid[NUM_ACL_POOLS];
  ilx_alloc_rsp_t alloc_commit_rsp[NUM_ACL_POOLS];
  logic alloc_upd_dfl_ready;
  logic [5:0] alloc_upd_dfl_space;
  logic alloc_commit_dfl_ready;
  logic alloc_commit_dfl_rsp_valid;
  ilx_alloc_status_e alloc_commit_dfl_rsp;
  logic [FREE_WORDS_W-1:0] alloc_regs_free_words[NUM_POOLS];
  logic alloc_init_done;
  logic alloc_busy;
  ilx_ecc_evt_t alloc_regs_ecc[NUM_POOLS];

  // ilx_acl_pipe
  ilx_acl_res_t acl_top_res;
  logic acl_commit_cut_ack[CUT_LEVELS];
  logic acl_commit_rule_ack[RULES_PER_BUCKET];
  ilx_ecc_evt_t acl_regs_ecc[NUM_ACL_ECC];

  // ilx_commit
  logic commit_key_reserved;
  logic [EPOCH_W-1:0] commit_epoch;
  logic commit_upd_vis_gnt;
  logic commit_regs_cmd_ready;
  logic commit_regs_cpl_valid;
  ilx_cpl_t commit_regs_cpl;
  logic commit_alloc_req_valid[NUM_ACL_POOLS];
  ilx_alloc_req_t commit_alloc_req[NUM_ACL_POOLS];
  logic commit_alloc_dfl_valid;
  ilx_dfl_entry_t commit_alloc_dfl;
  ilx_cut_upd_req_t commit_acl_cut_req[CUT_LEVELS];
  ilx_rule_upd_req_t commit_acl_rule_req[RULES_PER_BUCKET];
  ilx_root_wr_t commit_acl_root_wr;
  logic commit_acl_busy;
  ilx_ecc_evt_t commit_regs_ecc;

  // ilx_regs
  logic regs_upd_cmd_valid;
  ilx_route_cmd_t regs_upd_cmd;
  logic regs_commit_cmd_valid;
  ilx_acl_cmd_t regs_commit_cmd;
  logic regs_upd_cpl_ready;
  logic regs_commit_cpl_ready;
  logic [SLOT_RATIO_W-1:0] regs_commit_slot_ratio;

  // merge and result FIFO
  ilx_result_t merge_fifo_result;
  logic merge_fifo_valid;
  logic fifo_push_ready;
  ilx_result_t fifo_pop_result;
  logic fifo_pop_uncorr;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RESULT_FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  ilx_ecc_evt_t fifo_regs_ecc;
  ilx_ecc_evt_t top_regs_ecc[NUM_ECC_SRC];
  logic result_leave;

  ilx_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  assign init_done = lpm_init_done & alloc_init_done;

  ilx_key #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_key (
      .clk                    (clk),
      .rst_ni                 (rst_sync_n),
      .init_done_i            (init_done),
      .key_valid_i            (key_valid_i),
      .key_ready_o            (key_ready_o),
      .key_i                  (key_i),
      .commit_key_reserved_i  (commit_key_reserved),
      .commit_key_epoch_i     (commit_epoch),
      .upd_key_probe_valid_i  (upd_key_probe_valid),
      .key_upd_probe_ready_o  (key_upd_probe_ready),
      .upd_key_probe_i        (upd_key_probe),
      .key_pipe_slot_o        (key_pipe_slot),
      .lpm_key_retire_valid_i (lpm_key_retire_valid),
      .lpm_key_retire_tag_i   (lpm_key_retire_tag),
      .top_key_credit_return_i(result_leave),
      .key_older_inflight_o   (key_older_inflight),
      .key_accept_o           (key_accept)
  );

  ilx_lpm_pipe #(
      .VRF_COUNT   (VRF_COUNT),
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_lpm_pipe (
      .clk                   (clk),
      .rst_ni                (rst_sync_n),
      .key_pipe_slot_i       (key_pipe_slot),
      .lpm_top_res_o         (lpm_top_res),
      .lpm_key_retire_valid_o(lpm_key_retire_valid),
      .lpm_key_retire_tag_o  (lpm_key_retire_tag),
      .lpm_upd_probe_rsp_o   (lpm_upd_probe_rsp),
      .upd_lpm_vrf_req_i     (upd_lpm_vrf_req),
      .lpm_upd_vrf_ack_o     (lpm_upd_vrf_ack),
      .lpm_upd_vrf_rsp_o     (lpm_upd_vrf_rsp),
      .upd_lpm_node_req_i    (upd_lpm_node_req),
      .lpm_upd_node_ack_o    (lpm_upd_node_ack),
      .lpm_upd_node_rsp_o    (lpm_upd_node_rsp),
      .upd_lpm_result_req_i  (upd_lpm_result_req),
      .lpm_upd_result_ack_o  (lpm_upd_result_ack),
      .lpm_upd_result_rsp_o  (lpm_upd_result_rsp),
      .lpm_commit_vis_done_o (lpm_commit_vis_done),
      .lpm_init_done_o       (lpm_init_done),
      .lpm_regs_ecc_o        (lpm_regs_ecc)
  );

  ilx_lpm_upd #(
      .VRF_COUNT   (VRF_COUNT),
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_lpm_upd (
      .clk                     (clk),
      .rst_ni                  (rst_sync_n),
      .init_done_i             (init_done),
      .regs_upd_cmd_valid_i    (regs_upd_cmd_valid),
      .upd_regs_cmd_ready_o    (upd_regs_cmd_ready),
      .regs_upd_cmd_i          (regs_upd_cmd),
      .upd_regs_cpl_valid_o    (upd_regs_cpl_valid),
      .regs_upd_cpl_ready_i    (regs_upd_cpl_ready),
      .upd_regs_cpl_o          (upd_regs_cpl),
      .upd_key_probe_valid_o   (upd_key_probe_valid),
      .key_upd_probe_ready_i   (key_upd_probe_ready),
      .upd_key_probe_o         (upd_key_probe),
      .lpm_upd_probe_rsp_i     (lpm_upd_probe_rsp),
      .upd_lpm_vrf_req_o       (upd_lpm_vrf_req),
      .lpm_upd_vrf_ack_i       (lpm_upd_vrf_ack),
      .lpm_upd_vrf_rsp_i       (lpm_upd_vrf_rsp),
      .upd_lpm_node_req_o      (upd_lpm_node_req),
      .lpm_upd_node_ack_i      (lpm_upd_node_ack),
      .lpm_upd_node_rsp_i      (lpm_upd_node_rsp),
      .upd_lpm_result_req_o    (upd_lpm_result_req),
      .lpm_upd_result_ack_i    (lpm_upd_result_ack),
      .lpm_upd_result_rsp_i    (lpm_upd_result_rsp),
      .upd_alloc_req_valid_o   (upd_alloc_req_valid),
      .alloc_upd_req_ready_i   (alloc_upd_req_ready),
      .upd_alloc_req_o         (upd_alloc_req),
      .alloc_upd_rsp_valid_i   (alloc_upd_rsp_valid),
      .alloc_upd_rsp_i         (alloc_upd_rsp),
      .upd_alloc_dfl_valid_o   (upd_alloc_dfl_valid),
      .alloc_upd_dfl_ready_i   (alloc_upd_dfl_ready),
      .upd_alloc_dfl_o         (upd_alloc_dfl),
      .alloc_upd_dfl_space_i   (alloc_upd_dfl_space),
      .upd_alloc_rebuild_o     (upd_alloc_rebuild),
      .alloc_upd_rebuild_busy_i(alloc_upd_rebuild_busy),
      .alloc_upd_route_idle_i  (alloc_upd_route_idle),
      .upd_commit_vis_req_o    (upd_commit_vis_req),
      .commit_upd_vis_gnt_i    (commit_upd_vis_gnt),
      .commit_upd_epoch_i      (commit_epoch),
      .key_upd_older_inflight_i(key_older_inflight),
      .upd_busy_o              (upd_busy)
  );

  // Allocator ports: pools 0..11 belong to the route engine, 12..18 to commit.
  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_lpm_pool
    assign alloc_req_valid[p] = upd_alloc_req_valid[p];
    assign alloc_req[p] = upd_alloc_req[p];
    assign alloc_upd_req_ready[p] = alloc_req_ready[p];
    assign alloc_upd_rsp_valid[p] = alloc_rsp_valid[p];
    assign alloc_upd_rsp[p] = alloc_rsp[p];
  end
  for (genvar p = 0; p < NUM_ACL_POOLS; p++) begin : g_acl_pool
    assign alloc_req_valid[NUM_LPM_POOLS+p] = commit_alloc_req_valid[p];
    assign alloc_req[NUM_LPM_POOLS+p] = commit_alloc_req[p];
    assign alloc_commit_req_ready[p] = alloc_req_ready[NUM_LPM_POOLS+p];
    assign alloc_commit_rsp_valid[p] = alloc_rsp_valid[NUM_LPM_POOLS+p];
    assign alloc_commit_rsp[p] = alloc_rsp[NUM_LPM_POOLS+p];
  end

  ilx_alloc #(
      .NODE_DEPTH  (NODE_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH),
      .CUT_DEPTH   (CUT_DEPTH),
      .RULE_ROWS   (RULE_ROWS)
  ) u_alloc (
      .clk                         (clk),
      .rst_ni                      (rst_sync_n),
      .req_valid_i                 (alloc_req_valid),
      .req_ready_o                 (alloc_req_ready),
      .req_i                       (alloc_req),
      .rsp_valid_o                 (alloc_rsp_valid),
      .rsp_o                       (alloc_rsp),
      .upd_alloc_dfl_valid_i       (upd_alloc_dfl_valid),
      .alloc_upd_dfl_ready_o       (alloc_upd_dfl_ready),
      .upd_alloc_dfl_i             (upd_alloc_dfl),
      .alloc_upd_dfl_space_o       (alloc_upd_dfl_space),
      .commit_alloc_dfl_valid_i    (commit_alloc_dfl_valid),
      .alloc_commit_dfl_ready_o    (alloc_commit_dfl_ready),
      .commit_alloc_dfl_i          (commit_alloc_dfl),
      .alloc_commit_dfl_rsp_valid_o(alloc_commit_dfl_rsp_valid),
      .alloc_commit_dfl_rsp_o      (alloc_commit_dfl_rsp),
      .upd_alloc_rebuild_i         (upd_alloc_rebuild),
      .alloc_upd_rebuild_busy_o    (alloc_upd_rebuild_busy),
      .alloc_upd_route_idle_o      (alloc_upd_route_idle),
      .commit_alloc_epoch_i        (commit_epoch),
      .key_alloc_older_inflight_i  (key_older_inflight),
      .alloc_regs_free_words_o     (alloc_regs_free_words),
      .alloc_init_done_o           (alloc_init_done),
      .alloc_busy_o                (alloc_busy),
      .alloc_regs_ecc_o            (alloc_regs_ecc)
  );

  ilx_acl_pipe #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .CUT_DEPTH       (CUT_DEPTH),
      .RULE_ROWS       (RULE_ROWS),
      .ACL_TABLES      (ACL_TABLES)
  ) u_acl_pipe (
      .clk                  (clk),
      .rst_ni               (rst_sync_n),
      .key_pipe_slot_i      (key_pipe_slot),
      .acl_top_res_o        (acl_top_res),
      .commit_acl_cut_req_i (commit_acl_cut_req),
      .acl_commit_cut_ack_o (acl_commit_cut_ack),
      .commit_acl_rule_req_i(commit_acl_rule_req),
      .acl_commit_rule_ack_o(acl_commit_rule_ack),
      .commit_acl_root_wr_i (commit_acl_root_wr),
      .acl_regs_ecc_o       (acl_regs_ecc)
  );

  ilx_commit #(
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .ACL_STAGE_DEPTH (ACL_STAGE_DEPTH),
      .ACL_TABLES      (ACL_TABLES),
      .CUT_DEPTH       (CUT_DEPTH),
      .RULE_ROWS       (RULE_ROWS)
  ) u_commit (
      .clk                         (clk),
      .rst_ni                      (rst_sync_n),
      .init_done_i                 (init_done),
      .regs_commit_slot_ratio_i    (regs_commit_slot_ratio),
      .commit_key_reserved_o       (commit_key_reserved),
      .commit_slot_phase_o         (slot_phase_o),
      .upd_busy_i                  (upd_busy | alloc_busy),
      .commit_epoch_o              (commit_epoch),
      .key_commit_older_inflight_i (key_older_inflight),
      .upd_commit_vis_req_i        (upd_commit_vis_req),
      .commit_upd_vis_gnt_o        (commit_upd_vis_gnt),
      .lpm_commit_vis_done_i       (lpm_commit_vis_done),
      .regs_commit_cmd_valid_i     (regs_commit_cmd_valid),
      .commit_regs_cmd_ready_o     (commit_regs_cmd_ready),
      .regs_commit_cmd_i           (regs_commit_cmd),
      .commit_regs_cpl_valid_o     (commit_regs_cpl_valid),
      .regs_commit_cpl_ready_i     (regs_commit_cpl_ready),
      .commit_regs_cpl_o           (commit_regs_cpl),
      .commit_alloc_req_valid_o    (commit_alloc_req_valid),
      .alloc_commit_req_ready_i    (alloc_commit_req_ready),
      .commit_alloc_req_o          (commit_alloc_req),
      .alloc_commit_rsp_valid_i    (alloc_commit_rsp_valid),
      .alloc_commit_rsp_i          (alloc_commit_rsp),
      .commit_alloc_dfl_valid_o    (commit_alloc_dfl_valid),
      .alloc_commit_dfl_ready_i    (alloc_commit_dfl_ready),
      .commit_alloc_dfl_o          (commit_alloc_dfl),
      .alloc_commit_dfl_rsp_valid_i(alloc_commit_dfl_rsp_valid),
      .alloc_commit_dfl_rsp_i      (alloc_commit_dfl_rsp),
      .commit_acl_cut_req_o        (commit_acl_cut_req),
      .acl_commit_cut_ack_i        (acl_commit_cut_ack),
      .commit_acl_rule_req_o       (commit_acl_rule_req),
      .acl_commit_rule_ack_i       (acl_commit_rule_ack),
      .commit_acl_root_wr_o        (commit_acl_root_wr),
      .commit_acl_busy_o           (commit_acl_busy),
      .commit_regs_ecc_o           (commit_regs_ecc)
  );

  // ECC event sources in RAM-id order of the log: LPM, ACL, maps, result FIFO,
  // ACL rule staging.
  for (genvar i = 0; i < NUM_LPM_ECC; i++) begin : g_ecc_lpm
    assign top_regs_ecc[i] = lpm_regs_ecc[i];
  end
  for (genvar i = 0; i < NUM_ACL_ECC; i++) begin : g_ecc_acl
    assign top_regs_ecc[NUM_LPM_ECC+i] = acl_regs_ecc[i];
  end
  for (genvar i = 0; i < NUM_POOLS; i++) begin : g_ecc_map
    assign top_regs_ecc[NUM_LPM_ECC+NUM_ACL_ECC+i] = alloc_regs_ecc[i];
  end
  assign top_regs_ecc[NUM_ECC_SRC-2] = fifo_regs_ecc;
  assign top_regs_ecc[NUM_ECC_SRC-1] = commit_regs_ecc;

  ilx_regs #(
      .VRF_COUNT       (VRF_COUNT),
      .NODE_DEPTH      (NODE_DEPTH),
      .RESULT_DEPTH    (RESULT_DEPTH),
      .CUT_DEPTH       (CUT_DEPTH),
      .RULE_ROWS       (RULE_ROWS),
      .RULES_PER_BUCKET(RULES_PER_BUCKET),
      .ACL_TABLES      (ACL_TABLES),
      .OUT_CREDITS     (OUT_CREDITS),
      .ACL_STAGE_DEPTH (ACL_STAGE_DEPTH),
      .SLOT_RATIO_RESET(SLOT_RATIO_RESET)
  ) u_regs (
      .clk                     (clk),
      .rst_ni                  (rst_sync_n),
      .init_done_i             (init_done),
      .psel_i                  (psel_i),
      .penable_i               (penable_i),
      .pwrite_i                (pwrite_i),
      .paddr_i                 (paddr_i),
      .pwdata_i                (pwdata_i),
      .pstrb_i                 (pstrb_i),
      .pprot_i                 (pprot_i),
      .prdata_o                (prdata_o),
      .pready_o                (pready_o),
      .pslverr_o               (pslverr_o),
      .irq_o                   (irq_o),
      .cmd_tvalid_i            (cmd_tvalid_i),
      .cmd_tready_o            (cmd_tready_o),
      .cmd_tdata_i             (cmd_tdata_i),
      .cmd_tlast_i             (cmd_tlast_i),
      .cpl_tvalid_o            (cpl_tvalid_o),
      .cpl_tready_i            (cpl_tready_i),
      .cpl_tdata_o             (cpl_tdata_o),
      .cpl_tlast_o             (cpl_tlast_o),
      .regs_upd_cmd_valid_o    (regs_upd_cmd_valid),
      .upd_regs_cmd_ready_i    (upd_regs_cmd_ready),
      .regs_upd_cmd_o          (regs_upd_cmd),
      .regs_commit_cmd_valid_o (regs_commit_cmd_valid),
      .commit_regs_cmd_ready_i (commit_regs_cmd_ready),
      .regs_commit_cmd_o       (regs_commit_cmd),
      .upd_regs_cpl_valid_i    (upd_regs_cpl_valid),
      .regs_upd_cpl_ready_o    (regs_upd_cpl_ready),
      .upd_regs_cpl_i          (upd_regs_cpl),
      .commit_regs_cpl_valid_i (commit_regs_cpl_valid),
      .regs_commit_cpl_ready_o (regs_commit_cpl_ready),
      .commit_regs_cpl_i       (commit_regs_cpl),
      .regs_commit_slot_ratio_o(regs_commit_slot_ratio),
      .commit_regs_epoch_i     (commit_epoch),
      .upd_regs_busy_i         (upd_busy),
      .commit_regs_busy_i      (commit_acl_busy),
      .alloc_regs_free_words_i (alloc_regs_free_words),
      .key_regs_accept_i       (key_accept),
      .top_regs_result_i       (result_leave),
      .top_regs_ecc_i          (top_regs_ecc)
  );

  // Merge: both pipes present the same slot's halves in the same cycle. The
  // pipes never stall; credits guarantee the FIFO has room.
  always_comb begin
    merge_fifo_valid = lpm_top_res.valid;
    merge_fifo_result.tag = lpm_top_res.tag;
    merge_fifo_result.next_hop = lpm_top_res.next_hop;
    merge_fifo_result.route_len = lpm_top_res.route_len;
    merge_fifo_result.route_hit = lpm_top_res.route_hit;
    merge_fifo_result.acl_action = acl_top_res.action;
    merge_fifo_result.acl_rule = acl_top_res.rule_num;
    merge_fifo_result.acl_hit = acl_top_res.hit;
    merge_fifo_result.epoch = lpm_top_res.epoch;
    merge_fifo_result.errors.lpm_ecc = lpm_top_res.lpm_ecc;
    merge_fifo_result.errors.acl_ecc = acl_top_res.acl_ecc;
    merge_fifo_result.errors.bad_vrf = lpm_top_res.bad_vrf;
    merge_fifo_result.errors.bad_acl_table = acl_top_res.bad_acl_table;
  end

  ilx_fifo #(
      .WIDTH (RESULT_W),
      .DEPTH (RESULT_FIFO_DEPTH),
      .RAM_ID(RAM_ID_RESULT_FIFO),
      .BYPASS(1'b1)
  ) u_result_fifo (
      .clk         (clk),
      .rst_ni      (rst_sync_n),
      .push_valid_i(merge_fifo_valid),
      .push_ready_o(fifo_push_ready),
      .push_data_i (merge_fifo_result),
      .pop_valid_o (result_valid_o),
      .pop_ready_i (result_ready_i),
      .pop_data_o  (fifo_pop_result),
      .pop_uncorr_o(fifo_pop_uncorr),
      .count_o     (fifo_count),
      .ecc_evt_o   (fifo_regs_ecc)
  );

  // An uncorrectable entry keeps its place in the stream with only its tag and
  // epoch as read, both ECC flags set and the answer cleared.
  always_comb begin
    result_o = fifo_pop_result;
    if (fifo_pop_uncorr) begin
      result_o.next_hop = '0;
      result_o.route_len = '0;
      result_o.route_hit = 1'b0;
      result_o.acl_action = '0;
      result_o.acl_rule = '0;
      result_o.acl_hit = 1'b0;
      result_o.errors.lpm_ecc = 1'b1;
      result_o.errors.acl_ecc = 1'b1;
    end
  end

  assign result_leave = result_valid_o & result_ready_i;

endmodule
