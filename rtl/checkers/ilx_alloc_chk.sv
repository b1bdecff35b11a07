// Assertions for ilx_alloc: progress of a releasable list head, list room, the
// ACL check flow and pending ACL frees (release rule and order: ilx_alloc_dfl_chk;
// the slots against their own ports: ilx_alloc_acl_pend_chk).
`ifndef SYNTHESIS
module ilx_alloc_chk
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter int unsigned NODE_DEPTH = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH,
    parameter int unsigned CUT_DEPTH = DEF_CUT_DEPTH,
    parameter int unsigned RULE_ROWS = DEF_RULE_ROWS,
    localparam int unsigned LPM_COUNT_W = $clog2(LPM_DFL_DEPTH + 1),
    localparam int unsigned ACL_COUNT_W = $clog2(ACL_DFL_DEPTH + 1),
    localparam int unsigned ACL_PTR_W = $clog2(ACL_DFL_DEPTH)
) (
    input logic                                  clk,
    input logic                                  rst_ni,
    input logic                                  upd_alloc_dfl_valid_i,
    input logic                                  alloc_upd_dfl_ready_o,
    input ilx_dfl_entry_t                        upd_alloc_dfl_i,
    input logic              [  LPM_COUNT_W-1:0] alloc_upd_dfl_space_o,
    input logic                                  commit_alloc_dfl_valid_i,
    input logic                                  alloc_commit_dfl_ready_o,
    input logic                                  alloc_commit_dfl_rsp_valid_o,
    input ilx_alloc_status_e                     alloc_commit_dfl_rsp_o,
    input logic                                  upd_alloc_rebuild_i,
    input logic                                  alloc_upd_rebuild_busy_o,
    input logic                                  alloc_upd_route_idle_o,
    input logic              [      EPOCH_W-1:0] commit_alloc_epoch_i,
    input logic                                  key_alloc_older_inflight_i,
    input logic                                  alloc_busy_o,
    input ilx_ecc_evt_t                          alloc_regs_ecc_o            [NUM_POOLS],
    input logic                                  lpm_pop_valid,
    input logic                                  lpm_pop_ready,
    input logic              [      EPOCH_W-1:0] lpm_head_epoch,
    input logic              [       POOL_W-1:0] lpm_head_pool,
    input logic              [  LPM_COUNT_W-1:0] lpm_count,
    input logic                                  acl_pop_valid,
    input logic                                  acl_pop_ready,
    input ilx_dfl_entry_t                        acl_head,
    input logic              [  ACL_COUNT_W-1:0] acl_count,
    input logic                                  acl_push_valid,
    input logic                                  acl_push_ready,
    input logic                                  chk_busy_q,
    input logic                                  chk_done,
    input logic                                  chk_ok,
    input logic                                  chk_dup,
    input logic              [       POOL_W-1:0] chk_pool,
    input logic              [  BLOCK_PTR_W-1:0] chk_base,
    input logic              [      ORDER_W-1:0] chk_order,
    input logic                                  rel_valid                   [NUM_POOLS],
    input logic                                  rel_ready                   [NUM_POOLS],
    input logic                                  chk_valid                   [NUM_POOLS],
    input logic                                  chk_ready                   [NUM_POOLS],
    input logic                                  rel_done                    [NUM_POOLS],
    input logic              [    NUM_POOLS-1:0] pool_busy,
    input logic                                  pending                     [NUM_POOLS],
    input logic              [ACL_DFL_DEPTH-1:0] acl_pend_valid_q,
    input logic              [    ACL_PTR_W-1:0] acl_pend_wr_ptr,
    input logic              [    ACL_PTR_W-1:0] acl_pend_rd_ptr,
    input logic              [    ACL_PTR_W-1:0] acl_list_wr_ptr,
    input logic              [    ACL_PTR_W-1:0] acl_list_rd_ptr,
    input logic                                  req_valid_i                 [NUM_POOLS],
    input logic                                  req_ready_o                 [NUM_POOLS],
    input ilx_alloc_req_t                        req_i                       [NUM_POOLS]
);
  localparam int unsigned OP_LAT = 9;  // a pool's accept to its response or map write
  localparam int unsigned OP_PERIOD = OP_LAT + 1;
  // The head's pool finishes its operation, then serves at most its request
  // port and a check before the release.
  localparam int unsigned RELEASE_BOUND = 3 * OP_PERIOD;

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  logic lpm_pop;
  logic acl_pop;
  logic lpm_releasable;
  logic acl_releasable;
  assign lpm_pop = lpm_pop_valid & lpm_pop_ready;
  assign acl_pop = acl_pop_valid & acl_pop_ready;
  assign lpm_releasable = (lpm_count != '0) &&
      (commit_alloc_epoch_i != lpm_head_epoch || !key_alloc_older_inflight_i);
  assign acl_releasable = (acl_count != '0) &&
      (commit_alloc_epoch_i != acl_head.epoch || !key_alloc_older_inflight_i);

  // Recount or repair scan of a pool: one superblock a cycle, then the drain and the end.
  function automatic int unsigned scan_cycles(input int unsigned pool);
    int unsigned depth;
    if (pool < POOL_RESULT) depth = node_bank_depth(NODE_DEPTH, pool);
    else if (pool == POOL_RESULT) depth = RESULT_DEPTH;
    else if (pool < POOL_RULE) depth = CUT_DEPTH;
    else depth = RULE_ROWS;
    return depth / SB_WORDS + 7;
  endfunction

  // Progress: a releasable head leaves within RELEASE_BOUND plus, for each unreadable map
  // word its pool meets meanwhile, one recount scan and one operation (an alloc picks again),
  // and for each ACL repair step the pool takes, one scan. Work the pool holds when the wait
  // starts counts the same way: an unreadable word met and a repair step taken since its last
  // accept (of several words met, only the last one's recount and pick again can be left),
  // none once the pool has been idle.
  logic pool_uncorr  [NUM_POOLS];
  logic pool_repair  [NUM_POOLS];
  logic pool_accept  [NUM_POOLS];
  logic held_uncorr_q[NUM_POOLS];
  logic held_repair_q[NUM_POOLS];
  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      pool_uncorr[p] = alloc_regs_ecc_o[p].valid && alloc_regs_ecc_o[p].uncorr;
      pool_repair[p] = req_valid_i[p] && req_ready_o[p] &&
          (req_i[p].op == ALLOC_OP_RB_OPEN || req_i[p].op == ALLOC_OP_RB_END);
      pool_accept[p] = (req_valid_i[p] && req_ready_o[p]) || (rel_valid[p] && rel_ready[p]) ||
          (chk_valid[p] && chk_ready[p]);
    end
  end
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        held_uncorr_q[p] <= 1'b0;
        held_repair_q[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (pool_accept[p]) begin
          held_uncorr_q[p] <= pool_uncorr[p];
          held_repair_q[p] <= pool_repair[p];
        end else if (!pool_busy[p]) begin
          held_uncorr_q[p] <= 1'b0;
          held_repair_q[p] <= 1'b0;
        end else if (pool_uncorr[p]) begin
          held_uncorr_q[p] <= 1'b1;
        end
      end
    end
  end

  function automatic int unsigned uncorr_in(input logic [POOL_W-1:0] pool, input logic held);
    if (32'(pool) >= NUM_POOLS) return 0;
    return held ? 32'(held_uncorr_q[pool]) + 32'(pool_uncorr[pool]) : 32'(pool_uncorr[pool]);
  endfunction
  function automatic int unsigned repairs_in(input logic [POOL_W-1:0] pool, input logic held);
    if (32'(pool) >= NUM_POOLS) return 0;
    return held ? 32'(held_repair_q[pool]) + 32'(pool_repair[pool]) : 32'(pool_repair[pool]);
  endfunction

  int unsigned lpm_wait;
  int unsigned acl_wait;
  int unsigned lpm_uncorr;
  int unsigned acl_uncorr;
  int unsigned lpm_repairs;
  int unsigned acl_repairs;
  logic        lpm_waiting;
  logic        acl_waiting;
  assign lpm_waiting = lpm_releasable && !lpm_pop;
  assign acl_waiting = acl_releasable && !acl_pop;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lpm_wait <= 0;
      acl_wait <= 0;
      lpm_uncorr <= 0;
      acl_uncorr <= 0;
      lpm_repairs <= 0;
      acl_repairs <= 0;
    end else begin
      lpm_wait <= lpm_waiting ? lpm_wait + 1 : 0;
      acl_wait <= acl_waiting ? acl_wait + 1 : 0;
      // the first cycle of a wait takes over what the pool already holds
      lpm_uncorr <= !lpm_waiting ? 0 : lpm_uncorr + uncorr_in(lpm_head_pool, lpm_wait == 0);
      acl_uncorr <= !acl_waiting ? 0 : acl_uncorr + uncorr_in(acl_head.pool, acl_wait == 0);
      lpm_repairs <= !lpm_waiting ? 0 : lpm_repairs + repairs_in(lpm_head_pool, lpm_wait == 0);
      acl_repairs <= !acl_waiting ? 0 : acl_repairs + repairs_in(acl_head.pool, acl_wait == 0);
    end
  end
  int unsigned lpm_scan;
  int unsigned acl_scan;
  assign lpm_scan = scan_cycles(32'(lpm_head_pool));
  assign acl_scan = scan_cycles(32'(acl_head.pool));
  a_lpm_release_bound :
  assert property (lpm_wait <= RELEASE_BOUND + (OP_PERIOD + lpm_scan) * lpm_uncorr +
      lpm_scan * lpm_repairs);
  a_acl_release_bound :
  assert property (acl_wait <= RELEASE_BOUND + (OP_PERIOD + acl_scan) * acl_uncorr +
      acl_scan * acl_repairs);

  // Room reporting and list flow control.
  a_dfl_space :
  assert property (32'(alloc_upd_dfl_space_o) + 32'(lpm_count) == LPM_DFL_DEPTH);
  a_dfl_ready :
  assert property (alloc_upd_dfl_ready_o == (32'(lpm_count) < LPM_DFL_DEPTH));
  a_acl_room :
  assert property (acl_push_valid |-> acl_push_ready);
  a_acl_count :
  assert property (32'(acl_count) <= ACL_DFL_DEPTH);
  // One ACL check in flight; one response per check.
  a_chk_one :
  assert property (commit_alloc_dfl_valid_i && alloc_commit_dfl_ready_o |=> chk_busy_q);
  a_chk_rsp :
  assert property (alloc_commit_dfl_rsp_valid_o |-> !chk_busy_q && $past(chk_busy_q));
  a_busy :
  assert property (lpm_count != '0 || acl_count != '0 || chk_busy_q |-> alloc_busy_o);

  // Pending ACL frees, from the accepted check to the release's map write: the
  // entries of the ACL list in push order, and per pool the release in flight.
  typedef struct packed {
    logic [POOL_W-1:0]      pool;
    logic [BLOCK_PTR_W-1:0] base;
    logic [ORDER_W-1:0]     order;
  } ilx_acl_block_t;

  ilx_acl_block_t acl_queued      [        $];
  ilx_acl_block_t acl_releasing   [NUM_POOLS];
  logic           acl_releasing_on[NUM_POOLS];
  ilx_acl_block_t chk_block;
  assign chk_block = '{pool: chk_pool, base: chk_base, order: chk_order};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      acl_queued.delete();
      for (int p = 0; p < NUM_POOLS; p++) acl_releasing_on[p] <= 1'b0;
    end else begin
      for (int p = NUM_LPM_POOLS; p < NUM_POOLS; p++) begin
        if (rel_done[p]) acl_releasing_on[p] <= 1'b0;
      end
      if (acl_pop && acl_queued.size() != 0) begin
        if (32'(acl_queued[0].pool) < NUM_POOLS) begin
          acl_releasing[acl_queued[0].pool] <= acl_queued[0];
          acl_releasing_on[acl_queued[0].pool] <= 1'b1;
        end
        void'(acl_queued.pop_front());
      end
      if (acl_push_valid && acl_push_ready) acl_queued.push_back(chk_block);
    end
  end

  function automatic logic blocks_overlap(input ilx_acl_block_t a, input ilx_acl_block_t b);
    return a.pool == b.pool && 32'(a.base) < 32'(b.base) + (32'd1 << b.order) &&
        32'(b.base) < 32'(a.base) + (32'd1 << a.order);
  endfunction

  function automatic logic pending_overlap(input ilx_acl_block_t entry);
    foreach (acl_queued[i]) if (blocks_overlap(acl_queued[i], entry)) return 1'b1;
    for (int p = NUM_LPM_POOLS; p < NUM_POOLS; p++) begin
      if (acl_releasing_on[p] && blocks_overlap(acl_releasing[p], entry)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned pool_pending(input int unsigned pool);
    int unsigned count = 32'(acl_releasing_on[pool]);
    foreach (acl_queued[i]) count += 32'(32'(acl_queued[i].pool) == pool);
    return count;
  endfunction

  function automatic int unsigned all_pending();
    int unsigned count = acl_queued.size();
    for (int p = NUM_LPM_POOLS; p < NUM_POOLS; p++) count += 32'(acl_releasing_on[p]);
    return count;
  endfunction

  // No block is pending twice: a free accepted onto the ACL list overlaps no
  // block queued or being released.
  a_acl_free_once :
  assert property (acl_push_valid |-> !pending_overlap(chk_block));
  // Every entry popped reaches its pool, and every ACL release is one popped.
  a_acl_pop_pool :
  assert property (acl_pop |-> 32'(acl_head.pool) >= NUM_LPM_POOLS &&
      32'(acl_head.pool) < NUM_POOLS);
  for (genvar p = NUM_LPM_POOLS; p < NUM_POOLS; p++) begin : g_acl_pool
    a_acl_release_popped :
    assert property (rel_done[p] |-> acl_releasing_on[p]);
    // the pool's pending flag (alloc retry, repair open) sees the same frees
    a_acl_pool_pending :
    assert property (pending[p] == (pool_pending(p) != 0));
  end
  // one pending slot per pending free
  a_acl_pend_slots :
  assert property ($countones(acl_pend_valid_q) == all_pending());

  // The ACL list pops only what was pushed, head first; the slots follow its pointers and
  // a push takes a free slot.
  logic acl_pop_head;
  logic chk_overlap;
  always_comb begin
    acl_pop_head = acl_queued.size() != 0;
    if (acl_pop_head) begin
      acl_pop_head = acl_head.pool == acl_queued[0].pool && acl_head.base == acl_queued[0].base &&
          acl_head.order == acl_queued[0].order;
    end
    chk_overlap = pending_overlap(chk_block);
  end
  a_acl_pop_head :
  assert property (acl_pop |-> acl_pop_head);
  a_acl_pend_ptrs :
  assert property (acl_pend_wr_ptr == acl_list_wr_ptr && acl_pend_rd_ptr == acl_list_rd_ptr);
  a_acl_push_free_slot :
  assert property (acl_push_valid |-> !acl_pend_valid_q[acl_pend_wr_ptr]);
  // A check whose map read passed is refused exactly when its block overlaps a pending free
  // (the flag is the slots' compare of the cycle before); it completes OK exactly when
  // queued.
  a_acl_dup :
  assert property (chk_done && chk_ok |-> chk_dup == $past(chk_overlap));
  a_acl_ok_queued :
  assert property (alloc_commit_dfl_rsp_valid_o && alloc_commit_dfl_rsp_o == ALLOC_OK |-> $past(
      acl_push_valid
  ));
  a_acl_queued_ok :
  assert property (acl_push_valid |=> alloc_commit_dfl_rsp_valid_o &&
      alloc_commit_dfl_rsp_o == ALLOC_OK);
  // Progress: with room in the list, the next slot is held only by a release in flight,
  // whose map write comes within one operation.
  int unsigned acl_room_wait;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) acl_room_wait <= 0;
    else if (acl_push_ready && acl_pend_valid_q[acl_pend_wr_ptr])
      acl_room_wait <= acl_room_wait + 1;
    else acl_room_wait <= 0;
  end
  a_acl_room_bound :
  assert property (acl_room_wait <= OP_LAT);

  // Requesters: held until taken; the route engine queues route pools only.
  m_upd_push_held :
  assert property (upd_alloc_dfl_valid_i && !alloc_upd_dfl_ready_o |=> upd_alloc_dfl_valid_i &&
      $stable(
      upd_alloc_dfl_i
  ));
  m_upd_push_pool :
  assert property (upd_alloc_dfl_valid_i |-> 32'(upd_alloc_dfl_i.pool) < NUM_LPM_POOLS);
  m_commit_held :
  assert property (commit_alloc_dfl_valid_i && !alloc_commit_dfl_ready_o |=>
      commit_alloc_dfl_valid_i);
  // Rebuild: a pulse, with nothing left in the LPM list and none pushed.
  m_rebuild_list_empty :
  assert property (upd_alloc_rebuild_i |-> lpm_count == '0 && !upd_alloc_dfl_valid_i);
  m_rebuild_pulse :
  assert property (upd_alloc_rebuild_i |=> !upd_alloc_rebuild_i);
  m_rebuild_no_push :
  assert property (alloc_upd_rebuild_busy_o |-> !upd_alloc_dfl_valid_i);
  a_rebuild_busy :
  assert property (upd_alloc_rebuild_i |=> alloc_upd_rebuild_busy_o);
  a_rebuild_busy_all :
  assert property (alloc_upd_rebuild_busy_o |-> alloc_busy_o);
  // A release popped from the list keeps its pool busy until its map write.
  a_route_idle :
  assert property (alloc_upd_route_idle_o |-> !alloc_upd_rebuild_busy_o);
  a_route_idle_release :
  assert property (lpm_pop |=> !alloc_upd_route_idle_o);
endmodule

bind ilx_alloc ilx_alloc_chk #(
    .NODE_DEPTH  (NODE_DEPTH),
    .RESULT_DEPTH(RESULT_DEPTH),
    .CUT_DEPTH   (CUT_DEPTH),
    .RULE_ROWS   (RULE_ROWS)
) u_ilx_alloc_chk (
    .clk                         (clk),
    .rst_ni                      (rst_ni),
    .upd_alloc_dfl_valid_i       (upd_alloc_dfl_valid_i),
    .alloc_upd_dfl_ready_o       (alloc_upd_dfl_ready_o),
    .upd_alloc_dfl_i             (upd_alloc_dfl_i),
    .alloc_upd_dfl_space_o       (alloc_upd_dfl_space_o),
    .commit_alloc_dfl_valid_i    (commit_alloc_dfl_valid_i),
    .alloc_commit_dfl_ready_o    (alloc_commit_dfl_ready_o),
    .alloc_commit_dfl_rsp_valid_o(alloc_commit_dfl_rsp_valid_o),
    .alloc_commit_dfl_rsp_o      (alloc_commit_dfl_rsp_o),
    .upd_alloc_rebuild_i         (upd_alloc_rebuild_i),
    .alloc_upd_rebuild_busy_o    (alloc_upd_rebuild_busy_o),
    .alloc_upd_route_idle_o      (alloc_upd_route_idle_o),
    .commit_alloc_epoch_i        (commit_alloc_epoch_i),
    .key_alloc_older_inflight_i  (key_alloc_older_inflight_i),
    .alloc_busy_o                (alloc_busy_o),
    .alloc_regs_ecc_o            (alloc_regs_ecc_o),
    .lpm_pop_valid               (lpm_pop_valid),
    .lpm_pop_ready               (lpm_pop_ready),
    .lpm_head_epoch              (lpm_head.epoch),
    .lpm_head_pool               (lpm_head.pool),
    .lpm_count                   (lpm_count),
    .acl_pop_valid               (acl_pop_valid),
    .acl_pop_ready               (acl_pop_ready),
    .acl_head                    (acl_head),
    .acl_count                   (acl_count),
    .acl_push_valid              (acl_push_valid),
    .acl_push_ready              (acl_push_ready),
    .chk_busy_q                  (chk_busy_q),
    .chk_done                    (chk_done),
    .chk_ok                      (chk_ok),
    .chk_dup                     (chk_dup),
    .chk_pool                    (chk_entry_q.pool),
    .chk_base                    (chk_entry_q.base),
    .chk_order                   (chk_entry_q.order),
    .rel_valid                   (rel_valid),
    .rel_ready                   (rel_ready),
    .chk_valid                   (chk_valid),
    .chk_ready                   (chk_ready),
    .rel_done                    (rel_done),
    .pool_busy                   (pool_busy),
    .pending                     (pending),
    .acl_pend_valid_q            (u_acl_pend.valid_q),
    .acl_pend_wr_ptr             (u_acl_pend.wr_ptr_q),
    .acl_pend_rd_ptr             (u_acl_pend.rd_ptr_q),
    .acl_list_wr_ptr             (u_acl_dfl.wr_ptr_q),
    .acl_list_rd_ptr             (u_acl_dfl.rd_ptr_q),
    .req_valid_i                 (req_valid_i),
    .req_ready_o                 (req_ready_o),
    .req_i                       (req_i)
);
`endif
