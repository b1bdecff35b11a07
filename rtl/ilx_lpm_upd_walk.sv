// Flush walk: after the drain, walks a detached trie depth first through the
// node update ports and frees every block it can read (immediate FREE: no key
// can reach the trie any more). Runs in the background of later commands.
module ilx_lpm_upd_walk
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
#(
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input logic clk,
    input logic rst_ni,
    input logic start_i,
    input logic [NODE_PTR_W-1:0] root_i,
    input logic af_i,
    input logic [EPOCH_W-1:0] epoch_i,  // epoch of the flush write
    input logic [EPOCH_W-1:0] cur_epoch_i,
    input logic older_inflight_i,
    output logic busy_o,
    // node reads, one at a time, in bank node_bank_o
    output ilx_node_upd_req_t node_req_o,
    output logic [LEVEL_W-1:0] node_bank_o,
    input logic node_ack_i,
    input ilx_node_upd_rsp_t node_rsp_i[LEVELS],
    // immediate frees
    output logic free_valid_o,
    input logic free_ready_i,
    output logic [POOL_W-1:0] free_pool_o,
    output ilx_alloc_req_t free_req_o,
    // an array left in a retired scratch block is not freed: scratch is back
    output logic [NUM_LPM_POOLS-1:0] scratch_met_o,
    // an unreadable node word: the blocks below it stay allocated
    output logic lost_inc_o
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_DRAIN,
    W_NEXT,
    W_READ,
    W_WAIT,
    W_COUNT,
    W_SUM,
    W_FREE_RES,
    W_DESCEND,
    W_FREE_ARR,
    W_POP
  } walk_state_e;

  localparam int unsigned LAT_W = $clog2(UPD_RD_LAT + 1);
  localparam logic [BLOCK_PTR_W-1:0] NodeScratch = scratch_base(NODE_DEPTH);
  localparam logic [BLOCK_PTR_W-1:0] ResScratch = result_scratch_base(RESULT_DEPTH);

  walk_state_e                        state_q;
  walk_state_e                        state_d;
  logic              [   EPOCH_W-1:0] epoch_q;
  logic                               af_q;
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
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_node_upd_rsp_t                  rsp;  // valid implied by the ack timing
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp = node_rsp_i[level_q];
  assign drained = (cur_epoch_i != epoch_q) || !older_inflight_i;
  assign at_bottom = af_q ? (level_q == LEVEL_W'(LEVELS - 1)) : (level_q == LEVEL_W'(V4_LEVELS - 1));

  always_comb begin
    state_d = state_q;
    case (state_q)
      W_IDLE:     if (start_i) state_d = W_DRAIN;
      W_DRAIN:    if (drained) state_d = W_NEXT;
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
      W_POP:      state_d = (level_q == '0) ? W_IDLE : W_NEXT;
      default:    state_d = W_IDLE;
    endcase
  end

  logic descend;
  assign descend = (state_q == W_DESCEND) && (node_q.ext_bitmap != '0) && !at_bottom;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= W_IDLE;
      level_q <= '0;
      lat_q   <= '0;
      epoch_q <= '0;
      af_q    <= 1'b0;
      for (int k = 0; k < LEVELS; k++) begin
        base_q[k]  <= '0;
        count_q[k] <= '0;
        index_q[k] <= '0;
      end
    end else begin
      state_q <= state_d;
      if (state_q == W_IDLE && start_i) begin
        epoch_q    <= epoch_i;
        af_q       <= af_i;
        level_q    <= '0;
        base_q[0]  <= root_i;
        count_q[0] <= 7'd1;
        index_q[0] <= '0;
      end
      if (state_q == W_READ && node_ack_i) begin
        lat_q <= LAT_W'(UPD_RD_LAT - 1);
      end else if (state_q == W_WAIT && lat_q != '0) begin
        lat_q <= lat_q - 1'b1;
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
    node_req_o       = '0;
    node_req_o.valid = (state_q == W_READ);
    node_req_o.addr  = base_q[level_q] | NODE_PTR_W'(index_q[level_q]);
  end
  assign node_bank_o = level_q;

  // Result array of the node just read, or the array finished at this level.
  assign free_step = ((state_q == W_FREE_RES) && (entries_q != '0)) || (state_q == W_FREE_ARR);
  assign free_in_scratch = (free_pool_o == POOL_W'(POOL_RESULT)) ? (free_req_o.base >= ResScratch) :
      (free_req_o.base >= NodeScratch);
  assign free_valid_o = free_step && !free_in_scratch;
  always_comb begin
    scratch_met_o = '0;
    scratch_met_o[free_pool_o[LPM_POOL_W-1:0]] = free_step && free_in_scratch;
  end
  always_comb begin
    free_req_o    = '0;
    free_req_o.op = ALLOC_OP_FREE;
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

  assign lost_inc_o = (state_q == W_WAIT) && (lat_q == '0) && rsp.ecc_uncorr;
  assign busy_o     = (state_q != W_IDLE);

endmodule
