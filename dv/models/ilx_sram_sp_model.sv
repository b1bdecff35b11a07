// Behavioral one-port SRAM array behind the fakeram7 models: synchronous read
// (rdata updates the cycle after ce & !we, holds otherwise), contents random
// at time 0, bit flips from ilx_sram_fault_pkg.
module ilx_sram_sp_model #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);
  logic [WIDTH-1:0] mem[DEPTH];  // not initialized: random under --x-initial unique
`ifndef ILX_SRAM_NO_FLIP  // Icarus has no queues of structs: no bit flips there
  int unsigned macro_id;

  initial macro_id = ilx_sram_fault_pkg::register_macro($sformatf("%m"), DEPTH, WIDTH);
`endif

  // The array is private to this process: blocking updates order flip, write
  // and read within the edge.
  // verilator lint_off BLKSEQ
  // verilator lint_off UNUSEDSIGNAL
  always @(posedge clk) begin
    int unsigned flip_row;  // upper bits unused: row and bit are within range
    int unsigned flip_bit;
`ifndef ILX_SRAM_NO_FLIP
    if (ilx_sram_fault_pkg::pending_count != 0) begin
      while (ilx_sram_fault_pkg::take_flip(macro_id, flip_row, flip_bit)) begin
          mem[flip_row][flip_bit] = ~mem[flip_row][flip_bit];
          end
    end
`endif
    if (ce) begin
      if (we) mem[addr] = wdata;
      else rdata <= mem[addr];
    end
  end
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on BLKSEQ
endmodule
