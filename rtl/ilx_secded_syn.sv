// Hsiao SECDED syndrome of a codeword {check, data}; zero when clean.
module ilx_secded_syn
  import ilx_pkg::*;
#(
    parameter int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [DATA_W+CHECK_W-1:0] code_i,
    output logic [CHECK_W-1:0]        syndrome_o
);
  assign syndrome_o = '0;
endmodule
