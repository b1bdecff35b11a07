// Access tap bound into every SRAM macro model: reports reads and writes to the way bank
// monitor (shadow of the way codewords, write times, watched rows).
module ilx_em_tb_tap #(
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
  int tap_id = -1;

  // After the fault package has registered the macro (time 0).
  initial begin
    #1;
    tap_id = ilx_em_tb_pkg::ram_mon.attach($sformatf("%m"));
  end

  always @(posedge clk)
    // Reads matter only while a test watches rows.
    if (tap_id >= 0 && ce === 1'b1 && (we === 1'b1 || ilx_em_tb_pkg::ram_mon.watched.size() != 0))
      ilx_em_tb_pkg::ram_mon.record(tap_id, we === 1'b1, int'(addr), 256'(wdata));
endmodule
