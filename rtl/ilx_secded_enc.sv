// Hsiao SECDED encoder: codeword = {check, data}.
module ilx_secded_enc
  import ilx_pkg::*;
#(
    parameter int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0]         data_i,
    output logic [DATA_W+CHECK_W-1:0] code_o
);
  assign code_o = {{CHECK_W{1'b0}}, data_i};
endmodule
