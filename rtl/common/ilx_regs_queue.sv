// Small flop FIFO for the command queues and the command tlast stores of both blocks:
// push ready only when not full, head visible at pop_data_o.
module ilx_regs_queue #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,  // power of two
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o,
    output logic [CNT_W-1:0] count_o
);
  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = (count_q != CNT_W'(DEPTH));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = entry_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i & push_ready_o;
  assign pop = pop_valid_o & pop_ready_i;

  // Entries are data, not control: written before they are ever read.
  always_ff @(posedge clk) begin
    if (push) entry_q[wr_ptr_q] <= push_data_i;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= (DEPTH > 1) ? wr_ptr_q + PTR_W'(1) : '0;
      if (pop) rd_ptr_q <= (DEPTH > 1) ? rd_ptr_q + PTR_W'(1) : '0;
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end
endmodule
