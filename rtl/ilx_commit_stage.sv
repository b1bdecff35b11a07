// ACL write staging for one bank: a queue of ACL_STAGE_DEPTH writes drained
// through the bank's write port, and the completion of the last write done.
module ilx_commit_stage
  import ilx_pkg::*;
#(
    parameter int unsigned DEPTH  = DEF_ACL_STAGE_DEPTH,
    parameter int unsigned ROW_W  = CUT_PTR_W,
    parameter int unsigned DATA_W = CUT_DATA_W
) (
    input  logic              clk,
    input  logic              rst_ni,
    // staged write from the command head
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ TAG_W-1:0] push_tag_i,
    input  logic [ ROW_W-1:0] push_addr_i,
    input  logic [DATA_W-1:0] push_data_i,
    // bank write port: request held until ack
    output logic              req_valid_o,
    output logic [ ROW_W-1:0] req_addr_o,
    output logic [DATA_W-1:0] req_data_o,
    input  logic              ack_i,
    // completion of a write now in memory
    output logic              done_valid_o,
    output logic [ TAG_W-1:0] done_tag_o,
    input  logic              done_take_i,
    // nothing queued and no completion waiting
    output logic              empty_o
);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [ROW_W-1:0]  addr;
    logic [DATA_W-1:0] data;
  } entry_t;

  entry_t             entries_q    [DEPTH];  // staging data: no reset
  logic   [PTR_W-1:0] head_q;
  logic   [PTR_W-1:0] tail_q;
  logic   [CNT_W-1:0] count_q;
  logic               done_valid_q;
  logic   [TAG_W-1:0] done_tag_q;
  logic               push;
  logic               pop;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready_o = (32'(count_q) < DEPTH);
  assign push = push_valid_i && push_ready_o;
  // One write at a time in flight to the bank: the next is presented only once
  // the previous completion has been taken.
  assign req_valid_o = (count_q != '0) && !done_valid_q;
  assign req_addr_o = entries_q[head_q].addr;
  assign req_data_o = entries_q[head_q].data;
  assign pop = req_valid_o && ack_i;

  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[tail_q] <= '{tag: push_tag_i, addr: push_addr_i, data: push_data_i};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      done_valid_q <= 1'b0;
    end else begin
      if (push) tail_q <= ptr_next(tail_q);
      if (pop) head_q <= ptr_next(head_q);
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      if (pop) done_valid_q <= 1'b1;
      else if (done_take_i) done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) done_tag_q <= entries_q[head_q].tag;
  end

  assign done_valid_o = done_valid_q;
  assign done_tag_o   = done_tag_q;
  assign empty_o      = (count_q == '0) && !done_valid_q;

endmodule
