// Formal harness of ilx_alloc_acl_pend beside the ACL deferred-free list it follows, with the
// check flow of ilx_alloc and abstract pools (disjoint map blocks, one release at a time,
// each done within a bound); immediate assertions.
module alloc_acl_pend_fv
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter int unsigned DEPTH     = 4,
    parameter int unsigned NUM_REL   = 2,
    parameter int unsigned REL_BOUND = 3   // cycles from a pop to its release's map write, at most
) (
    input logic                   clk,
    input logic                   rst_ni,
    // ACL_FREE: a new check, its map answer, and when it answers
    input logic                   req_valid,
    input logic [     POOL_W-1:0] req_pool,
    input logic [BLOCK_PTR_W-1:0] req_base,
    input logic [    ORDER_W-1:0] req_order,
    input logic                   map_done,
    input logic                   map_ok,
    // list head held by an older key; pools taking a release, ending one
    input logic                   older_inflight,
    input logic [    NUM_REL-1:0] rel_take,
    input logic [    NUM_REL-1:0] rel_end
);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned POOL_BASE = NUM_LPM_POOLS;

  typedef struct packed {
    logic [POOL_W-1:0]      pool;
    logic [BLOCK_PTR_W-1:0] base;
    logic [ORDER_W-1:0]     order;
  } ilx_fv_block_t;

  // ---------------------------------------------------------------------------
  // Check flow (as in ilx_alloc), list and slots
  // ---------------------------------------------------------------------------
  logic                         chk_busy_q;
  logic                         chk_age_q;  // the compare has been registered once
  ilx_fv_block_t                chk_q;
  logic                         chk_ready;
  logic                         chk_done;
  logic                         chk_dup;
  logic                         push;
  logic                         push_ready;
  logic                         pend_room;
  logic                         pop_valid;
  logic                         pop_ready;
  logic                         pop;
  ilx_dfl_entry_t               head;
  logic           [COUNT_W-1:0] count;
  logic           [NUM_REL-1:0] rel_done;

  assign chk_ready = ~chk_busy_q & push_ready & pend_room;
  assign chk_done = chk_busy_q & map_done;
  assign push = chk_done & map_ok & ~chk_dup;

  ilx_alloc_dfl #(
      .DEPTH(DEPTH)
  ) u_dfl (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .push_valid_i    (push),
      .push_ready_o    (push_ready),
      .push_i          ('{pool: chk_q.pool, base: chk_q.base, order: chk_q.order, epoch: '0}),
      .pop_valid_o     (pop_valid),
      .pop_ready_i     (pop_ready),
      .head_o          (head),
      .count_o         (count),
      .epoch_i         ('0),
      .older_inflight_i(older_inflight)
  );

  ilx_alloc_acl_pend #(
      .DEPTH    (DEPTH),
      .NUM_REL  (NUM_REL),
      .POOL_BASE(POOL_BASE)
  ) u_pend (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_pool_i(chk_q.pool),
      .push_base_i(chk_q.base),
      .room_o     (pend_room),
      .pop_i      (pop),
      .pop_pool_i (head.pool),
      .rel_done_i (rel_done),
      .cmp_en_i   (chk_busy_q),
      .cmp_pool_i (chk_q.pool),
      .cmp_base_i (chk_q.base),
      .cmp_hit_o  (chk_dup)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_busy_q <= 1'b0;
      chk_age_q <= 1'b0;
      chk_q <= '0;
    end else if (req_valid && chk_ready) begin
      chk_busy_q <= 1'b1;
      chk_age_q <= 1'b0;
      chk_q <= '{pool: req_pool, base: req_base, order: req_order};
    end else if (chk_busy_q) begin
      chk_busy_q <= ~chk_done;
      chk_age_q  <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pools: one release at a time, its entry and its list slot (the list's own pointer)
  // ---------------------------------------------------------------------------
  logic                        rel_busy_q [NUM_REL];
  ilx_fv_block_t               rel_entry_q[NUM_REL];
  logic          [  PTR_W-1:0] rel_idx_q  [NUM_REL];
  logic          [        3:0] rel_age_q  [NUM_REL];  // cycles since the pop
  logic          [NUM_REL-1:0] rel_ready;
  logic          [NUM_REL-1:0] head_to;

  always_comb begin
    pop_ready = 1'b0;
    for (int q = 0; q < NUM_REL; q++) begin
      rel_ready[q] = rel_take[q] & ~rel_busy_q[q];
      head_to[q]   = head.pool == POOL_W'(POOL_BASE + q);
      if (head_to[q]) pop_ready = rel_ready[q];
      rel_done[q] = rel_end[q] & rel_busy_q[q];
    end
  end
  assign pop = pop_valid & pop_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_REL; q++) begin
        rel_busy_q[q]  <= 1'b0;
        rel_entry_q[q] <= '0;
        rel_idx_q[q]   <= '0;
        rel_age_q[q]   <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_REL; q++) begin
        if (pop && head_to[q]) begin
          rel_busy_q[q]  <= 1'b1;
          rel_entry_q[q] <= '{pool: head.pool, base: head.base, order: head.order};
          rel_idx_q[q]   <= u_dfl.rd_ptr_q;
          rel_age_q[q]   <= 4'd1;
        end else if (rel_done[q]) begin
          rel_busy_q[q] <= 1'b0;
        end else if (rel_busy_q[q]) begin
          rel_age_q[q] <= rel_age_q[q] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending blocks: the list's entries and the releases in flight
  // ---------------------------------------------------------------------------
  function automatic logic blocks_overlap(input ilx_fv_block_t a, input ilx_fv_block_t b);
    return a.pool == b.pool && 32'(a.base) < 32'(b.base) + (32'd1 << b.order) &&
        32'(b.base) < 32'(a.base) + (32'd1 << a.order);
  endfunction

  logic [DEPTH-1:0] in_list;
  logic [DEPTH-1:0] rel_held;
  ilx_fv_block_t list_block[DEPTH];
  logic chk_match;  // a pending block has the check's pool and base
  logic chk_overlap;  // a pending block overlaps the checked one
  logic map_disjoint;  // the check's block is each pending one or apart

  always_comb begin
    chk_match = 1'b0;
    chk_overlap = 1'b0;
    map_disjoint = 1'b1;
    rel_held = '0;
    for (int k = 0; k < DEPTH; k++) begin
      in_list[k] = (32'(k) + DEPTH - 32'(u_dfl.rd_ptr_q)) % DEPTH < 32'(count);
      list_block[k] = '{
          pool: u_dfl.entries_q[k].pool,
          base: u_dfl.entries_q[k].base,
          order: u_dfl.entries_q[k].order
      };
      if (in_list[k]) begin
        chk_match |= list_block[k].pool == chk_q.pool && list_block[k].base == chk_q.base;
        chk_overlap |= blocks_overlap(list_block[k], chk_q);
        map_disjoint &= !blocks_overlap(list_block[k], chk_q) || list_block[k] == chk_q;
      end
    end
    for (int q = 0; q < NUM_REL; q++) begin
      if (rel_busy_q[q]) begin
        rel_held[rel_idx_q[q]] = 1'b1;
        chk_match |= rel_entry_q[q].pool == chk_q.pool && rel_entry_q[q].base == chk_q.base;
        chk_overlap |= blocks_overlap(rel_entry_q[q], chk_q);
        map_disjoint &= !blocks_overlap(rel_entry_q[q], chk_q) || rel_entry_q[q] == chk_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !first_q);
    // the check queues ACL pools only; the pool answers after the compare is registered
    if (req_valid) assume (32'(req_pool) >= POOL_BASE && 32'(req_pool) < POOL_BASE + NUM_REL);
    if (chk_busy_q && !chk_age_q) assume (!map_done);
    // a pending block is still allocated in the map, whose blocks are disjoint: a check that
    // passes names a pending block exactly or lies apart from it
    if (chk_done && map_ok) assume (map_disjoint);
    for (int q = 0; q < NUM_REL; q++) begin
      if (rel_busy_q[q] && 32'(rel_age_q[q]) >= REL_BOUND) assume (rel_end[q]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  ilx_acl_pend_t             last_rel_q;  // block of the latest release
  logic                      match_q;  // chk_match, registered as the slots' compare is
  logic          [DEPTH-1:0] valid_prev_q;
  logic          [DEPTH-1:0] own_clear_q;  // slots whose own release ended last cycle
  logic          [      3:0] room_wait_q;  // cycles with list room and the next slot taken
  logic          [DEPTH-1:0] own_clear;

  always_comb begin
    own_clear = '0;
    for (int q = 0; q < NUM_REL; q++) begin
      if (rel_done[q]) own_clear[rel_idx_q[q]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_rel_q <= '0;
      match_q <= 1'b0;
      valid_prev_q <= '0;
      own_clear_q <= '0;
      room_wait_q <= '0;
    end else begin
      for (int q = 0; q < NUM_REL; q++) begin
        if (rel_done[q]) last_rel_q <= '{pool: rel_entry_q[q].pool, base: rel_entry_q[q].base};
      end
      if (chk_busy_q) match_q <= chk_match;
      valid_prev_q <= u_pend.valid_q;
      own_clear_q  <= own_clear;
      room_wait_q  <= (push_ready && !pend_room) ? room_wait_q + 1'b1 : '0;
    end
  end

  // per-slot and per-pool invariants, gathered for one assertion each
  logic slot_entries_ok;
  logic rel_slots_ok;
  logic room_held;  // the next slot is held by a release in flight, for longer than the wait
  always_comb begin
    slot_entries_ok = 1'b1;
    rel_slots_ok = 1'b1;
    room_held = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (in_list[k]) begin
        slot_entries_ok &= u_pend.entries_q[k].pool == list_block[k].pool &&
            u_pend.entries_q[k].base == list_block[k].base &&
            32'(list_block[k].pool) >= POOL_BASE && 32'(list_block[k].pool) < POOL_BASE + NUM_REL;
      end
    end
    for (int q = 0; q < NUM_REL; q++) begin
      if (rel_busy_q[q]) begin
        rel_slots_ok &= u_pend.rel_slot_q[q] == rel_idx_q[q] && !in_list[rel_idx_q[q]] &&
            u_pend.entries_q[rel_idx_q[q]].pool == rel_entry_q[q].pool &&
            u_pend.entries_q[rel_idx_q[q]].base == rel_entry_q[q].base &&
            32'(rel_entry_q[q].pool) == POOL_BASE + q && 32'(rel_age_q[q]) <= REL_BOUND;
        for (int r = q + 1; r < NUM_REL; r++) begin
          rel_slots_ok &= !rel_busy_q[r] || rel_idx_q[r] != rel_idx_q[q];
        end
        room_held |= rel_idx_q[q] == u_dfl.wr_ptr_q && room_wait_q < rel_age_q[q];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // no accepted free overlaps a pending block
      a_free_once : assert (!push || !chk_overlap);
      // refused only while pending: a free of a block after its release is not refused
      if (chk_busy_q && chk_age_q) begin
        a_dup_pending : assert (!chk_dup || match_q);
        a_pending_dup : assert (!match_q || chk_dup);
      end
      // a push lands on a free slot; each slot clears at its own entry's release, no other
      a_push_free_slot : assert (!push || !u_pend.valid_q[u_pend.wr_ptr_q]);
      a_clear_own : assert ((valid_prev_q & ~u_pend.valid_q) == own_clear_q);
      // progress: a slot taken while the list has room frees within a release
      a_room_bound : assert (32'(room_wait_q) <= REL_BOUND);
      a_room_held : assert (!push_ready || pend_room || room_held);
      // invariants: slots one to one with the list's entries and the releases in flight
      a_ptrs : assert (u_pend.wr_ptr_q == u_dfl.wr_ptr_q && u_pend.rd_ptr_q == u_dfl.rd_ptr_q);
      a_list_ptrs : assert (32'(u_dfl.wr_ptr_q) == (32'(u_dfl.rd_ptr_q) + 32'(count)) % DEPTH);
      a_slots_match : assert (u_pend.valid_q == (in_list | rel_held));
      a_slot_entries : assert (slot_entries_ok);
      a_rel_slots : assert (rel_slots_ok);
      a_busy_room : assert (!chk_busy_q || (push_ready && pend_room));
      a_chk_pool :
      assert (!chk_busy_q || (32'(chk_q.pool) >= POOL_BASE && 32'(chk_q.pool) < POOL_BASE + NUM_REL));
      a_count : assert (32'(count) <= DEPTH);
`ifdef COVER
      // a repeated free refused; a block freed again after its release; the longest room wait
      c_refused : cover (chk_done && map_ok && chk_dup);
      c_freed_again :
      cover (push && last_rel_q.pool == chk_q.pool && last_rel_q.base == chk_q.base);
      c_room_wait : cover (32'(room_wait_q) == REL_BOUND);
`endif
    end
  end

endmodule
