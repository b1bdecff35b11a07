// Hsiao SECDED column table: odd-weight columns of weight >= 3, lightest first,
// with balanced row weights. Evaluated at elaboration in a few thousand steps.
package ilx_secded_pkg;

  localparam int unsigned MAX_DATA_W = 368;
  localparam int unsigned MAX_CHECK_W = ilx_pkg::secded_check_w(MAX_DATA_W);

  typedef logic [MAX_DATA_W-1:0][MAX_CHECK_W-1:0] col_table_t;  // column per data bit
  typedef logic [MAX_CHECK_W-1:0][MAX_DATA_W-1:0] row_table_t;  // data mask per check bit

  // Rotate a check_w-bit column left by `shift`.
  function automatic int unsigned rotate(input int unsigned value, input int unsigned shift,
                                         input int unsigned check_w);
    return ((value << shift) | (value >> (check_w - shift))) & ((1 << check_w) - 1);
  endfunction

  // Next value with the same number of ones (Gosper).
  function automatic int unsigned next_same_weight(input int unsigned value);
    int unsigned low;
    int unsigned ripple;
    low = value & (~value + 1);
    ripple = value + low;
    return ripple + (((ripple ^ value) / low) >> 2);
  endfunction

  function automatic int unsigned binomial(input int unsigned n, input int unsigned k);
    int unsigned result;
    result = 1;
    for (int unsigned i = 0; i < k; i++) result = result * (n - i) / (i + 1);
    return result;
  endfunction

  // Whole weight classes are balanced by symmetry. In the partial class, whole
  // rotation orbits add the same weight to every row; the rest (fewer than
  // check_w columns) are rotations of the contiguous pattern dealt round the
  // rows, so row weights differ by at most one.
  function automatic col_table_t hsiao_columns(input int unsigned data_w);
    col_table_t  cols;
    int unsigned check_w;
    int unsigned taken;
    int unsigned class_size;
    int unsigned value;
    int unsigned contiguous;
    int unsigned left;
    int unsigned rotated;
    int unsigned orbit;
    bit          is_first;
    int unsigned gcd_a;
    int unsigned gcd_b;
    int unsigned gcd_t;
    int unsigned per_lap;
    cols = '0;
    check_w = ilx_pkg::secded_check_w(data_w);
    taken = 0;
    for (int unsigned weight = 3; weight <= check_w && taken < data_w; weight += 2) begin
      class_size = binomial(check_w, weight);
      contiguous = (1 << weight) - 1;
      value = contiguous;
      if (taken + class_size <= data_w) begin
        for (int unsigned k = 0; k < class_size; k++) begin
          cols[taken] = MAX_CHECK_W'(value);
          taken++;
          value = next_same_weight(value);
        end
      end else begin
        left = data_w - taken;
        for (int unsigned k = 0; k < class_size; k++) begin
          // orbit size, and whether value is the smallest rotation of its orbit
          orbit = 0;
          is_first = 1'b1;
          for (int unsigned shift = 1; shift <= check_w; shift++) begin
            rotated = rotate(value, shift, check_w);
            if (rotated < value) is_first = 1'b0;
            if (rotated == value && orbit == 0) orbit = shift;
          end
          if (is_first && value != contiguous && orbit <= left) begin
            for (int unsigned shift = 0; shift < orbit; shift++) begin
              cols[taken] = MAX_CHECK_W'(rotate(value, shift, check_w));
              taken++;
            end
            left -= orbit;
          end
          value = next_same_weight(value);
        end
        gcd_a = check_w;
        gcd_b = weight;
        while (gcd_b != 0) begin
          gcd_t = gcd_a % gcd_b;
          gcd_a = gcd_b;
          gcd_b = gcd_t;
        end
        per_lap = check_w / gcd_a;
        for (int unsigned j = 0; j < left; j++) begin
          cols[taken] =
              MAX_CHECK_W'(rotate(contiguous, (j * weight + j / per_lap) % check_w, check_w));
          taken++;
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
