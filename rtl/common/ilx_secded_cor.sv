// Hsiao SECDED correction from a registered syndrome.
module ilx_secded_cor
  import ilx_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = secded_check_w(DATA_W)
) (
    // verilator lint_off UNUSEDSIGNAL
    input  logic [DATA_W+CHECK_W-1:0] code_i,      // check bits enter through the syndrome
    // verilator lint_on UNUSEDSIGNAL
    input  logic [       CHECK_W-1:0] syndrome_i,
    output logic [        DATA_W-1:0] data_o,
    output logic                      corr_o,
    output logic                      uncorr_o
);
  localparam ilx_secded_pkg::col_table_t COLS = ilx_secded_pkg::hsiao_columns(DATA_W);

  logic [DATA_W-1:0] data_flip;
  logic              check_bit_error;  // weight-1 syndrome: a check bit flipped

  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data_flip[i] = (syndrome_i == COLS[i][CHECK_W-1:0]);
    end
  end

  assign check_bit_error = (syndrome_i != '0) && ((syndrome_i & (syndrome_i - 1'b1)) == '0);
  assign data_o = code_i[DATA_W-1:0] ^ data_flip;
  assign corr_o = (|data_flip) | check_bit_error;
  assign uncorr_o = (syndrome_i != '0) && !corr_o;
endmodule
