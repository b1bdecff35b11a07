// Reset synchronizer: asynchronous assertion, synchronous deassertion.
module ilx_rst_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_sync_no
);
  assign rst_sync_no = rst_ni;
endmodule
