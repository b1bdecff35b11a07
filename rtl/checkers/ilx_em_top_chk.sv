// Assertions for ilx_em_top: credits cover the pipe and the result FIFO, so a
// result push always finds room and the pipe never stalls.
`ifndef SYNTHESIS
module ilx_em_top_chk (
    input logic clk,
    input logic rst_n,
    input logic pipe_result_valid,
    input logic fifo_push_ready
);
  a_result_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_result_valid |-> fifo_push_ready)
  else $error("result FIFO full at a push: credits exceed its depth");
endmodule

bind ilx_em_top ilx_em_top_chk u_em_top_chk (.*);
`endif
