// Assertions for ilx_alloc_dfl: entries leave in push order and unchanged, only
// under the release rule, and the count matches what went in and out.
`ifndef SYNTHESIS
module ilx_alloc_dfl_chk
  import ilx_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input logic                                 clk,
    input logic                                 rst_ni,
    input logic                                 push_valid_i,
    input logic                                 push_ready_o,
    input ilx_dfl_entry_t                       push_i,
    input logic                                 pop_valid_o,
    input logic                                 pop_ready_i,
    input ilx_dfl_entry_t                       head_o,
    input logic           [$clog2(DEPTH+1)-1:0] count_o,
    input logic           [        EPOCH_W-1:0] epoch_i,
    input logic                                 older_inflight_i
);
  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  ilx_dfl_entry_t shadow[$];  // entries in push order
  logic           pop;
  assign pop = pop_valid_o & pop_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow.delete();
    end else begin
      if (pop && shadow.size() != 0) void'(shadow.pop_front());
      if (push_valid_i && push_ready_o) shadow.push_back(push_i);
    end
  end

  a_order :
  assert property (pop |-> shadow.size() != 0 && head_o == shadow[0]);
  a_count :
  assert property (32'(count_o) == shadow.size() && 32'(count_o) <= DEPTH);
  a_release_rule :
  assert property (pop |-> epoch_i != head_o.epoch || !older_inflight_i);
  a_full :
  assert property (push_ready_o == (32'(count_o) < DEPTH));
endmodule

bind ilx_alloc_dfl ilx_alloc_dfl_chk #(
    .DEPTH(DEPTH)
) u_ilx_alloc_dfl_chk (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .push_valid_i    (push_valid_i),
    .push_ready_o    (push_ready_o),
    .push_i          (push_i),
    .pop_valid_o     (pop_valid_o),
    .pop_ready_i     (pop_ready_i),
    .head_o          (head_o),
    .count_o         (count_o),
    .epoch_i         (epoch_i),
    .older_inflight_i(older_inflight_i)
);
`endif
