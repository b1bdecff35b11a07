// Reset synchronizer: asynchronous assertion, synchronous deassertion.
module ilx_rst_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_sync_no
);
  // The last flop drives the block's asynchronous reset: that is its purpose.
  // verilator lint_off SYNCASYNCNET
  logic [1:0] sync_q;  // two flops against metastability on the release edge
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_sync_no = sync_q[1];
endmodule
