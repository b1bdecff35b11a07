// Simulation model of the ASAP7 fakeram7_128x64 macro (128 words x 64 bits, one port).
module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  ilx_sram_sp_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
