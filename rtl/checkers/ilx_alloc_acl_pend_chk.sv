// Assertions for ilx_alloc_acl_pend against a shadow of its pushes, pops and releases:
// slots one to one with the pending frees, each cleared by its own release, and the compare.
`ifndef SYNTHESIS
module ilx_alloc_acl_pend_chk
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter  int unsigned DEPTH     = ACL_DFL_DEPTH,
    parameter  int unsigned NUM_REL   = NUM_ACL_POOLS,
    parameter  int unsigned POOL_BASE = NUM_LPM_POOLS,
    localparam int unsigned PTR_W     = $clog2(DEPTH)
) (
    input logic                            clk,
    input logic                            rst_ni,
    input logic                            push_i,
    input logic          [     POOL_W-1:0] push_pool_i,
    input logic          [BLOCK_PTR_W-1:0] push_base_i,
    input logic                            room_o,
    input logic                            pop_i,
    input logic          [     POOL_W-1:0] pop_pool_i,
    input logic          [    NUM_REL-1:0] rel_done_i,
    input logic                            cmp_en_i,
    input logic          [     POOL_W-1:0] cmp_pool_i,
    input logic          [BLOCK_PTR_W-1:0] cmp_base_i,
    input logic                            cmp_hit_o,
    // internal
    input ilx_acl_pend_t                   entries_q  [  DEPTH],
    input logic          [      DEPTH-1:0] valid_q,
    input logic          [      PTR_W-1:0] wr_ptr_q,
    input logic          [      PTR_W-1:0] rd_ptr_q,
    input logic          [      PTR_W-1:0] rel_slot_q [NUM_REL]
);
  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  // Shadow: pushed blocks in list order, then per pool the one popped to it until its
  // release is done.
  ilx_acl_pend_t               queued       [      $];
  ilx_acl_pend_t               releasing    [NUM_REL];
  logic          [NUM_REL-1:0] releasing_on;
  ilx_acl_pend_t               push_entry;
  logic          [NUM_REL-1:0] pop_to;
  assign push_entry = '{pool: push_pool_i, base: push_base_i};

  always_comb begin
    for (int q = 0; q < NUM_REL; q++) pop_to[q] = pop_i && pop_pool_i == POOL_W'(POOL_BASE + q);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queued.delete();
      releasing_on <= '0;
    end else begin
      for (int q = 0; q < NUM_REL; q++) begin
        if (rel_done_i[q]) releasing_on[q] <= 1'b0;
        if (pop_to[q] && queued.size() != 0) begin
          releasing[q] <= queued[0];
          releasing_on[q] <= 1'b1;
        end
      end
      if (pop_i && queued.size() != 0) void'(queued.pop_front());
      if (push_i) queued.push_back(push_entry);
    end
  end

  // Slots against the shadow: list entry i in slot rd + i, each release in flight in its
  // recorded slot, no other slot valid; the compare's answer; the slots each release clears.
  logic             slots_match;
  logic             shadow_hit;
  logic [DEPTH-1:0] own_clear;
  always_comb begin
    logic [DEPTH-1:0] held;
    held = '0;
    slots_match = 1'b1;
    shadow_hit = 1'b0;
    own_clear = '0;
    foreach (queued[i]) begin
      logic [PTR_W-1:0] slot;
      slot = PTR_W'((32'(rd_ptr_q) + i) % DEPTH);
      held[slot] = 1'b1;
      slots_match &= valid_q[slot] && entries_q[slot] == queued[i];
      shadow_hit |= queued[i].pool == cmp_pool_i && queued[i].base == cmp_base_i;
    end
    for (int q = 0; q < NUM_REL; q++) begin
      if (releasing_on[q]) begin
        slots_match &= !held[rel_slot_q[q]] && valid_q[rel_slot_q[q]] &&
            entries_q[rel_slot_q[q]] == releasing[q];
        held[rel_slot_q[q]] = 1'b1;
        shadow_hit |= releasing[q].pool == cmp_pool_i && releasing[q].base == cmp_base_i;
        if (rel_done_i[q]) own_clear[rel_slot_q[q]] = 1'b1;
      end
    end
    slots_match &= valid_q == held;
  end

  // Ports: the list pops only what it holds, a pool takes one release at a time, a release
  // ends only one popped to it, and a push comes with room.
  m_pop_queued :
  assert property (pop_i |-> queued.size() != 0);
  m_pop_pool :
  assert property (pop_i |-> 32'(pop_pool_i) >= POOL_BASE && 32'(pop_pool_i) < POOL_BASE + NUM_REL);
  for (genvar q = 0; q < NUM_REL; q++) begin : g_rel
    m_pop_pool_idle :
    assert property (pop_to[q] |-> !releasing_on[q]);
    m_rel_done_popped :
    assert property (rel_done_i[q] |-> releasing_on[q]);
  end
  a_push_free_slot :
  assert property (push_i |-> room_o && !valid_q[wr_ptr_q]);
  // The popped slot holds the list head; slots one to one with the pending frees.
  a_pop_head :
  assert property (pop_i && queued.size() != 0 |-> valid_q[rd_ptr_q] &&
      entries_q[rd_ptr_q] == queued[0]);
  a_slots_match :
  assert property (slots_match);
  // A slot clears at its own entry's release and at no other time.
  a_clear_own :
  assert property (1'b1 |=> (($past(valid_q) & ~valid_q) == $past(own_clear)));
  // The registered compare answers whether the block was pending.
  a_hit :
  assert property (cmp_en_i |=> cmp_hit_o == $past(shadow_hit));
endmodule

bind ilx_alloc_acl_pend ilx_alloc_acl_pend_chk #(
    .DEPTH    (DEPTH),
    .NUM_REL  (NUM_REL),
    .POOL_BASE(POOL_BASE)
) u_ilx_alloc_acl_pend_chk (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .push_pool_i(push_pool_i),
    .push_base_i(push_base_i),
    .room_o     (room_o),
    .pop_i      (pop_i),
    .pop_pool_i (pop_pool_i),
    .rel_done_i (rel_done_i),
    .cmp_en_i   (cmp_en_i),
    .cmp_pool_i (cmp_pool_i),
    .cmp_base_i (cmp_base_i),
    .cmp_hit_o  (cmp_hit_o),
    .entries_q  (entries_q),
    .valid_q    (valid_q),
    .wr_ptr_q   (wr_ptr_q),
    .rd_ptr_q   (rd_ptr_q),
    .rel_slot_q (rel_slot_q)
);
`endif
