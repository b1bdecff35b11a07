// Hsiao SECDED column table: odd-weight columns of weight >= 3, lightest first,
// the last (partial) weight class picked greedily to balance the row weights.
package ilx_secded_pkg;

  localparam int unsigned MAX_DATA_W = 368;
  localparam int unsigned MAX_CHECK_W = ilx_pkg::secded_check_w(MAX_DATA_W);
  localparam int unsigned MAX_CODES = 1 << MAX_CHECK_W;

  typedef logic [MAX_DATA_W-1:0][MAX_CHECK_W-1:0] col_table_t;  // column per data bit
  typedef logic [MAX_CHECK_W-1:0][MAX_DATA_W-1:0] row_table_t;  // data mask per check bit

  function automatic int unsigned ones(input logic [MAX_CHECK_W-1:0] value);
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < MAX_CHECK_W; b++) count += int'(value[b]);
    return count;
  endfunction

  function automatic col_table_t hsiao_columns(input int unsigned data_w);
    col_table_t                    cols;
    int unsigned                   check_w;
    int unsigned                   taken;
    int unsigned                   class_size;
    int unsigned                   row_weight               [MAX_CHECK_W];
    logic        [MAX_CHECK_W-1:0] cand                     [  MAX_CODES];
    logic                          cand_used                [  MAX_CODES];
    logic        [MAX_CHECK_W-1:0] best;  // index into cand
    int unsigned                   best_score;
    int unsigned                   score;
    int unsigned                   first_partial;
    int                            gain;
    logic                          improved;
    cols = '0;
    check_w = ilx_pkg::secded_check_w(data_w);
    taken = 0;
    for (int unsigned b = 0; b < MAX_CHECK_W; b++) row_weight[b] = 0;
    for (int unsigned weight = 3; weight <= check_w && taken < data_w; weight += 2) begin
      class_size = 0;
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if (ones(MAX_CHECK_W'(value)) == weight) begin
          cand[class_size] = MAX_CHECK_W'(value);
          cand_used[class_size] = 1'b0;
          class_size++;
        end
      end
      if (taken + class_size <= data_w) begin
        // whole class: rows stay balanced by symmetry
        for (int unsigned k = 0; k < class_size; k++) begin
          cols[taken] = cand[k];
          taken++;
          for (int unsigned b = 0; b < check_w; b++) row_weight[b] += int'(cand[k][b]);
        end
      end else begin
        // partial class: next column covers the lightest rows
        first_partial = taken;
        while (taken < data_w) begin
          best = 0;
          best_score = '1;
          for (int unsigned k = 0; k < class_size; k++) begin
            if (!cand_used[k]) begin
              score = 0;
              for (int unsigned b = 0; b < check_w; b++) begin
                if (cand[k][b]) score += row_weight[b];
              end
              if (score < best_score) begin
                best_score = score;
                best = MAX_CHECK_W'(k);
              end
            end
          end
          cand_used[best] = 1'b1;
          taken++;
          for (int unsigned b = 0; b < check_w; b++) row_weight[b] += int'(cand[best][b]);
        end
        // swap picked and spare columns while the sum of squared row weights drops
        improved = 1'b1;
        for (int unsigned pass = 0; pass < 64 && improved; pass++) begin
          improved = 1'b0;
          for (int unsigned k = 0; k < class_size; k++) begin
            for (int unsigned u = 0; u < class_size; u++) begin
              if (cand_used[k] && !cand_used[u]) begin
                gain = 0;
                for (int unsigned b = 0; b < check_w; b++) begin
                  if (cand[u][b] && !cand[k][b]) gain -= 2 * int'(row_weight[b]) + 1;
                  if (cand[k][b] && !cand[u][b]) gain += 2 * int'(row_weight[b]) - 1;
                end
                if (gain > 0) begin
                  cand_used[k] = 1'b0;
                  cand_used[u] = 1'b1;
                  for (int unsigned b = 0; b < check_w; b++) begin
                    row_weight[b] = row_weight[b] + int'(cand[u][b]) - int'(cand[k][b]);
                  end
                  improved = 1'b1;
                end
              end
            end
          end
        end
        for (int unsigned k = 0; k < class_size; k++) begin
          if (cand_used[k]) begin
            cols[first_partial] = cand[k];
            first_partial++;
          end
        end
      end
    end
    return cols;
  endfunction

  function automatic row_table_t hsiao_rows(input int unsigned data_w);
    col_table_t cols;
    row_table_t rows;
    cols = hsiao_columns(data_w);
    rows = '0;
    for (int unsigned i = 0; i < data_w; i++) begin
      for (int unsigned b = 0; b < MAX_CHECK_W; b++) rows[b][i] = cols[i][b];
    end
    return rows;
  endfunction

endpackage
