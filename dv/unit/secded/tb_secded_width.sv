// SECDED check at one data width: Hsiao column properties, every single-bit
// error corrected, every double-bit error flagged uncorrectable.
module tb_secded_width #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned DATA_SAMPLES = 4
) (
    output int unsigned passed_o,
    output int unsigned failed_o,
    output logic        done_o
);
  localparam int unsigned CHECK_W = ilx_pkg::secded_check_w(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [ CODE_W-1:0] code_clean;
  logic [ CODE_W-1:0] error_mask;
  logic [ CODE_W-1:0] code_bad;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_fixed;
  logic               corr;
  logic               uncorr;

  ilx_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code_clean)
  );

  assign code_bad = code_clean ^ error_mask;

  ilx_secded_syn #(
      .DATA_W(DATA_W)
  ) u_syn (
      .code_i    (code_bad),
      .syndrome_o(syndrome)
  );

  ilx_secded_cor #(
      .DATA_W(DATA_W)
  ) u_cor (
      .code_i    (code_bad),
      .syndrome_i(syndrome),
      .data_o    (data_fixed),
      .corr_o    (corr),
      .uncorr_o  (uncorr)
  );

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W+31:0] value;
    for (int unsigned i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom();
    return value[DATA_W-1:0];
  endfunction

  function automatic int unsigned ones(input logic [CHECK_W-1:0] value);
    int unsigned count = 0;
    for (int unsigned b = 0; b < CHECK_W; b++) count += int'(value[b]);
    return count;
  endfunction

  function automatic void check(input string name, input int unsigned errors);
    if (errors == 0) begin
      passed_o++;
      $display("PASS secded w%0d %s", DATA_W, name);
    end else begin
      failed_o++;
      $display("FAIL secded w%0d %s: %0d mismatches", DATA_W, name, errors);
    end
  endfunction

  initial begin
    logic        [CHECK_W-1:0] column            [ CODE_W];
    int unsigned               row_weight        [CHECK_W];
    int unsigned               errors;
    int unsigned               min_row;
    int unsigned               max_row;
    int unsigned               total_weight;
    int unsigned               data_total_weight;
    int unsigned               best_weight;
    int unsigned               class_left;
    int unsigned               weight;

    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;
    error_mask = '0;
    data = '0;

    // Columns seen through the syndrome of each single-bit error on zero data.
    errors = 0;
    for (int unsigned i = 0; i < CODE_W; i++) begin
      error_mask = CODE_W'(1) << i;
      #1;
      column[i] = syndrome;
    end
    for (int unsigned b = 0; b < CHECK_W; b++) row_weight[b] = 0;
    data_total_weight = 0;
    for (int unsigned i = 0; i < CODE_W; i++) begin
      if (ones(column[i]) % 2 != 1) errors++;
      if (i >= DATA_W && column[i] != CHECK_W'(1) << (i - DATA_W)) errors++;
      if (i < DATA_W && ones(column[i]) < 3) errors++;
      for (int unsigned j = 0; j < i; j++) if (column[i] == column[j]) errors++;
      if (i < DATA_W) begin
        data_total_weight += ones(column[i]);
        for (int unsigned b = 0; b < CHECK_W; b++) row_weight[b] += int'(column[i][b]);
      end
    end
    check("columns distinct, odd weight, check bits unit", errors);

    // Minimal total weight: lightest odd-weight classes first.
    best_weight = 0;
    class_left = DATA_W;
    weight = 3;
    while (class_left > 0) begin
      int unsigned class_size;
      class_size = 0;
      for (int unsigned v = 0; v < (1 << CHECK_W); v++)
      if (ones(CHECK_W'(v)) == weight) class_size++;
      if (class_size > class_left) class_size = class_left;
      best_weight += class_size * weight;
      class_left -= class_size;
      weight += 2;
    end
    min_row = row_weight[0];
    max_row = row_weight[0];
    for (int unsigned b = 1; b < CHECK_W; b++) begin
      if (row_weight[b] < min_row) min_row = row_weight[b];
      if (row_weight[b] > max_row) max_row = row_weight[b];
    end
    total_weight = data_total_weight;
    check("minimal total weight", (total_weight == best_weight) ? 0 : 1);
    $display("INFO secded w%0d check %0d, weight %0d, rows %0d..%0d", DATA_W, CHECK_W,
             total_weight, min_row, max_row);
    check("balanced rows (spread <= 1)", (max_row - min_row <= 1) ? 0 : 1);

    // Clean words, single-bit errors and all double-bit errors on random data.
    for (int unsigned sample = 0; sample < DATA_SAMPLES; sample ++) begin
      data = (sample == 0) ? '0 : (sample == 1) ? '1 : random_data();
      errors = 0;
      error_mask = '0;
      #1;
      if (syndrome != '0 || corr || uncorr || data_fixed != data) errors++;
      check($sformatf("clean word, sample %0d", sample), errors);

      errors = 0;
      for (int unsigned i = 0; i < CODE_W; i++) begin
        error_mask = CODE_W'(1) << i;
        #1;
        if (!corr || uncorr || data_fixed != data) errors++;
      end
      check($sformatf("all %0d single-bit errors corrected, sample %0d", CODE_W, sample), errors);

      errors = 0;
      for (int unsigned i = 0; i < CODE_W; i++) begin
        for (int unsigned j = i + 1; j < CODE_W; j++) begin
          error_mask = (CODE_W'(1) << i) | (CODE_W'(1) << j);
          #1;
          if (corr || !uncorr) errors++;
        end
      end
      check($sformatf(
            "all %0d double-bit errors detected, sample %0d", CODE_W * (CODE_W - 1) / 2, sample),
            errors);
    end
    done_o = 1'b1;
  end
endmodule
