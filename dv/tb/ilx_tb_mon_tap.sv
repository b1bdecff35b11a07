// Write tap bound into every SRAM macro model; reports writes to the write-invariant monitor.
module ilx_tb_mon_tap #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic ce,
    input logic we,
    input logic [AW-1:0] addr,
    input logic [WIDTH-1:0] wdata
);
  int unsigned macro_id;

  initial macro_id = ilx_tb_pkg::mem_mon.register_macro($sformatf("%m"), DEPTH, WIDTH);

  always @(posedge clk)
    if (ce === 1'b1 && we === 1'b1)
      ilx_tb_pkg::mem_mon.record(macro_id, addr, 256'(wdata));
endmodule
