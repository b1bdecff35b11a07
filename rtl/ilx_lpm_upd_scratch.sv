// Scratch block tracking of the route engine: a pool's scratch is busy from
// the write that takes it out of reach until no key older than that write's
// epoch is in flight; a delete builds in scratch only while it is not busy.
module ilx_lpm_upd_scratch
  import ilx_pkg::*;
#(
    parameter int unsigned POOLS = NUM_LPM_POOLS,
    parameter int unsigned IDX_W = $clog2(POOLS)
) (
    input  logic               clk,
    input  logic               rst_ni,
    // scratch of mark_pool_i went out of reach in epoch mark_epoch_i
    input  logic               mark_valid_i,
    input  logic [  IDX_W-1:0] mark_pool_i,
    input  logic [EPOCH_W-1:0] mark_epoch_i,
    input  logic [EPOCH_W-1:0] epoch_i,
    input  logic               older_inflight_i,
    output logic [  POOLS-1:0] busy_o
);

  logic [  POOLS-1:0] busy_q;
  logic [EPOCH_W-1:0] epoch_q[POOLS];

  // Same release rule as the deferred-free list: the epoch moved on (V2: no
  // key older than the mark is left), or no older key is in flight at all.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int p = 0; p < POOLS; p++) begin
        if (mark_valid_i && (mark_pool_i == IDX_W'(p))) begin
          busy_q[p] <= 1'b1;
        end else if (busy_q[p] && ((epoch_i != epoch_q[p]) || !older_inflight_i)) begin
          busy_q[p] <= 1'b0;
        end
      end
    end
  end

  // The epoch is read only while busy.
  for (genvar p = 0; p < POOLS; p++) begin : g_epoch
    always_ff @(posedge clk) begin
      if (mark_valid_i && (mark_pool_i == IDX_W'(p))) begin
        epoch_q[p] <= mark_epoch_i;
      end
    end
  end

  assign busy_o = busy_q;

endmodule
