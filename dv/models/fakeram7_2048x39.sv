// Simulation model of the ASAP7 fakeram7_2048x39 macro (2048 words x 39 bits, one port).
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  ilx_sram_sp_model #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
