// Simulation model of the ASAP7 fakeram7_256x34 macro (256 words x 34 bits, one port).
module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [33:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  ilx_sram_sp_model #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
