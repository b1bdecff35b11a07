// Simulation model of the ASAP7 fakeregfile_128x64 macro (128 words x 64 bits, 1R1W).
// Both clocks must be the same clock: the model runs on wclk.
module fakeregfile_128x64 (
    // verilator lint_off UNUSEDSIGNAL
    input  logic        rclk,       // same clock as wclk
    // verilator lint_on UNUSEDSIGNAL
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  ilx_sram_1r1w_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_array (
      .clk  (wclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in)
  );
endmodule
