// Exact-match block: reference model of the H3 seed expansion and row hash, written from
// the exact-match block interface (Key, Hash generator), for the testbenches.
package ilx_em_hash_model_pkg;
  import ilx_em_pkg::EM_MAX_WAYS;
  localparam int unsigned EM_WAYS = EM_MAX_WAYS;  // the package names the way count EM_MAX_WAYS
  import ilx_em_pkg::EM_ROW_W;
  import ilx_em_pkg::EM_HKEY_W;
  import ilx_em_pkg::EM_VALUE_W;
  import ilx_em_pkg::EM_TABLE_W;
  import ilx_em_pkg::ilx_em_kind_e;
  import ilx_em_pkg::ilx_em_hkey_t;
  import ilx_em_pkg::ilx_em_rows_t;

  // Matrix of one way: row i (bits 141..0) gives row-hash bit i; all 14 rows of the 16K
  // build, a smaller build uses rows 0..log2(EM_ROWS)-1.
  typedef logic [EM_ROW_W-1:0][EM_HKEY_W-1:0] em_matrix_t;
  typedef logic [EM_WAYS-1:0][EM_ROW_W-1:0][EM_HKEY_W-1:0] em_matrix_set_t;

  // Generator constants and reset seeds, typed in from the exact-match block interface (not
  // taken from ilx_em_pkg, so that a wrong package constant shows as a mismatch).
  localparam logic [63:0] MODEL_SEED_ADD = 64'h9E37_79B9_7F4A_7C15;
  localparam int unsigned MODEL_WARMUP = 8;
  localparam logic [63:0] MODEL_RESET_SEED[EM_WAYS] = '{
      64'h243F_6A88_85A3_08D3,
      64'h1319_8A2E_0370_7344,
      64'hA409_3822_299F_31D0,
      64'h082E_FA98_EC4E_6C89,
      64'h4528_21E6_38D0_1377
  };

  function automatic logic [63:0] em_rotl64(input logic [63:0] x, input int unsigned r);
    return (x << r) | (x >> (64 - r));
  endfunction

  // Output word W_n of the xoroshiro128++ expansion of seed (after the 8 warm-up words).
  function automatic logic [63:0] em_seed_word(input logic [63:0] seed, input int unsigned n);
    logic [63:0] s0, s1, t, word;
    s0   = seed;
    s1   = seed + MODEL_SEED_ADD;
    word = '0;
    for (int unsigned step = 0; step <= MODEL_WARMUP + n; step++) begin
      word = em_rotl64(s0 + s1, 17) + s0;
      t = s1 ^ s0;
      s0 = em_rotl64(s0, 49) ^ t ^ (t << 21);
      s1 = em_rotl64(t, 28);
    end
    return word;
  endfunction

  // Matrix of a seed: M[i] bit j = W_(3i + j/64) bit (j mod 64).
  function automatic em_matrix_t em_expand(input logic [63:0] seed);
    em_matrix_t matrix;
    logic [63:0] s0, s1, t, word;
    logic [64*3*EM_ROW_W-1:0] words;  // W_0 in the low 64 bits
    s0 = seed;
    s1 = seed + MODEL_SEED_ADD;
    words = '0;
    for (int unsigned step = 0; step < MODEL_WARMUP + 3 * EM_ROW_W; step++) begin
      word = em_rotl64(s0 + s1, 17) + s0;
      t = s1 ^ s0;
      s0 = em_rotl64(s0, 49) ^ t ^ (t << 21);
      s1 = em_rotl64(t, 28);
      if (step >= MODEL_WARMUP) words[64*(step-MODEL_WARMUP)+:64] = word;
    end
    for (int unsigned i = 0; i < EM_ROW_W; i++) matrix[i] = words[192*i+:EM_HKEY_W];
    return matrix;
  endfunction

  function automatic em_matrix_set_t em_reset_matrix_set();
    em_matrix_set_t set;
    for (int unsigned w = 0; w < EM_WAYS; w++) set[w] = em_expand(MODEL_RESET_SEED[w]);
    return set;
  endfunction

  // Value bits kept by kind, MSB-aligned (IPv4 32, IPv6 128, label 20, kind 3 none).
  function automatic logic [EM_VALUE_W-1:0] em_hash_mask_value(input ilx_em_kind_e kind,
                                                               input logic [EM_VALUE_W-1:0] value);
    int unsigned kept;
    case (kind)
      ilx_em_pkg::EM_KIND_IPV4:  kept = 32;
      ilx_em_pkg::EM_KIND_IPV6:  kept = 128;
      ilx_em_pkg::EM_KIND_LABEL: kept = 20;
      default:                   kept = 0;
    endcase
    for (int unsigned b = 0; b < EM_VALUE_W - kept; b++) value[b] = 1'b0;
    return value;
  endfunction

  // Hash key: kind [141:140], table [139:128], masked value [127:0].
  function automatic ilx_em_hkey_t em_hash_key(input ilx_em_kind_e kind,
                                               input logic [EM_TABLE_W-1:0] table_id,
                                               input logic [EM_VALUE_W-1:0] value);
    ilx_em_hkey_t hkey;
    hkey.kind = kind;
    hkey.table_id = table_id;
    hkey.value = em_hash_mask_value(kind, value);
    return hkey;
  endfunction

  // Row of a hash key in one way at 16K rows: bit i = parity(M[i] & k). A build of EM_ROWS
  // rows uses the low log2(EM_ROWS) bits.
  function automatic logic [EM_ROW_W-1:0] em_row(input em_matrix_t matrix,
                                                 input ilx_em_hkey_t hkey);
    logic [EM_ROW_W-1:0] row;
    for (int unsigned i = 0; i < EM_ROW_W; i++) row[i] = ^(matrix[i] & hkey);
    return row;
  endfunction

  // The five candidate rows of a hash key at 16K rows (low bits for smaller builds).
  function automatic ilx_em_rows_t em_rows(input em_matrix_set_t set, input ilx_em_hkey_t hkey);
    ilx_em_rows_t rows;
    for (int unsigned w = 0; w < EM_WAYS; w++) rows[w] = em_row(set[w], hkey);
    return rows;
  endfunction

  // The worked vectors of the exact-match block interface (Hash generator), as printed by
  // doc/em_hash_vectors.py; returns the number of mismatches, each printed. This model was
  // run against them, and against that script's functions on 300 random seeds and keys
  // at 1K and 16K rows (a one-off comparison, not part of the tests): no mismatch.
  function automatic int unsigned em_hash_self_check();
    localparam logic [63:0] DEMO_SEED = 64'h0123_4567_89AB_CDEF;
    localparam int unsigned NUM_KEYS = 4;
    logic [63:0] demo_words[4] = '{
        64'h3DB3_1A46_A549_A703,
        64'hB0C2_9440_68F7_DF6A,
        64'hEDF5_790D_EEC6_66E2,
        64'h33C4_911B_A24A_41CB
    };
    logic [63:0] reset0_words[3] = '{
        64'hA110_C2A5_0A4F_EF73,
        64'h13BD_2799_24AF_19FF,
        64'h6762_345C_3FB6_81AE
    };
    logic [EM_HKEY_W-1:0] reset0_row0 = 142'h01AE13BD279924AF19FFA110C2A50A4FEF73;
    // keys A, A with value bits [95:0] set, B, C: kind, table, value, hash key
    ilx_em_kind_e key_kind[NUM_KEYS] = '{
        ilx_em_pkg::EM_KIND_IPV4,
        ilx_em_pkg::EM_KIND_IPV4,
        ilx_em_pkg::EM_KIND_IPV6,
        ilx_em_pkg::EM_KIND_LABEL
    };
    logic [EM_TABLE_W-1:0] key_table[NUM_KEYS] = '{12'd5, 12'd5, 12'd7, 12'd0};
    logic [EM_VALUE_W-1:0] key_value[NUM_KEYS] = '{
        {32'h0A01_0203, 96'h0},
        {32'h0A01_0203, {96{1'b1}}},
        128'h2001_0DB8_0000_0000_0000_0000_0000_0001,
        {20'd100000, 108'h0}
    };
    logic [EM_HKEY_W-1:0] key_hkey[NUM_KEYS] = '{
        142'h00050A010203000000000000000000000000,
        142'h00050A010203000000000000000000000000,
        142'h100720010DB8000000000000000000000001,
        142'h2000186A0000000000000000000000000000
    };
    // rows in ways 0..4 under the reset seeds, then way 0 under DEMO_SEED; 1K, then 16K
    int unsigned rows_1k[NUM_KEYS][6] = '{
        '{843, 184, 131, 406, 896, 710},
        '{843, 184, 131, 406, 896, 710},
        '{235, 635, 582, 703, 947, 558},
        '{331, 460, 271, 5, 980, 384}
    };
    int unsigned rows_16k[NUM_KEYS][6] = '{
        '{13131, 1208, 8323, 14742, 15232, 8902},
        '{13131, 1208, 8323, 14742, 15232, 8902},
        '{6379, 11899, 7750, 12991, 1971, 10798},
        '{7499, 13772, 15631, 7173, 8148, 15744}
    };
    em_matrix_set_t reset_set;
    em_matrix_t demo_matrix;
    ilx_em_hkey_t hkey;
    int unsigned errors;
    int unsigned got;
    errors = 0;
    for (int unsigned n = 0; n < 4; n++)
    if (em_seed_word(DEMO_SEED, n) != demo_words[n]) begin
      $display("hash model: W_%0d of seed %h is %h, expected %h", n, DEMO_SEED, em_seed_word(
               DEMO_SEED, n), demo_words[n]);
      errors++;
    end
    for (int unsigned n = 0; n < 3; n++)
    if (em_seed_word(MODEL_RESET_SEED[0], n) != reset0_words[n]) begin
      $display("hash model: W_%0d of reset seed 0 is %h, expected %h", n, em_seed_word(
               MODEL_RESET_SEED[0], n), reset0_words[n]);
      errors++;
    end
    reset_set   = em_reset_matrix_set();
    demo_matrix = em_expand(DEMO_SEED);
    if (reset_set[0][0] != reset0_row0) begin
      $display("hash model: M_0[0] is %h, expected %h", reset_set[0][0], reset0_row0);
      errors++;
    end
    for (int unsigned k = 0; k < NUM_KEYS; k++) begin
      hkey = em_hash_key(key_kind[k], key_table[k], key_value[k]);
      if (hkey != key_hkey[k]) begin
        $display("hash model: key %0d hash key %h, expected %h", k, hkey, key_hkey[k]);
        errors++;
      end
      for (int unsigned c = 0; c < 6; c++) begin
        got = 32'((c < 5) ? em_row(reset_set[c], hkey) : em_row(demo_matrix, hkey)) % 1024;
        if (got != rows_1k[k][c]) begin
          $display("hash model: key %0d column %0d at 1K: row %0d, expected %0d", k, c, got,
                   rows_1k[k][c]);
          errors++;
        end
        got = 32'((c < 5) ? em_row(reset_set[c], hkey) : em_row(demo_matrix, hkey));
        if (got != rows_16k[k][c]) begin
          $display("hash model: key %0d column %0d at 16K: row %0d, expected %0d", k, c, got,
                   rows_16k[k][c]);
          errors++;
        end
      end
    end
    return errors;
  endfunction

endpackage
