// Hsiao SECDED syndrome of a codeword {check, data}; zero when clean.
module ilx_secded_syn
  import ilx_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [DATA_W+CHECK_W-1:0] code_i,
    output logic [       CHECK_W-1:0] syndrome_o
);
  localparam ilx_secded_pkg::row_table_t ROWS = ilx_secded_pkg::hsiao_rows(DATA_W);

  always_comb begin
    for (int unsigned b = 0; b < CHECK_W; b++) begin
      syndrome_o[b] = code_i[DATA_W+b] ^ (^(code_i[DATA_W-1:0] & ROWS[b][DATA_W-1:0]));
    end
  end
endmodule
