// Simulation model of the ASAP7 fakeregfile_32x46 macro (32 words x 46 bits, 1R1W).
// Both clocks must be the same clock: the model runs on wclk.
module fakeregfile_32x46 (
    // verilator lint_off UNUSEDSIGNAL
    input  logic        rclk,       // same clock as wclk
    // verilator lint_on UNUSEDSIGNAL
    input  logic        wclk,
    output logic [45:0] rdata_out,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);
  ilx_sram_1r1w_model #(
      .DEPTH(32),
      .WIDTH(46)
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
