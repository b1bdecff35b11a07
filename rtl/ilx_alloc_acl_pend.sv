// Pending ACL frees: one {pool, base} slot per ACL deferred-free list entry, held from the
// accepted check to that entry's release map write, and the check's compare against them.
module ilx_alloc_acl_pend
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter  int unsigned DEPTH     = ACL_DFL_DEPTH,  // entries of the ACL list
    parameter  int unsigned NUM_REL   = NUM_ACL_POOLS,  // pools that take the list's releases
    parameter  int unsigned POOL_BASE = NUM_LPM_POOLS,  // pool id of rel_done_i[0]
    localparam int unsigned PTR_W     = $clog2(DEPTH)
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    // list push: the checked block, stored in the slot of the list's new tail entry
    input  logic                   push_i,
    input  logic [     POOL_W-1:0] push_pool_i,
    input  logic [BLOCK_PTR_W-1:0] push_base_i,
    // the slot of the next push is free
    output logic                   room_o,
    // list pop: the head entry goes to pool pop_pool_i
    input  logic                   pop_i,
    input  logic [     POOL_W-1:0] pop_pool_i,
    // a release's map write, per pool
    input  logic [    NUM_REL-1:0] rel_done_i,
    // check: block compared against every valid slot, registered while enabled
    input  logic                   cmp_en_i,
    input  logic [     POOL_W-1:0] cmp_pool_i,
    input  logic [BLOCK_PTR_W-1:0] cmp_base_i,
    output logic                   cmp_hit_o
);
  // Slot pointers follow the list's: a push always finds list room (checked at accept),
  // and pops are the list's own.
  ilx_acl_pend_t             entries_q   [  DEPTH];
  logic          [DEPTH-1:0] valid_q;
  logic          [PTR_W-1:0] wr_ptr_q;
  logic          [PTR_W-1:0] rd_ptr_q;
  logic          [PTR_W-1:0] rel_slot_q  [NUM_REL];  // slot of the release in flight per pool
  logic                      hit_q;
  logic          [DEPTH-1:0] valid_set;
  logic          [DEPTH-1:0] valid_clear;
  logic          [DEPTH-1:0] valid_en;
  logic          [DEPTH-1:0] hit;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign room_o = ~valid_q[wr_ptr_q];
  assign cmp_hit_o = hit_q;

  always_comb begin
    valid_set   = DEPTH'(push_i) << wr_ptr_q;
    valid_clear = '0;
    for (int q = 0; q < NUM_REL; q++) begin
      if (rel_done_i[q]) valid_clear[rel_slot_q[q]] = 1'b1;
    end
    // a push takes a free slot (room at accept), never one cleared now
    valid_en = valid_set | valid_clear;
    for (int k = 0; k < DEPTH; k++) begin
      hit[k] = valid_q[k] & (entries_q[k].pool == cmp_pool_i) & (entries_q[k].base == cmp_base_i);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < DEPTH; k++) entries_q[k] <= '0;
    end else if (push_i) begin
      entries_q[wr_ptr_q] <= '{pool: push_pool_i, base: push_base_i};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (valid_en[k]) valid_q[k] <= valid_set[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      for (int q = 0; q < NUM_REL; q++) rel_slot_q[q] <= '0;
    end else begin
      if (push_i) wr_ptr_q <= ptr_next(wr_ptr_q);
      if (pop_i) rd_ptr_q <= ptr_next(rd_ptr_q);
      for (int q = 0; q < NUM_REL; q++) begin
        if (pop_i && pop_pool_i == POOL_W'(POOL_BASE + q)) rel_slot_q[q] <= rd_ptr_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= 1'b0;
    end else if (cmp_en_i) begin
      hit_q <= |hit;
    end
  end

endmodule
