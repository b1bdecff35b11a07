// Route engine allocator batch: one request per route pool, all in parallel;
// tracks the requests to present, the responses awaited and the blocks held,
// and keeps each pool's block base (allocated, or the scratch block).
module ilx_lpm_upd_pools
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
#(
    parameter int unsigned NODE_DEPTH   = DEF_NODE_DEPTH,
    parameter int unsigned RESULT_DEPTH = DEF_RESULT_DEPTH
) (
    input logic clk,
    input logic rst_ni,
    // batches: one at a time, each started only once the last is idle
    input logic alloc_start_i,  // allocate in the pools of alloc_mask_i
    input logic [NUM_LPM_POOLS-1:0] alloc_mask_i,
    input logic [NUM_LPM_POOLS-1:0][ORDER_W-1:0] alloc_order_i,
    input logic free_start_i,  // give back every block held
    input logic clear_held_i,  // blocks held are made reachable, or the command is over
    input logic scratch_take_i,  // pool scratch_pool_i builds in its scratch block
    input logic [LPM_POOL_W-1:0] scratch_pool_i,
    output logic idle_o,
    output logic fail_o,  // an allocation of the batch failed
    output logic [BLOCK_PTR_W-1:0] base_o[NUM_LPM_POOLS],
    // allocator, command side of pools 0..11
    output logic alloc_valid_o[NUM_LPM_POOLS],
    input logic alloc_ready_i[NUM_LPM_POOLS],
    output ilx_alloc_req_t alloc_req_o[NUM_LPM_POOLS],
    input logic alloc_rsp_valid_i[NUM_LPM_POOLS],
    input ilx_alloc_rsp_t alloc_rsp_i[NUM_LPM_POOLS]
);

  logic [NUM_LPM_POOLS-1:0] pool_pend_q;
  logic [NUM_LPM_POOLS-1:0] pool_wait_q;
  logic [NUM_LPM_POOLS-1:0] pool_held_q;
  ilx_alloc_op_e pool_op_q;
  logic pool_fail_q;
  logic [BLOCK_PTR_W-1:0] base_q[NUM_LPM_POOLS];

  assign idle_o = (pool_pend_q == '0) && (pool_wait_q == '0);
  assign fail_o = pool_fail_q;
  assign base_o = base_q;

  for (genvar p = 0; p < NUM_LPM_POOLS; p++) begin : g_pool
    localparam logic [BLOCK_PTR_W-1:0] Scratch = (p == POOL_RESULT) ? result_scratch_base(
        RESULT_DEPTH
    ) : scratch_base(
        node_bank_depth(NODE_DEPTH, p)
    );

    assign alloc_valid_o[p]     = pool_pend_q[p];
    assign alloc_req_o[p].op    = pool_op_q;
    assign alloc_req_o[p].order = alloc_order_i[p];
    assign alloc_req_o[p].base  = base_q[p];

    always_ff @(posedge clk) begin
      if (alloc_rsp_valid_i[p] && pool_wait_q[p] && (pool_op_q == ALLOC_OP_ALLOC) &&
          (alloc_rsp_i[p].status == ALLOC_OK)) begin
        base_q[p] <= alloc_rsp_i[p].base;
      end else if (scratch_take_i && (scratch_pool_i == LPM_POOL_W'(p))) begin
        base_q[p] <= Scratch;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_pend_q <= '0;
      pool_wait_q <= '0;
      pool_held_q <= '0;
      pool_op_q   <= ALLOC_OP_ALLOC;
      pool_fail_q <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        if (alloc_valid_o[p] && alloc_ready_i[p]) begin
          pool_pend_q[p] <= 1'b0;
          pool_wait_q[p] <= 1'b1;
        end
        if (alloc_rsp_valid_i[p] && pool_wait_q[p]) begin
          pool_wait_q[p] <= 1'b0;
          if (pool_op_q == ALLOC_OP_ALLOC) begin
            if (alloc_rsp_i[p].status == ALLOC_OK) pool_held_q[p] <= 1'b1;
            else pool_fail_q <= 1'b1;
          end else begin
            pool_held_q[p] <= 1'b0;
          end
        end
      end
      if (alloc_start_i) begin
        pool_pend_q <= alloc_mask_i;
        pool_op_q   <= ALLOC_OP_ALLOC;
        pool_fail_q <= 1'b0;
      end
      if (free_start_i) begin
        pool_pend_q <= pool_held_q;
        pool_op_q   <= ALLOC_OP_FREE;
      end
      if (clear_held_i) begin
        pool_held_q <= '0;
      end
    end
  end

endmodule
