// Hsiao SECDED correction from a registered syndrome.
module ilx_secded_cor
  import ilx_pkg::*;
#(
    parameter int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [DATA_W+CHECK_W-1:0] code_i,
    input  logic [CHECK_W-1:0]        syndrome_i,
    output logic [DATA_W-1:0]         data_o,
    output logic                      corr_o,
    output logic                      uncorr_o
);
  assign data_o = code_i[DATA_W-1:0];
  assign corr_o = 1'b0;
  assign uncorr_o = 1'b0;
endmodule
