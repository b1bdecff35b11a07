// Synchronous FIFO on a 1R1W RAM (flops when small) with SECDED and optional
// bypass of the RAM when empty.
module ilx_fifo
  import ilx_pkg::*;
#(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned RAM_ID = 0,
    parameter bit          BYPASS = 1'b0,
    localparam int unsigned CW     = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  logic [WIDTH-1:0]   push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output logic [WIDTH-1:0]   pop_data_o,
    output logic [CW-1:0]      count_o,
    output ilx_ecc_evt_t       ecc_evt_o
);
  assign push_ready_o = 1'b0;
  assign pop_valid_o = 1'b0;
  assign pop_data_o = '0;
  assign count_o = '0;
  assign ecc_evt_o = '0;
endmodule
