// Assertions for ilx_alloc_pool and its superblock side against a shadow of the
// allocated blocks: no block handed out twice, none lost, exact frees only,
// claims of free blocks only, superblocks out of use left alone, a rebuild
// leaves the reset map, ACL repair claims only under rebuild, FREE_WORDS counts
// superblocks in use.
`ifndef SYNTHESIS
// The shadow works in integer word addresses; narrower port fields widen into
// them and index the per-word arrays.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module ilx_alloc_pool_chk
  import ilx_pkg::*;
  import ilx_alloc_pkg::*;
#(
    parameter int unsigned DEPTH         = 1024,
    parameter int unsigned POOL_ID       = 0,
    parameter bit          SCRATCH_EN    = 1'b0,
    parameter int unsigned SCRATCH_BASE  = 0,
    parameter int unsigned SCRATCH_ORDER = 0,
    parameter bit          ACL_EN        = 1'b0
) (
    input logic clk,
    input logic rst_ni,
    input logic rebuild_i,
    input logic rebuild_busy_o,
    input logic req_valid_i,
    input logic req_ready_o,
    input ilx_alloc_req_t req_i,
    input logic rsp_valid_o,
    input ilx_alloc_rsp_t rsp_o,
    input logic pending_i,
    input logic rel_valid_i,
    input logic rel_ready_o,
    input logic [BLOCK_PTR_W-1:0] rel_base_i,
    input logic [ORDER_W-1:0] rel_order_i,
    input logic rel_done_o,
    input logic chk_valid_i,
    input logic chk_ready_o,
    input logic [BLOCK_PTR_W-1:0] chk_base_i,
    input logic [ORDER_W-1:0] chk_order_i,
    input logic chk_rsp_valid_o,
    input logic chk_rsp_ok_o,
    input logic chk_rsp_ecc_o,
    input logic map_ce_o,
    input logic map_we_o,
    input logic [$clog2(DEPTH/SB_WORDS)-1:0] map_addr_o,
    input logic [MAP_DATA_W-1:0] map_wdata_o,
    input logic [FREE_WORDS_W-1:0] free_words_o,
    input logic init_done_o,
    input logic busy_o,
    input logic ecc_valid,
    input logic ecc_uncorr,
    input logic [5:0] ecc_ram_id,
    input logic [ECC_ADDR_W-1:0] ecc_addr,
    // internal
    input logic ok_q,
    input logic park_q,
    input ilx_map_word_t map_q,
    input logic sweeping,
    input logic sweep_start,
    input logic retry_set,
    input logic alloc_op,  // operation in flight is an alloc
    input logic [DEPTH/SB_WORDS-1:0] out_of_use_q,
    input logic [DEPTH/SB_WORDS-1:0] rebuilt_q,
    input logic acl_open_q,
    input logic recount_q,
    input logic recount_set,
    input logic scan_go,
    input logic scanning,  // scan, drain or end stage
    input logic scan_done,
    input logic [1:0] scan_mode_q,  // 0 take, 1 count, 2 return
    input logic rb_write  // write-back of an ACL claim into a superblock under rebuild
);
  localparam int unsigned NUM_SB = DEPTH / SB_WORDS;
  localparam int unsigned SB_W = $clog2(NUM_SB);
  localparam int unsigned RESERVED = SCRATCH_EN ? (1 << SCRATCH_ORDER) : 0;
  localparam int unsigned OP_LAT = 9;  // accept to response
  localparam int unsigned OP_PERIOD = OP_LAT + 1;
  // A waiting source gets in after the current operation and, round robin,
  // at most the two other sources' operations.
  localparam int unsigned ACCEPT_BOUND = 3 * OP_PERIOD;

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  // ---------------------------------------------------------------------------
  // Shadow: start word -> order of each allocated block, per-word occupancy
  // ---------------------------------------------------------------------------
  logic                          occ_s                                             [DEPTH];
  logic                          start_s                                           [DEPTH];
  logic        [    ORDER_W-1:0] order_s                                           [DEPTH];
  logic        [     NUM_SB-1:0] dead_s;  // out of use after an uncorrectable read
  logic        [     NUM_SB-1:0] rb_s;  // under an open ACL repair
  logic                          open_s;
  logic                          stale_s;  // FREE_WORDS waits for a recount
  int unsigned                   used_s;
  int unsigned                   free_s;  // free words of the superblocks in use
  logic        [BLOCK_PTR_W-1:0] op_base;  // the port's request
  logic        [    ORDER_W-1:0] op_order;
  logic        [BLOCK_PTR_W-1:0] rel_base;  // the release or check in flight
  logic        [    ORDER_W-1:0] rel_order;
  logic                          rel_fire;

  assign rel_fire = rel_valid_i & rel_ready_o;

  // The port's operation kind, held from accept to response.
  ilx_alloc_op_e req_op;
  logic          req_op_alloc;
  logic          req_op_claim;
  logic          req_op_rb;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) req_op <= ALLOC_OP_ALLOC;
    else if (req_valid_i && req_ready_o) req_op <= req_i.op;
  end
  assign req_op_alloc = req_op == ALLOC_OP_ALLOC;
  assign req_op_claim = req_op == ALLOC_OP_CLAIM;
  assign req_op_rb = req_op == ALLOC_OP_RB_OPEN || req_op == ALLOC_OP_RB_END;

  // Free words of a superblock in the shadow. Out of line, with the shadow by
  // reference: Verilator would otherwise unroll it into every call site.
  function automatic int unsigned sb_free(const ref logic occ[DEPTH], input int unsigned sb);
    /*verilator no_inline_task*/
    int unsigned count;
    count = 0;
    for (int unsigned w = sb * SB_WORDS; w < (sb + 1) * SB_WORDS; w++) count += 32'(!occ[w]);
    return count;
  endfunction

  // Allocated words of the superblocks out of use.
  function automatic int unsigned dead_used();
    int unsigned count;
    count = 0;
    for (int unsigned sb = 0; sb < NUM_SB; sb++) begin
      if (dead_s[sb]) count += SB_WORDS - sb_free(occ_s, sb);
    end
    return count;
  endfunction

  // Free words of the superblocks under repair.
  function automatic int unsigned rb_free();
    int unsigned count;
    count = 0;
    for (int unsigned sb = 0; sb < NUM_SB; sb++) if (rb_s[sb]) count += sb_free(occ_s, sb);
    return count;
  endfunction

  // An aligned block inside the pool.
  function automatic bit valid_block(int unsigned base, int unsigned order);
    return order <= MAX_ORDER && base < DEPTH && (base & ((1 << order) - 1)) == 0;
  endfunction

  // The block's superblock is out of use (its map word was unreadable).
  function automatic bit block_dead(int unsigned base, int unsigned order);
    return valid_block(base, order) && dead_s[base/SB_WORDS];
  endfunction


  function automatic bit shadow_exact(int unsigned base, int unsigned order);
    if (base >= DEPTH || order > MAX_ORDER) return 1'b0;
    return start_s[base] && order_s[base] == ORDER_W'(order);
  endfunction

  function automatic bit shadow_free(int unsigned base, int unsigned order);
    if (base + (1 << order) > DEPTH) return 1'b0;
    for (int unsigned w = base; w < base + (1 << order); w++) if (occ_s[w]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit shadow_fit(int unsigned order);
    if (order > MAX_ORDER) return 1'b0;
    for (int unsigned base = 0; base < DEPTH; base += (1 << order)) begin
      if (!dead_s[base/SB_WORDS] && shadow_free(base, order)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < DEPTH; w++) begin
        occ_s[w]   <= 1'b0;
        start_s[w] <= 1'b0;
      end
      dead_s <= '0;
      rb_s <= '0;
      open_s <= 1'b0;
      stale_s <= 1'b0;
      used_s <= 0;
      free_s <= DEPTH - RESERVED;
      if (SCRATCH_EN) begin
        for (int unsigned w = SCRATCH_BASE; w < SCRATCH_BASE + (1 << SCRATCH_ORDER); w++) begin
          occ_s[w] <= 1'b1;
        end
        start_s[SCRATCH_BASE] <= 1'b1;
        order_s[SCRATCH_BASE] <= ORDER_W'(SCRATCH_ORDER);
      end
      op_base   <= '0;
      op_order  <= '0;
      rel_base  <= '0;
      rel_order <= '0;
    end else begin
      int unsigned free_next;
      free_next = free_s;
      // the port's request is held over a parked retry; a release or check
      // runs in between
      if (req_valid_i && req_ready_o) begin
        op_base  <= req_i.base;
        op_order <= req_i.order;
      end
      if (rel_fire) begin
        rel_base  <= rel_base_i;
        rel_order <= rel_order_i;
      end
      if (chk_valid_i && chk_ready_o) begin
        rel_base  <= chk_base_i;
        rel_order <= chk_order_i;
      end
      // an unreadable read: out of use (its free words leave FREE_WORDS at the
      // recount), or left out of the repair when it was under rebuild
      if (ecc_valid && ecc_uncorr) begin
        dead_s[ecc_addr[SB_W-1:0]] <= 1'b1;
        rb_s[ecc_addr[SB_W-1:0]]   <= 1'b0;
        if (!dead_s[ecc_addr[SB_W-1:0]]) begin
          free_next = free_next - sb_free(occ_s, ecc_addr[SB_W-1:0]);
          stale_s <= 1'b1;
        end
      end else if (scan_done && scan_mode_q == 2'd1) begin
        stale_s <= 1'b0;
      end
      if (rsp_valid_o && rsp_o.status == ALLOC_OK) begin
        if (req_op_alloc) begin
          for (int unsigned w = 0; w < (1 << op_order); w++) occ_s[rsp_o.base+w] <= 1'b1;
          start_s[rsp_o.base] <= 1'b1;
          order_s[rsp_o.base] <= op_order;
          used_s <= used_s + (1 << op_order);
          free_next = free_next - (1 << op_order);
        end else if (req_op_claim) begin
          for (int unsigned w = 0; w < (1 << op_order); w++) occ_s[op_base+w] <= 1'b1;
          start_s[op_base] <= 1'b1;
          order_s[op_base] <= op_order;
          used_s <= used_s + (1 << op_order);
          if (!ACL_EN) free_next = free_next - (1 << op_order);
        end else if (req_op == ALLOC_OP_RB_OPEN) begin
          // every superblock out of use is rewritten empty and put under rebuild
          for (int unsigned w = 0; w < DEPTH; w++) begin
            if (dead_s[w/SB_WORDS]) begin
              occ_s[w]   <= 1'b0;
              start_s[w] <= 1'b0;
            end
          end
          used_s <= used_s - dead_used();
          rb_s   <= dead_s;
          open_s <= 1'b1;
        end else if (req_op == ALLOC_OP_RB_END) begin
          dead_s <= dead_s & ~rb_s;
          rb_s   <= '0;
          open_s <= 1'b0;
          free_next = free_next + rb_free();
        end else begin
          for (int unsigned w = 0; w < (1 << op_order); w++) occ_s[op_base+w] <= 1'b0;
          start_s[op_base] <= 1'b0;
          used_s <= used_s - (1 << op_order);
          free_next = free_next + (1 << op_order);
        end
      end
      if (rel_done_o && ok_q) begin
        for (int unsigned w = 0; w < (1 << rel_order); w++) occ_s[rel_base+w] <= 1'b0;
        start_s[rel_base] <= 1'b0;
        used_s <= used_s - (1 << rel_order);
        free_next = free_next + (1 << rel_order);
      end
      free_s <= free_next;
      // rebuild: the map starts again from the reset map (nothing is in flight)
      if (sweep_start) begin
        for (int unsigned w = 0; w < DEPTH; w++) begin
          occ_s[w]   <= 1'b0;
          start_s[w] <= 1'b0;
        end
        dead_s  <= '0;
        stale_s <= 1'b0;
        used_s  <= 0;
        free_s  <= DEPTH - RESERVED;
        if (SCRATCH_EN) begin
          for (int unsigned w = SCRATCH_BASE; w < SCRATCH_BASE + (1 << SCRATCH_ORDER); w++) begin
            occ_s[w] <= 1'b1;
          end
          start_s[SCRATCH_BASE] <= 1'b1;
          order_s[SCRATCH_BASE] <= ORDER_W'(SCRATCH_ORDER);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties (also proved on a small pool by formal/alloc_pool_fv.sv)
  // ---------------------------------------------------------------------------
  logic alloc_ok_rsp;
  logic alloc_oom_rsp;
  logic free_rsp;
  logic free_ok_rsp;
  logic free_bad_rsp;
  logic claim_rsp;
  logic claim_ok_rsp;
  assign alloc_ok_rsp  = rsp_valid_o & req_op_alloc & (rsp_o.status == ALLOC_OK);
  assign alloc_oom_rsp = rsp_valid_o & req_op_alloc & (rsp_o.status != ALLOC_OK);
  assign free_rsp      = rsp_valid_o & ~req_op_alloc & ~req_op_claim & ~req_op_rb;
  assign free_ok_rsp   = free_rsp & (rsp_o.status == ALLOC_OK);
  assign free_bad_rsp  = free_rsp & (rsp_o.status != ALLOC_OK);
  assign claim_rsp     = rsp_valid_o & req_op_claim;
  assign claim_ok_rsp  = claim_rsp & (rsp_o.status == ALLOC_OK);

  // Never handed out twice: an allocated block is aligned, inside the pool,
  // in service and overlaps no allocated block.
  a_alloc_aligned :
  assert property (alloc_ok_rsp |-> (rsp_o.base & ((1 << op_order) - 1)) == 0 &&
      op_order <= MAX_ORDER && 32'(rsp_o.base) + (1 << op_order) <= DEPTH);
  a_alloc_no_overlap :
  assert property (alloc_ok_rsp |-> shadow_free(
      rsp_o.base, op_order
  ) && !dead_s[rsp_o.base/SB_WORDS]);
  a_alloc_not_rebuilt :
  assert property (alloc_ok_rsp |-> !rebuilt_q[rsp_o.base/SB_WORDS]);
  // Never lost: FREE_WORDS is the free words of the superblocks in use, once
  // the recount after a superblock went out of use is done.
  a_conservation :
  assert property (!stale_s && !(ecc_valid && ecc_uncorr) |-> 32'(free_words_o) == free_s);
  a_conservation_all :
  assert property (dead_s == '0 && !stale_s |-> 32'(free_words_o) + used_s + RESERVED == DEPTH);
  a_recount_pending :
  assert property (stale_s |-> recount_q || scanning || $past(ecc_valid) || busy_o);
  // Out of memory only when no aligned free block of the order is left in a
  // superblock in use (an unreadable map word makes the alloc pick again), and
  // never with deferred blocks of the pool still queued.
  a_oom_no_fit :
  assert property (alloc_oom_rsp |-> !shadow_fit(op_order));
  a_oom_status :
  assert property (alloc_oom_rsp |-> rsp_o.status == ALLOC_OOM);
  a_oom_not_pending :
  assert property (alloc_oom_rsp && op_order <= MAX_ORDER |-> !$past(pending_i));
  // Exact frees: a free is accepted exactly when it names an allocated block
  // in a superblock in use; one in a superblock out of use answers ALLOC_ECC.
  a_free_exact :
  assert property (free_ok_rsp |-> shadow_exact(
      op_base, op_order
  ) && !block_dead(
      op_base, op_order
  ));
  a_free_refused :
  assert property (free_bad_rsp |-> (rsp_o.status == ALLOC_ECC) == block_dead(
      op_base, op_order
  ) && (rsp_o.status == ALLOC_ECC || !shadow_exact(
      op_base, op_order
  )));
  a_release_exact :
  assert property (rel_done_o |-> ok_q == (shadow_exact(
      rel_base, rel_order
  ) && !block_dead(
      rel_base, rel_order
  )));
  a_check_exact :
  assert property (chk_rsp_valid_o |-> chk_rsp_ok_o == (shadow_exact(
      rel_base, rel_order
  ) && !block_dead(
      rel_base, rel_order
  )) && chk_rsp_ecc_o == block_dead(
      rel_base, rel_order
  ));
  // Claims: exactly the named block, only when all its words are free; in an
  // ACL pool only into a superblock under an open repair.
  function automatic bit block_rebuilt(int unsigned base, int unsigned order);
    return valid_block(base, order) && open_s && rb_s[base/SB_WORDS];
  endfunction
  if (ACL_EN) begin : g_acl_claim
    a_claim_free :
    assert property (claim_ok_rsp |-> block_rebuilt(
        op_base, op_order
    ) && shadow_free(
        op_base, op_order
    ));
    a_claim_refused :
    assert property (claim_rsp && !claim_ok_rsp |-> (rsp_o.status == ALLOC_ECC && open_s &&
        block_dead(
        op_base, op_order
    )) || (rsp_o.status == ALLOC_BAD_BLOCK && !(block_rebuilt(
        op_base, op_order
    ) && shadow_free(
        op_base, op_order
    ))));
    // ALLOC_ECC exactly for a superblock out of use and left out of the repair,
    // whether this claim read it unreadable or an earlier operation did
    a_claim_ecc :
    assert property (claim_rsp && open_s && valid_block(
        op_base, op_order
    ) |-> (rsp_o.status == ALLOC_ECC) == (dead_s[op_base/SB_WORDS] && !rb_s[op_base/SB_WORDS]));
    // repair steps: an open takes every superblock out of use, waits for the
    // deferred frees of the pool; an end returns the free words under repair
    a_rb_open_data :
    assert property (rsp_valid_o && req_op == ALLOC_OP_RB_OPEN && rsp_o.status == ALLOC_OK |->
        !open_s && 32'(rsp_o.base) == $countones(
        dead_s
    ));
    a_rb_end_data :
    assert property (rsp_valid_o && req_op == ALLOC_OP_RB_END && rsp_o.status == ALLOC_OK |->
        open_s && 32'(rsp_o.base) == rb_free());
    a_rb_refused :
    assert property (rsp_valid_o && req_op_rb && rsp_o.status != ALLOC_OK |->
        rsp_o.status == ALLOC_BAD_BLOCK && open_s == (req_op == ALLOC_OP_RB_OPEN));
    a_rb_open_no_pending :
    assert property (req_valid_i && req_ready_o && req_i.op == ALLOC_OP_RB_OPEN |-> !pending_i);
    // (a repair end drops them at its last cycle; a claim reading its word
    // unreadable drops one a cycle before its event)
    logic [NUM_SB-1:0] rb_now;
    always_comb begin
      rb_now = rb_s;
      if (ecc_valid && ecc_uncorr) rb_now[ecc_addr[SB_W-1:0]] = 1'b0;
    end
    a_rebuilt_flags :
    assert property (!(scanning && scan_mode_q != 2'd1) |-> rebuilt_q == rb_now &&
        acl_open_q == open_s);
    // (a repair end puts them back in use as its scan goes, flags drop at its end)
    a_rebuilt_out_of_use :
    assert property (!(scanning && scan_mode_q == 2'd2) |-> (rebuilt_q & ~out_of_use_q) == '0);
  end else begin : g_route_claim
    a_claim_free :
    assert property (claim_ok_rsp |-> valid_block(
        op_base, op_order
    ) && shadow_free(
        op_base, op_order
    ) && !block_dead(
        op_base, op_order
    ));
    a_claim_refused :
    assert property (claim_rsp && !claim_ok_rsp |-> (rsp_o.status == ALLOC_ECC) == block_dead(
        op_base, op_order
    ) && (rsp_o.status == ALLOC_ECC || (rsp_o.status == ALLOC_BAD_BLOCK && !(valid_block(
        op_base, op_order
    ) && shadow_free(
        op_base, op_order
    )))));
    a_no_repair :
    assert property (rsp_valid_o && req_op_rb |-> rsp_o.status == ALLOC_BAD_BLOCK);
    a_no_rebuilt :
    assert property (rebuilt_q == '0 && !acl_open_q);
  end
  // A refused free or claim writes nothing but a scrub of the same word; one
  // in a superblock out of use writes nothing.
  a_bad_free_no_change :
  assert property ((free_bad_rsp || (claim_rsp && !claim_ok_rsp) || (rel_done_o && !ok_q) ||
                    chk_rsp_valid_o) && map_we_o |-> map_wdata_o == map_q);
  a_ecc_no_write :
  assert property ((rsp_valid_o && rsp_o.status == ALLOC_ECC && !scanning) ||
      (chk_rsp_valid_o && chk_rsp_ecc_o && !scanning) || (rel_done_o && block_dead(
      rel_base, rel_order
  )) |-> !map_we_o);

  // Superblocks out of use: exactly those whose map word read unreadable since
  // the last sweep; never picked by an alloc, never written but by a sweep.
  logic [NUM_SB-1:0] dead_now;
  always_comb begin
    dead_now = dead_s;
    if (ecc_valid && ecc_uncorr) dead_now[ecc_addr[SB_W-1:0]] = 1'b1;
  end
  // (a repair end clears them as its scan goes)
  a_out_of_use_flags :
  assert property (!(scanning && scan_mode_q == 2'd2) |-> out_of_use_q == dead_now);
  a_pick_in_use :
  assert property (map_ce_o && !map_we_o && alloc_op && !sweeping && !scanning |->
      !out_of_use_q[map_addr_o]);
  a_no_write_out_of_use :
  assert property (map_ce_o && map_we_o && !sweeping && !scanning && !rb_write |->
      !out_of_use_q[map_addr_o]);
  a_rebuilt_write :
  assert property (map_ce_o && map_we_o && (scanning || rb_write) |-> out_of_use_q[map_addr_o] &&
      (rb_write ? rebuilt_q[map_addr_o] : map_wdata_o == '0));

  // Sweeps (reset and rebuild) write the reset map to every superblock in
  // order; a rebuild ends with that map, nothing out of use and a full count.
  int unsigned sweep_idx;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sweep_idx <= 0;
    else if (sweep_start) sweep_idx <= 0;
    else if (sweeping) sweep_idx <= sweep_idx + 1;
  end
  a_sweep_write :
  assert property (sweeping |-> map_ce_o && map_we_o && 32'(map_addr_o) == sweep_idx &&
      map_wdata_o == init_word(
      sweep_idx, SCRATCH_EN, SCRATCH_BASE, ORDER_W'(SCRATCH_ORDER)
  ));
  a_sweep_whole :
  assert property (sweeping && !$past(sweeping) |-> sweep_idx == 0);
  a_sweep_end :
  assert property (sweeping ##1 !sweeping |-> sweep_idx == NUM_SB);
  a_rebuild_map :
  assert property (rebuild_busy_o ##1 !rebuild_busy_o |-> out_of_use_q == '0 &&
      32'(free_words_o) == DEPTH - RESERVED && used_s == 0 && $past(
      sweeping
  ));
  a_rebuild_busy :
  assert property (rebuild_i |=> rebuild_busy_o [* (NUM_SB + 1)] ##1 !rebuild_busy_o);
  a_rebuild_init :
  assert property (rebuild_i |-> init_done_o);

  // Fixed latency, one operation at a time, responses one cycle long; an alloc
  // that met an unreadable map word picks again.
  a_rsp_latency :
  assert property (req_valid_i && req_ready_o && !scan_go |->
      ##OP_LAT(rsp_valid_o || park_q || recount_set));
  // a repair step answers at the end of its scan; an answer held for the
  // recount comes at its end
  logic late_s;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) late_s <= 1'b0;
    else if (recount_set && !alloc_op && !rel_done_o) late_s <= 1'b1;
    else if (rsp_valid_o || chk_rsp_valid_o) late_s <= 1'b0;
  end
  a_scan_rsp :
  assert property (scanning && (rsp_valid_o || chk_rsp_valid_o) |-> scan_done &&
      (scan_mode_q != 2'd1 || late_s));
  a_scan_end_rsp :
  assert property (scan_done && (scan_mode_q != 2'd1 || late_s) |-> rsp_valid_o || chk_rsp_valid_o);
  a_late_held :
  assert property (late_s |-> recount_q);
  a_retry_alloc :
  assert property (retry_set |-> alloc_op && out_of_use_q[map_addr_o] && !map_we_o);
  a_rel_latency :
  assert property (rel_fire |-> ##OP_LAT rel_done_o);
  a_chk_latency :
  assert property (chk_valid_i && chk_ready_o |-> ##OP_LAT(chk_rsp_valid_o || recount_set));
  a_one_source :
  assert property ($onehot0({req_valid_i && req_ready_o, rel_fire, chk_valid_i && chk_ready_o}));
  a_rsp_pulse :
  assert property (rsp_valid_o |=> !rsp_valid_o);
  a_ready_idle :
  assert property (req_ready_o || rel_ready_o || chk_ready_o |-> init_done_o);
  a_ecc_id :
  assert property (ecc_valid |-> ecc_ram_id == 6'(RAM_ID_MAP0 + POOL_ID) && 32'(ecc_addr) < NUM_SB);
  a_init_sticky :
  assert property (init_done_o |=> init_done_o);

  // Progress: a waiting release or check is taken within the bound, plus one
  // operation time per alloc picking again meanwhile (each takes a superblock
  // out of use, so at most NUM_SB of them).
  int unsigned rel_wait;
  int unsigned chk_wait;
  int unsigned rel_retries;
  int unsigned chk_retries;
  int unsigned rel_scans;  // cycles of scans meanwhile
  int unsigned chk_scans;
  logic        rel_waiting;
  logic        chk_waiting;
  assign rel_waiting = rel_valid_i & ~rel_ready_o & init_done_o;
  assign chk_waiting = chk_valid_i & ~chk_ready_o & init_done_o;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_wait <= 0;
      chk_wait <= 0;
      rel_retries <= 0;
      chk_retries <= 0;
      rel_scans <= 0;
      chk_scans <= 0;
    end else begin
      rel_scans <= rel_waiting ? rel_scans + 32'(scanning) : 0;
      chk_scans <= chk_waiting ? chk_scans + 32'(scanning) : 0;
      rel_wait <= rel_waiting ? rel_wait + 1 : 0;
      chk_wait <= chk_waiting ? chk_wait + 1 : 0;
      rel_retries <= rel_waiting ? rel_retries + 32'(retry_set) : 0;
      chk_retries <= chk_waiting ? chk_retries + 32'(retry_set) : 0;
    end
  end
  a_rel_accept_bound :
  assert property (rel_wait <= ACCEPT_BOUND + OP_PERIOD * rel_retries + rel_scans);
  a_chk_accept_bound :
  assert property (chk_wait <= ACCEPT_BOUND + OP_PERIOD * chk_retries + chk_scans);

  // Requesters hold a request until it is taken; a rebuild comes while the
  // pool is idle; no undefined opcode.
  m_rebuild_idle :
  assert property (rebuild_i |-> !busy_o && !rebuild_busy_o);
  m_req_op :
  assert property (req_valid_i |-> ACL_EN ?
      req_i.op inside {ALLOC_OP_ALLOC, ALLOC_OP_FREE, ALLOC_OP_CLAIM, ALLOC_OP_RB_OPEN,
                       ALLOC_OP_RB_END} :
      req_i.op inside {ALLOC_OP_ALLOC, ALLOC_OP_FREE, ALLOC_OP_CLAIM});
  m_req_held :
  assert property (req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i));
  m_rel_held :
  assert property (rel_valid_i && !rel_ready_o |=> rel_valid_i && $stable(
      {rel_base_i, rel_order_i}
  ));
  m_chk_held :
  assert property (chk_valid_i && !chk_ready_o |=> chk_valid_i && $stable(
      {chk_base_i, chk_order_i}
  ));
endmodule
// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND

bind ilx_alloc_pool ilx_alloc_pool_chk #(
    .DEPTH        (DEPTH),
    .POOL_ID      (POOL_ID),
    .SCRATCH_EN   (SCRATCH_EN),
    .SCRATCH_BASE (SCRATCH_BASE),
    .SCRATCH_ORDER(SCRATCH_ORDER),
    .ACL_EN       (ACL_EN)
) u_ilx_alloc_pool_chk (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .rebuild_i      (rebuild_i),
    .rebuild_busy_o (rebuild_busy_o),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready_o),
    .req_i          (req_i),
    .rsp_valid_o    (rsp_valid_o),
    .rsp_o          (rsp_o),
    .pending_i      (pending_i),
    .rel_valid_i    (rel_valid_i),
    .rel_ready_o    (rel_ready_o),
    .rel_base_i     (rel_base_i),
    .rel_order_i    (rel_order_i),
    .rel_done_o     (rel_done_o),
    .chk_valid_i    (chk_valid_i),
    .chk_ready_o    (chk_ready_o),
    .chk_base_i     (chk_base_i),
    .chk_order_i    (chk_order_i),
    .chk_rsp_valid_o(chk_rsp_valid_o),
    .chk_rsp_ok_o   (chk_rsp_ok_o),
    .chk_rsp_ecc_o  (chk_rsp_ecc_o),
    .map_ce_o       (map_ce_o),
    .map_we_o       (map_we_o),
    .map_addr_o     (map_addr_o),
    .map_wdata_o    (map_wdata_o),
    .free_words_o   (free_words_o),
    .init_done_o    (init_done_o),
    .busy_o         (busy_o),
    .ecc_valid      (ecc_o.valid),
    .ecc_uncorr     (ecc_o.uncorr),
    .ecc_ram_id     (ecc_o.ram_id),
    .ecc_addr       (ecc_o.addr),
    .ok_q           (ok_q),
    .park_q         (park_q),
    .map_q          (map_q),
    .sweeping       (stage_q == ST_SWEEP),
    .sweep_start    (sweep_start),
    .retry_set      (retry_set),
    .alloc_op       (op_kind_q == KIND_ALLOC),
    .out_of_use_q   (u_sb.out_of_use_q),
    .rebuilt_q      (u_sb.rebuilt_q),
    .acl_open_q     (acl_open_q),
    .recount_q      (recount_q),
    .recount_set    (recount_set),
    .scan_go        (scan_go),
    .scanning       (stage_q == ST_SCAN || stage_q == ST_SCAN_DRAIN || stage_q == ST_SCAN_END),
    .scan_done      (stage_q == ST_SCAN_END),
    .scan_mode_q    (u_sb.scan_mode_q),
    .rb_write       (stage_q == ST_WRITE && rb_read_q)
);
`endif
