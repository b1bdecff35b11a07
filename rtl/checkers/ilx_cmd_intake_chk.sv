// Assertions for ilx_cmd_intake: the tlast store runs in step with the command FIFO (same
// count and push ready, a tlast for every beat the framer sees).
`ifndef SYNTHESIS
module ilx_cmd_intake_chk #(
    parameter int unsigned COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_ni,
    input logic               push_ready,
    input logic               beat_valid_o,
    input logic [COUNT_W-1:0] count_o,
    input logic               tlast_ready,
    input logic               tlast_valid,
    input logic [COUNT_W-1:0] tlast_count
);
  default clocking @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  a_tlast_count :
  assert property (tlast_count == count_o);
  a_tlast_ready :
  assert property (tlast_ready == push_ready);
  a_tlast_head :
  assert property (beat_valid_o |-> tlast_valid);
endmodule

bind ilx_cmd_intake ilx_cmd_intake_chk #(
    .COUNT_W(COUNT_W)
) u_cmd_intake_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .push_ready  (push_ready),
    .beat_valid_o(beat_valid_o),
    .count_o     (count_o),
    .tlast_ready (tlast_ready),
    .tlast_valid (tlast_valid),
    .tlast_count (tlast_count)
);
`endif
