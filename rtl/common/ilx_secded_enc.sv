// Hsiao SECDED encoder: codeword = {check, data}.
module ilx_secded_enc
  import ilx_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_w(DATA_W)
) (
    input  logic [        DATA_W-1:0] data_i,
    output logic [DATA_W+CHECK_W-1:0] code_o
);
  localparam ilx_secded_pkg::row_table_t ROWS = ilx_secded_pkg::hsiao_rows(DATA_W);

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int unsigned b = 0; b < CHECK_W; b++) begin
      check[b] = ^(data_i & ROWS[b][DATA_W-1:0]);
    end
  end

  assign code_o = {check, data_i};
endmodule
