// Buddy allocators, one per bank (pools 0..18), with the deferred-free lists
// that release superseded blocks once no older key is in flight.
module ilx_alloc
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH,
    parameter int unsigned CUT_DEPTH    = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS    = DEF_RULE_ROWS
) (
    input  logic                                 clk,
    input  logic                                 rst_ni,
    // per-pool request ports: 0..11 ilx_lpm_upd, 12..18 ilx_commit
    input  logic                                 req_valid_i                 [NUM_POOLS],
    output logic                                 req_ready_o                 [NUM_POOLS],
    input  ilx_alloc_req_t                       req_i                       [NUM_POOLS],
    output logic                                 rsp_valid_o                 [NUM_POOLS],
    output ilx_alloc_rsp_t                       rsp_o                       [NUM_POOLS],
    // LPM deferred-free list
    input  logic                                 upd_alloc_dfl_valid_i,
    output logic                                 alloc_upd_dfl_ready_o,
    input  ilx_dfl_entry_t                       upd_alloc_dfl_i,
    output logic              [             5:0] alloc_upd_dfl_space_o,
    // ACL deferred free (ACL_FREE): block checked now, released later
    input  logic                                 commit_alloc_dfl_valid_i,
    output logic                                 alloc_commit_dfl_ready_o,
    input  ilx_dfl_entry_t                       commit_alloc_dfl_i,
    output logic                                 alloc_commit_dfl_rsp_valid_o,
    output ilx_alloc_status_e                    alloc_commit_dfl_rsp_o,
    // ROUTE_RECLAIM: pools 0..11 sweep their maps again (pulse while they are
    // idle and the LPM list is empty); busy from the next cycle to the end
    input  logic                                 upd_alloc_rebuild_i,
    output logic                                 alloc_upd_rebuild_busy_o,
    // pools 0..11 idle: no operation, release, parked alloc, retry or recount
    output logic                                 alloc_upd_route_idle_o,
    // reclamation condition
    input  logic              [     EPOCH_W-1:0] commit_alloc_epoch_i,
    input  logic                                 key_alloc_older_inflight_i,
    // status
    output logic              [FREE_WORDS_W-1:0] alloc_regs_free_words_o     [NUM_POOLS],
    output logic                                 alloc_init_done_o,
    output logic                                 alloc_busy_o,
    output ilx_ecc_evt_t                         alloc_regs_ecc_o            [NUM_POOLS]
);
  localparam int unsigned LPM_COUNT_W = $clog2(LPM_DFL_DEPTH + 1);
  localparam int unsigned ACL_COUNT_W = $clog2(ACL_DFL_DEPTH + 1);
  localparam int unsigned PENDING_W = $clog2(LPM_DFL_DEPTH + ACL_DFL_DEPTH + 1);

  function automatic int unsigned pool_depth(input int unsigned pool);
    if (pool < POOL_RESULT) return node_bank_depth(NODE_DEPTH, pool);
    if (pool == POOL_RESULT) return RESULT_DEPTH;
    if (pool < POOL_RULE) return CUT_DEPTH;
    return RULE_ROWS;
  endfunction

  // ---------------------------------------------------------------------------
  // Deferred-free lists
  // ---------------------------------------------------------------------------
  // Heads' epochs are compared inside the lists only.
  // verilator lint_off UNUSEDSIGNAL
  ilx_dfl_entry_t                   lpm_head;
  ilx_dfl_entry_t                   acl_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                             lpm_pop_valid;
  logic                             lpm_pop_ready;
  logic           [LPM_COUNT_W-1:0] lpm_count;
  logic                             lpm_head_pool_ok;
  logic                             acl_push_valid;
  logic                             acl_push_ready;
  logic                             acl_pop_valid;
  logic                             acl_pop_ready;
  logic           [ACL_COUNT_W-1:0] acl_count;
  logic                             acl_head_pool_ok;

  ilx_alloc_dfl #(
      .DEPTH(LPM_DFL_DEPTH)
  ) u_lpm_dfl (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .push_valid_i    (upd_alloc_dfl_valid_i),
      .push_ready_o    (alloc_upd_dfl_ready_o),
      .push_i          (upd_alloc_dfl_i),
      .pop_valid_o     (lpm_pop_valid),
      .pop_ready_i     (lpm_pop_ready),
      .head_o          (lpm_head),
      .count_o         (lpm_count),
      .epoch_i         (commit_alloc_epoch_i),
      .older_inflight_i(key_alloc_older_inflight_i)
  );

  assign alloc_upd_dfl_space_o = 6'(LPM_DFL_DEPTH - 32'(lpm_count));

  ilx_dfl_entry_t chk_entry_q;

  ilx_alloc_dfl #(
      .DEPTH(ACL_DFL_DEPTH)
  ) u_acl_dfl (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .push_valid_i    (acl_push_valid),
      .push_ready_o    (acl_push_ready),
      .push_i          (chk_entry_q),
      .pop_valid_o     (acl_pop_valid),
      .pop_ready_i     (acl_pop_ready),
      .head_o          (acl_head),
      .count_o         (acl_count),
      .epoch_i         (commit_alloc_epoch_i),
      .older_inflight_i(key_alloc_older_inflight_i)
  );

  // ---------------------------------------------------------------------------
  // Pools
  // ---------------------------------------------------------------------------
  logic                   rel_valid      [NUM_POOLS];
  logic                   rel_ready      [NUM_POOLS];
  logic [BLOCK_PTR_W-1:0] rel_base       [NUM_POOLS];
  logic [    ORDER_W-1:0] rel_order      [NUM_POOLS];
  logic                   rel_done       [NUM_POOLS];
  logic                   chk_valid      [NUM_POOLS];
  logic                   chk_ready      [NUM_POOLS];
  logic                   chk_rsp_valid  [NUM_POOLS];
  logic                   chk_rsp_ok     [NUM_POOLS];
  logic                   chk_rsp_ecc    [NUM_POOLS];
  logic                   rebuild        [NUM_POOLS];
  // ACL pools are repaired by ACL_REBUILD, never swept: their busy bits stay 0
  // verilator lint_off UNUSEDSIGNAL
  logic [  NUM_POOLS-1:0] rebuild_busy;
  // verilator lint_on UNUSEDSIGNAL
  logic                   pending        [NUM_POOLS];
  logic [  NUM_POOLS-1:0] pool_init_done;
  logic [  NUM_POOLS-1:0] pool_busy;
  logic                   chk_busy_q;
  logic                   chk_sent_q;
  logic                   chk_pool_ok_q;

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    localparam int unsigned DEPTH = pool_depth(p);
    localparam int unsigned NUM_SB = DEPTH / SB_WORDS;
    localparam int unsigned SB_W = $clog2(NUM_SB);
    localparam int unsigned MAP_CHECK_W = secded_check_w(MAP_DATA_W);
    localparam bit SCRATCH_EN = p <= POOL_RESULT;
    localparam int unsigned SCRATCH_BASE = (p == POOL_RESULT) ? int'(result_scratch_base(
        DEPTH
    )) : int'(scratch_base(
        DEPTH
    ));
    localparam int unsigned SCRATCH_ORDER =
        (p == POOL_RESULT) ? RESULT_SCRATCH_ORDER : NODE_SCRATCH_ORDER;

    if (DEPTH % SB_WORDS != 0 || NUM_SB < 2) begin : g_bad_depth
      $error(
          "ilx_alloc: pool %0d depth %0d is not a multiple of 64 words of at least 128", p, DEPTH
      );
    end

    logic                              map_ce;
    logic                              map_we;
    logic [                  SB_W-1:0] map_addr;
    logic [            MAP_DATA_W-1:0] map_wdata;
    logic [MAP_DATA_W+MAP_CHECK_W-1:0] map_rcode;
    logic [           MAP_CHECK_W-1:0] map_rsyndrome;
    logic [             PENDING_W-1:0] pending_q;
    logic                              pending_inc;

    ilx_ram_sp_ecc #(
        .DEPTH (NUM_SB),
        .DATA_W(MAP_DATA_W)
    ) u_map (
        .clk        (clk),
        .ce_i       (map_ce),
        .we_i       (map_we),
        .addr_i     (map_addr),
        .wdata_i    (map_wdata),
        .rcode_o    (map_rcode),
        .rsyndrome_o(map_rsyndrome)
    );

    ilx_alloc_pool #(
        .DEPTH        (DEPTH),
        .POOL_ID      (p),
        .SCRATCH_EN   (SCRATCH_EN),
        .SCRATCH_BASE (SCRATCH_BASE),
        .SCRATCH_ORDER(SCRATCH_ORDER),
        .ACL_EN       (p >= NUM_LPM_POOLS)
    ) u_pool (
        .clk            (clk),
        .rst_ni         (rst_ni),
        .rebuild_i      (rebuild[p]),
        .rebuild_busy_o (rebuild_busy[p]),
        .req_valid_i    (req_valid_i[p]),
        .req_ready_o    (req_ready_o[p]),
        .req_i          (req_i[p]),
        .rsp_valid_o    (rsp_valid_o[p]),
        .rsp_o          (rsp_o[p]),
        .pending_i      (pending[p]),
        .rel_valid_i    (rel_valid[p]),
        .rel_ready_o    (rel_ready[p]),
        .rel_base_i     (rel_base[p]),
        .rel_order_i    (rel_order[p]),
        .rel_done_o     (rel_done[p]),
        .chk_valid_i    (chk_valid[p]),
        .chk_ready_o    (chk_ready[p]),
        .chk_base_i     (chk_entry_q.base),
        .chk_order_i    (chk_entry_q.order),
        .chk_rsp_valid_o(chk_rsp_valid[p]),
        .chk_rsp_ok_o   (chk_rsp_ok[p]),
        .chk_rsp_ecc_o  (chk_rsp_ecc[p]),
        .map_ce_o       (map_ce),
        .map_we_o       (map_we),
        .map_addr_o     (map_addr),
        .map_wdata_o    (map_wdata),
        .map_rcode_i    (map_rcode),
        .map_rsyndrome_i(map_rsyndrome),
        .free_words_o   (alloc_regs_free_words_o[p]),
        .init_done_o    (pool_init_done[p]),
        .busy_o         (pool_busy[p]),
        .ecc_o          (alloc_regs_ecc_o[p])
    );

    // Releases come from the LPM list for route pools, the ACL list for the rest.
    // Only route pools are swept by ROUTE_RECLAIM.
    if (p < NUM_LPM_POOLS) begin : g_lpm_rel
      assign rebuild[p] = upd_alloc_rebuild_i;
      assign rel_valid[p] = lpm_pop_valid & (lpm_head.pool == POOL_W'(p));
      assign rel_base[p] = lpm_head.base;
      assign rel_order[p] = lpm_head.order;
      assign pending_inc = upd_alloc_dfl_valid_i & alloc_upd_dfl_ready_o &
          (upd_alloc_dfl_i.pool == POOL_W'(p));
    end else begin : g_acl_rel
      assign rebuild[p]   = 1'b0;
      assign rel_valid[p] = acl_pop_valid & (acl_head.pool == POOL_W'(p));
      assign rel_base[p]  = acl_head.base;
      assign rel_order[p] = acl_head.order;
      assign pending_inc  = acl_push_valid & (chk_entry_q.pool == POOL_W'(p));
    end
    assign chk_valid[p] = chk_busy_q & ~chk_sent_q & chk_pool_ok_q &
        (chk_entry_q.pool == POOL_W'(p));

    // Blocks of this pool queued in a list or being released (alloc retry).
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
      end else if (pending_inc && !rel_done[p]) begin
        pending_q <= pending_q + 1'b1;
      end else if (!pending_inc && rel_done[p]) begin
        pending_q <= pending_q - 1'b1;
      end
    end
    assign pending[p] = pending_q != '0;
  end

  // An LPM entry naming no route pool is dropped at the head.
  assign lpm_head_pool_ok = lpm_head.pool < POOL_W'(NUM_LPM_POOLS);
  assign acl_head_pool_ok = (acl_head.pool >= POOL_W'(POOL_CUT0)) &
      (acl_head.pool <= POOL_W'(POOL_RULE));

  always_comb begin
    lpm_pop_ready = ~lpm_head_pool_ok;
    acl_pop_ready = ~acl_head_pool_ok;
    for (int p = 0; p < NUM_POOLS; p++) begin
      if (p < NUM_LPM_POOLS && lpm_head.pool == POOL_W'(p)) lpm_pop_ready = rel_ready[p];
      if (p >= NUM_LPM_POOLS && acl_head.pool == POOL_W'(p)) acl_pop_ready = rel_ready[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Pending ACL frees: the map shows the block allocated from the accepted
  // check until its release writes the map, so a repeated free is refused
  // here. Slot k follows the ACL list's entry k and stays valid until that
  // release is done. Map blocks are disjoint: a free that passes the map check
  // overlaps a pending one only if it is that block, so pool and base suffice.
  // ---------------------------------------------------------------------------
  logic [NUM_ACL_POOLS-1:0] acl_rel_done;
  logic                     acl_pend_room;
  logic                     acl_pop;
  logic                     chk_dup;  // the checked block is pending (registered compare)

  assign acl_pop = acl_pop_valid & acl_pop_ready;
  for (genvar q = 0; q < NUM_ACL_POOLS; q++) begin : g_acl_rel_done
    assign acl_rel_done[q] = rel_done[NUM_LPM_POOLS+q];
  end

  ilx_alloc_acl_pend #(
      .DEPTH    (ACL_DFL_DEPTH),
      .NUM_REL  (NUM_ACL_POOLS),
      .POOL_BASE(NUM_LPM_POOLS)
  ) u_acl_pend (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .push_i     (acl_push_valid),
      .push_pool_i(chk_entry_q.pool),
      .push_base_i(chk_entry_q.base),
      .room_o     (acl_pend_room),
      .pop_i      (acl_pop),
      .pop_pool_i (acl_head.pool),
      .rel_done_i (acl_rel_done),
      .cmp_en_i   (chk_busy_q),
      .cmp_pool_i (chk_entry_q.pool),
      .cmp_base_i (chk_entry_q.base),
      .cmp_hit_o  (chk_dup)
  );

  // ---------------------------------------------------------------------------
  // ACL deferred free: exact-block check in the pool now, then queue
  // ---------------------------------------------------------------------------
  logic              chk_done;
  logic              chk_ok;
  logic              chk_ecc;
  logic              dfl_rsp_valid_q;
  ilx_alloc_status_e dfl_rsp_q;

  // one check in flight, and room in the ACL list and the pending slots for
  // its entry
  assign alloc_commit_dfl_ready_o = (&pool_init_done) & ~chk_busy_q & acl_push_ready &
      acl_pend_room;

  always_comb begin
    chk_done = chk_busy_q & ~chk_pool_ok_q;
    chk_ok   = 1'b0;
    chk_ecc  = 1'b0;
    for (int p = 0; p < NUM_POOLS; p++) begin
      if (chk_rsp_valid[p]) begin
        chk_done = 1'b1;
        chk_ok   = chk_rsp_ok[p];
        chk_ecc  = chk_rsp_ecc[p];
      end
    end
  end
  // an exact allocated block that is not pending already
  assign acl_push_valid = chk_done & chk_ok & ~chk_dup;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_busy_q <= 1'b0;
      chk_sent_q <= 1'b0;
      chk_pool_ok_q <= 1'b0;
      chk_entry_q <= '0;
    end else begin
      if (commit_alloc_dfl_valid_i && alloc_commit_dfl_ready_o) begin
        chk_busy_q <= 1'b1;
        chk_sent_q <= 1'b0;
        chk_pool_ok_q <= (commit_alloc_dfl_i.pool >= POOL_W'(POOL_CUT0)) &
            (commit_alloc_dfl_i.pool <= POOL_W'(POOL_RULE));
        chk_entry_q <= commit_alloc_dfl_i;
      end else if (chk_done) begin
        chk_busy_q <= 1'b0;
      end
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (chk_valid[p] && chk_ready[p]) chk_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dfl_rsp_valid_q <= 1'b0;
      dfl_rsp_q <= ALLOC_OK;
    end else begin
      dfl_rsp_valid_q <= chk_done;
      if (chk_done) dfl_rsp_q <= acl_push_valid ? ALLOC_OK : chk_ecc ? ALLOC_ECC : ALLOC_BAD_BLOCK;
    end
  end

  assign alloc_commit_dfl_rsp_valid_o = dfl_rsp_valid_q;
  assign alloc_commit_dfl_rsp_o = dfl_rsp_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign alloc_init_done_o = &pool_init_done;
  assign alloc_upd_rebuild_busy_o = |rebuild_busy[NUM_LPM_POOLS-1:0];
  assign alloc_upd_route_idle_o = ~|pool_busy[NUM_LPM_POOLS-1:0];
  assign alloc_busy_o = (lpm_count != '0) | (acl_count != '0) | chk_busy_q | (|pool_busy);

endmodule
