// Simulation model of the ASAP7 fakeram7_64x256 macro (64 words x 256 bits, one port).
module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
  ilx_sram_sp_model #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
