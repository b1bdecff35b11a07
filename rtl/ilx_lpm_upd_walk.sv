// Trie walker: a flush walk frees a detached trie after the drain (immediate
// FREE: no key can reach it); a reclaim walk reads every VRF entry and claims
// each array of the live tries in the rebuilt allocator maps. Depth first.
module ilx_lpm_upd_walk
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
#(
    parameter int unsigned VRF_COUNT    = DEF_VRF_COUNT,
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input logic clk,
    input logic rst_ni,
    input logic start_i,
    input logic reclaim_i,  // with start: reclaim walk, else flush walk
    input logic [NODE_PTR_W-1:0] root_i,  // flush: old root of (vrf_i, af_i)
    input logic [VRF_W-1:0] vrf_i,
    input logic af_i,
    input logic [EPOCH_W-1:0] epoch_i,  // flush: epoch of the flush write
    input logic [EPOCH_W-1:0] cur_epoch_i,
    input logic older_inflight_i,
    output logic busy_o,  // also until every claim or free is answered
    // VRF entry reads (reclaim)
    output ilx_vrf_upd_req_t vrf_req_o,
    input logic vrf_ack_i,
    // valid is implied by the ack timing; a corrected entry needs nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_vrf_upd_rsp_t vrf_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // node reads, one at a time, in bank node_bank_o
    output ilx_node_upd_req_t node_req_o,
    output logic [LEVEL_W-1:0] node_bank_o,
    input logic node_ack_i,
    input ilx_node_upd_rsp_t node_rsp_i[LEVELS],
    // frees (flush) or claims (reclaim); responses of this walk's requests
    output logic free_valid_o,
    input logic free_ready_i,
    output logic [POOL_W-1:0] free_pool_o,
    output ilx_alloc_req_t free_req_o,
    input logic rsp_valid_i[NUM_LPM_POOLS],
    input ilx_alloc_rsp_t rsp_i[NUM_LPM_POOLS],
    // flush: an array left in a retired scratch block is not freed; scratch is back
    output logic [NUM_LPM_POOLS-1:0] scratch_met_o,
    // reclaim: words of the blocks claimed OK
    output logic [31:0] claim_words_o
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_DRAIN,
    W_VRF_READ,
    W_VRF_WAIT,
    W_VRF_NEXT,
    W_NEXT,
    W_READ,
    W_WAIT,
    W_COUNT,
    W_SUM,
    W_FREE_RES,
    W_DESCEND,
    W_FREE_ARR,
    W_POP,
    W_FINISH
  } walk_state_e;

  localparam int unsigned LAT_W = $clog2(UPD_RD_LAT + 1);
  localparam int unsigned VRF_ENTRIES = 2 * VRF_COUNT;

  walk_state_e                        state_q;
  walk_state_e                        state_d;
  logic                               reclaim_q;
  logic              [   EPOCH_W-1:0] epoch_q;
  ilx_route_ctx_t                     ctx_q;  // table walked: {vrf, af}
  logic              [   LEVEL_W-1:0] level_q;
  // One array per level on the current path: base, node count, next index.
  logic              [NODE_PTR_W-1:0] base_q                                  [LEVELS];
  logic              [     CNT_W-1:0] count_q                                 [LEVELS];
  logic              [     CNT_W-1:0] index_q                                 [LEVELS];
  logic              [     LAT_W-1:0] lat_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_node_t                          node_q;  // reserved bits carry nothing
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [           6:0] int_lo_q;
  logic              [           6:0] int_hi_q;
  logic              [           6:0] ext_count_q;
  logic              [     CNT_W-1:0] entries_q;
  logic                               drained;
  logic                               free_step;
  logic                               free_in_scratch;
  logic                               at_bottom;
  logic                               vrf_last;
  logic                               vrf_walk;
  logic                               rsp_pending;
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_node_upd_rsp_t                  rsp;  // valid implied by the ack timing
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp = node_rsp_i[level_q];
  assign drained = (cur_epoch_i != epoch_q) || !older_inflight_i;
  assign at_bottom = ctx_q.af ? (level_q == LEVEL_W'(LEVELS - 1)) :
      (level_q == LEVEL_W'(V4_LEVELS - 1));
  assign vrf_last = ({ctx_q.vrf, ctx_q.af} == (VRF_W + 1)'(VRF_ENTRIES - 1));
  // An unreadable entry is skipped with everything below it.
  assign vrf_walk = !vrf_rsp_i.ecc_uncorr && vrf_rsp_i.data.root_valid;

  always_comb begin
    state_d = state_q;
    case (state_q)
      W_IDLE:     if (start_i) state_d = reclaim_i ? W_VRF_READ : W_DRAIN;
      W_DRAIN:    if (drained) state_d = W_NEXT;
      W_VRF_READ: if (vrf_ack_i) state_d = W_VRF_WAIT;
      W_VRF_WAIT: if (lat_q == '0) state_d = vrf_walk ? W_NEXT : W_VRF_NEXT;
      W_VRF_NEXT: state_d = vrf_last ? W_FINISH : W_VRF_READ;
      W_NEXT:     state_d = (index_q[level_q] != count_q[level_q]) ? W_READ : W_FREE_ARR;
      W_READ:     if (node_ack_i) state_d = W_WAIT;
      W_WAIT: begin
        if (lat_q == '0) state_d = rsp.ecc_uncorr ? W_NEXT : W_COUNT;
      end
      W_COUNT:    state_d = W_SUM;
      W_SUM:      state_d = W_FREE_RES;
      W_FREE_RES: if ((entries_q == '0) || free_in_scratch || free_ready_i) state_d = W_DESCEND;
      W_DESCEND:  state_d = W_NEXT;
      W_FREE_ARR: if (free_in_scratch || free_ready_i) state_d = W_POP;
      W_POP: begin
        if (level_q != '0) state_d = W_NEXT;
        else state_d = reclaim_q ? W_VRF_NEXT : W_FINISH;
      end
      W_FINISH:   if (!rsp_pending) state_d = W_IDLE;
      default:    state_d = W_IDLE;
    endcase
  end

  logic descend;
  assign descend = (state_q == W_DESCEND) && (node_q.ext_bitmap != '0) && !at_bottom;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= W_IDLE;
      reclaim_q <= 1'b0;
      level_q   <= '0;
      lat_q     <= '0;
      epoch_q   <= '0;
      ctx_q     <= '0;
      for (int k = 0; k < LEVELS; k++) begin
        base_q[k]  <= '0;
        count_q[k] <= '0;
        index_q[k] <= '0;
      end
    end else begin
      state_q <= state_d;
      if (state_q == W_IDLE && start_i) begin
        reclaim_q  <= reclaim_i;
        epoch_q    <= epoch_i;
        ctx_q      <= reclaim_i ? '0 : {vrf_i, af_i};
        level_q    <= '0;
        base_q[0]  <= root_i;
        count_q[0] <= 7'd1;
        index_q[0] <= '0;
      end
      if ((state_q == W_READ && node_ack_i) || (state_q == W_VRF_READ && vrf_ack_i)) begin
        lat_q <= LAT_W'(UPD_RD_LAT - 1);
      end else if ((state_q == W_WAIT || state_q == W_VRF_WAIT) && lat_q != '0) begin
        lat_q <= lat_q - 1'b1;
      end
      // Reclaim: the root of the entry just read is the level-0 array.
      if (state_q == W_VRF_WAIT && lat_q == '0) begin
        level_q    <= '0;
        base_q[0]  <= NODE_PTR_W'(vrf_rsp_i.data.root_ptr);
        count_q[0] <= 7'd1;
        index_q[0] <= '0;
      end
      if (state_q == W_VRF_NEXT && !vrf_last) begin
        ctx_q <= ilx_route_ctx_t'({ctx_q.vrf, ctx_q.af} + 1'b1);
      end
      if (state_q == W_WAIT && lat_q == '0 && rsp.ecc_uncorr) begin
        index_q[level_q] <= index_q[level_q] + 1'b1;
      end
      if (state_q == W_DESCEND) begin
        if (descend) begin
          level_q               <= level_q + 1'b1;
          base_q[level_q+1'b1]  <= node_q.child_base;
          count_q[level_q+1'b1] <= ext_count_q;
          index_q[level_q+1'b1] <= '0;
        end else begin
          index_q[level_q] <= index_q[level_q] + 1'b1;
        end
      end
      if (state_q == W_POP && level_q != '0) begin
        level_q               <= level_q - 1'b1;
        index_q[level_q-1'b1] <= index_q[level_q-1'b1] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == W_WAIT && lat_q == '0) begin
      node_q <= rsp.data;
    end
    if (state_q == W_COUNT) begin
      int_lo_q    <= popcount64(node_q.int_bitmap[63:0]);
      int_hi_q    <= popcount64({2'b00, node_q.int_bitmap[INT_BM_W-1:64]});
      ext_count_q <= popcount64(node_q.ext_bitmap);
    end
    if (state_q == W_SUM) begin
      entries_q <= int_lo_q + int_hi_q;
    end
  end

  always_comb begin
    vrf_req_o       = '0;
    vrf_req_o.valid = (state_q == W_VRF_READ);
    vrf_req_o.addr  = {ctx_q.vrf, ctx_q.af};
  end

  always_comb begin
    node_req_o       = '0;
    node_req_o.valid = (state_q == W_READ);
    node_req_o.addr  = base_q[level_q] | NODE_PTR_W'(index_q[level_q]);
    node_req_o.ctx   = ctx_q;
  end
  assign node_bank_o = level_q;

  // Result array of the node just read, or the array finished at this level.
  // Arrays in scratch are not the allocator's blocks: neither freed nor claimed.
  assign free_step   = ((state_q == W_FREE_RES) && (entries_q != '0)) || (state_q == W_FREE_ARR);
  logic [BLOCK_PTR_W-1:0] pool_scratch[NUM_LPM_POOLS];  // scratch block base of each pool
  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_scratch
    assign pool_scratch[p] = (p == POOL_RESULT) ? result_scratch_base(
        RESULT_DEPTH
    ) : scratch_base(
        node_bank_depth(NODE_DEPTH, p)
    );
  end
  assign free_in_scratch = free_req_o.base >= pool_scratch[free_pool_o[LPM_POOL_W-1:0]];
  assign free_valid_o = free_step && !free_in_scratch;
  // A reclaim walk meets live arrays: scratch stays as it is.
  always_comb begin
    scratch_met_o = '0;
    scratch_met_o[free_pool_o[LPM_POOL_W-1:0]] = free_step && free_in_scratch && !reclaim_q;
  end
  always_comb begin
    free_req_o    = '0;
    free_req_o.op = reclaim_q ? ALLOC_OP_CLAIM : ALLOC_OP_FREE;
    if (state_q == W_FREE_ARR) begin
      free_pool_o      = POOL_W'(level_q);
      free_req_o.base  = BLOCK_PTR_W'(base_q[level_q]);
      free_req_o.order = node_order(count_q[level_q]);
    end else begin
      free_pool_o      = POOL_W'(POOL_RESULT);
      free_req_o.base  = node_q.result_base;
      free_req_o.order = result_order(entries_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Responses: one request per pool outstanding (the port holds the next; a
  // response comes at the earliest a cycle after the take, so order_q holds its
  // order). OK claims are registered, their words summed, then accumulated.
  // ---------------------------------------------------------------------------
  logic [NUM_LPM_POOLS-1:0] out_q;
  logic [      ORDER_W-1:0] order_q                                       [NUM_LPM_POOLS];
  logic [NUM_LPM_POOLS-1:0] claim_ok_q;
  logic [              9:0] cycle_words;  // at most 12 blocks of 64 words
  logic [              9:0] cycle_words_q;
  logic [             31:0] words_q;
  logic                     sum_pending_q;

  logic [NUM_LPM_POOLS-1:0] taken;
  always_comb begin
    cycle_words = '0;
    for (int p = 0; p < NUM_LPM_POOLS; p++) begin
      taken[p] = free_valid_o && free_ready_i && (free_pool_o == POOL_W'(p));
      if (claim_ok_q[p]) cycle_words = cycle_words + (10'd1 << order_q[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q         <= '0;
      claim_ok_q    <= '0;
      cycle_words_q <= '0;
      words_q       <= '0;
      sum_pending_q <= 1'b0;
      for (int p = 0; p < NUM_LPM_POOLS; p++) order_q[p] <= '0;
    end else begin
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        if (taken[p]) order_q[p] <= free_req_o.order;
        out_q[p] <= (out_q[p] || taken[p]) && !rsp_valid_i[p];
        claim_ok_q[p] <= rsp_valid_i[p] && reclaim_q && (rsp_i[p].status == ALLOC_OK);
      end
      cycle_words_q <= cycle_words;
      sum_pending_q <= (cycle_words != '0);
      if (state_q == W_IDLE && start_i) begin
        words_q <= '0;
      end else if (sum_pending_q) begin
        words_q <= words_q + 32'(cycle_words_q);
      end
    end
  end

  assign rsp_pending = (out_q != '0) || (claim_ok_q != '0) || sum_pending_q || (cycle_words != '0);
  assign claim_words_o = words_q;
  assign busy_o = (state_q != W_IDLE);

endmodule
