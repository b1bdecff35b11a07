// Read and write tap bound into every SRAM macro model; reports accesses of the RAMs a test
// watches to the RAM access log (ram_log).
module ilx_tb_mon_ram #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic wen,
    input logic [AW-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic ren,
    input logic [AW-1:0] raddr
);
  int unsigned macro_id;

  initial macro_id = ilx_tb_pkg::ram_log.register_macro($sformatf("%m"), DEPTH, WIDTH);

  always @(posedge clk)
    if (ilx_tb_pkg::ram_log_any && ilx_tb_pkg::ram_log.watched[macro_id]) begin
      if (wen === 1'b1) ilx_tb_pkg::ram_log.record(macro_id, 1'b1, waddr, 256'(wdata));
      if (ren === 1'b1) ilx_tb_pkg::ram_log.record(macro_id, 1'b0, raddr, '0);
    end
endmodule
