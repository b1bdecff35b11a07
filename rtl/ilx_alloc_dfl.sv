// Deferred-free list: a FIFO of superseded blocks in epoch order. The head is
// offered for release once no key older than its epoch is in flight.
module ilx_alloc_dfl
  import ilx_pkg::*;
#(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         push_valid_i,
    output logic                         push_ready_o,
    input  ilx_dfl_entry_t               push_i,
    // head, valid only when releasable
    output logic                         pop_valid_o,
    input  logic                         pop_ready_i,
    output ilx_dfl_entry_t               head_o,
    output logic           [COUNT_W-1:0] count_o,
    input  logic           [EPOCH_W-1:0] epoch_i,
    input  logic                         older_inflight_i
);
  // Flop storage (at most 32 x 57 bits), reset: the head's pool and epoch feed
  // the release handshake even while the list is empty.
  ilx_dfl_entry_t               entries_q[DEPTH];
  logic           [  PTR_W-1:0] wr_ptr_q;
  logic           [  PTR_W-1:0] rd_ptr_q;
  logic           [COUNT_W-1:0] count_q;
  logic                         push;
  logic                         pop;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready_o = count_q != COUNT_W'(DEPTH);
  assign push = push_valid_i & push_ready_o;
  assign head_o = entries_q[rd_ptr_q];
  // Release rule: the epoch has moved past the entry's, or no key older than
  // the current epoch is in flight (under V2 that covers every older key).
  assign pop_valid_o = (count_q != '0) & ((epoch_i != head_o.epoch) | ~older_inflight_i);
  assign pop = pop_valid_o & pop_ready_i;
  assign count_o = count_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DEPTH; i++) entries_q[i] <= '0;
    end else if (push) begin
      entries_q[wr_ptr_q] <= push_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= ptr_next(wr_ptr_q);
      if (pop) rd_ptr_q <= ptr_next(rd_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

endmodule
