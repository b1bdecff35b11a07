// Exact-match hash unit: H3 matrices in flops, their xoroshiro128++ seed expander, the
// lookup and engine row hashes (one parity tree per way and row bit), and the SEED values.
module ilx_em_hash
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS = EM_DEF_ROWS,
    parameter int unsigned WAYS    = EM_DEF_WAYS
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    // lookup port: the intake register's key, already masked
    input  logic                              pipe_hash_valid_i,
    input  ilx_em_hkey_t                      pipe_hash_hkey_i,
    output ilx_em_rows_t                      hash_pipe_rows_o,
    // engine port
    input  ilx_em_hash_req_t                  upd_hash_req_i,
    output ilx_em_hash_rsp_t                  hash_upd_rsp_o,
    // seed load
    input  ilx_em_seed_load_t                 upd_hash_seed_i,
    output logic                              hash_upd_seed_ready_o,
    output logic                              hash_upd_seed_done_o,
    output logic                              hash_init_done_o,
    output logic              [EM_SEED_W-1:0] hash_regs_seed_o     [WAYS]
);
  localparam int unsigned ROW_BITS = $clog2(EM_ROWS);
  localparam int unsigned NUM_WORDS = EM_WORDS_PER_ROW * ROW_BITS;
  localparam int unsigned NUM_STEPS = EM_SEED_WARMUP + NUM_WORDS;  // outputs per seed
  localparam int unsigned STEP_W = $clog2(NUM_STEPS);
  localparam int unsigned ROW_IDX_W = $clog2(ROW_BITS);
  localparam int unsigned PART_W = $clog2(EM_WORDS_PER_ROW);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned LAST_PART_W = EM_HKEY_W - (EM_WORDS_PER_ROW - 1) * WORD_W;  // 14

  if (EM_ROWS < 4 || EM_ROWS > EM_MAX_ROWS || (EM_ROWS & (EM_ROWS - 1)) != 0) begin : g_rows_check
    $error("EM_ROWS must be a power of two from 4 to 16K");
  end
  if (WAYS < 3 || WAYS > EM_MAX_WAYS) begin : g_ways_check
    $error("WAYS must be 3 to 5");
  end

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t rotl(input word_t x, input int unsigned r);
    return (x << r) | (x >> (WORD_W - r));
  endfunction

  // ---------------------------------------------------------------------------
  // Expander control: one job per seed, the reset seeds one after another after
  // reset (init), then one host load at a time.
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    EXP_IDLE,  // no job; init starts the next reset seed, else a load may be taken
    EXP_SEED,  // s0 = seed, s1 = seed + EM_SEED_ADD
    EXP_RUN,   // one state step and one output a cycle
    EXP_DRAIN  // last outputs through the add stages into the matrix
  } exp_state_e;

  exp_state_e                 exp_state_q;
  logic                       job_init_q;  // the job expands a reset seed
  logic       [ EM_WAY_W-1:0] job_way_q;
  logic       [EM_SEED_W-1:0] job_seed_q;
  logic       [   STEP_W-1:0] step_q;
  logic       [ EM_WAY_W-1:0] init_way_q;  // next reset seed to expand
  logic                       init_done_q;
  logic                       seed_done_q;
  logic                       seed_ready;
  logic                       seed_take;
  logic                       init_start;
  logic                       job_end;  // last matrix word written this cycle
  logic                       init_last_way;

  assign seed_ready = init_done_q && (exp_state_q == EXP_IDLE) && !seed_done_q;
  assign seed_take = upd_hash_seed_i.valid && seed_ready;
  assign init_start = !init_done_q && (exp_state_q == EXP_IDLE);
  assign init_last_way = init_way_q == EM_WAY_W'(WAYS - 1);

  // Output pipeline: stage 1 s0 + s1, stage 2 rotl(sum, 17) + s0, then the matrix
  // write; one 64-bit add per stage.
  word_t                 s0_q;
  word_t                 s1_q;
  word_t                 t_step;
  word_t                 sum_q;
  word_t                 sum_s0_q;
  logic                  sum_valid_q;  // past the warm-up: a matrix word
  logic                  sum_last_q;
  word_t                 word_q;
  logic                  word_valid_q;
  logic                  word_last_q;
  logic  [ROW_IDX_W-1:0] wr_row_q;
  logic  [   PART_W-1:0] wr_part_q;

  assign t_step  = s1_q ^ s0_q;
  assign job_end = word_valid_q && word_last_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_state_q <= EXP_IDLE;
      job_init_q  <= 1'b1;
      job_way_q   <= '0;
      job_seed_q  <= '0;
      step_q      <= '0;
      init_way_q  <= '0;
      init_done_q <= 1'b0;
      seed_done_q <= 1'b0;
    end else begin
      seed_done_q <= 1'b0;
      case (exp_state_q)
        EXP_IDLE: begin
          if (init_start) begin
            exp_state_q <= EXP_SEED;
            job_init_q  <= 1'b1;
            job_way_q   <= init_way_q;
            job_seed_q  <= EM_RESET_SEED[init_way_q];
          end else if (seed_take) begin
            exp_state_q <= EXP_SEED;
            job_init_q  <= 1'b0;
            job_way_q   <= upd_hash_seed_i.way;
            job_seed_q  <= upd_hash_seed_i.seed;
          end
        end
        EXP_SEED: begin
          exp_state_q <= EXP_RUN;
          step_q      <= '0;
        end
        EXP_RUN: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(NUM_STEPS - 1)) exp_state_q <= EXP_DRAIN;
        end
        EXP_DRAIN: begin
          if (job_end) begin
            exp_state_q <= EXP_IDLE;
            if (job_init_q) begin
              init_way_q <= init_way_q + 1'b1;
              if (init_last_way) init_done_q <= 1'b1;
            end else begin
              seed_done_q <= 1'b1;
            end
          end
        end
        default: exp_state_q <= EXP_IDLE;
      endcase
    end
  end

  // Generator state: data, loaded at the start of each job.
  always_ff @(posedge clk) begin
    if (exp_state_q == EXP_SEED) begin
      s0_q <= job_seed_q;
      s1_q <= job_seed_q + EM_SEED_ADD;
    end else if (exp_state_q == EXP_RUN) begin
      s0_q <= rotl(s0_q, EM_ROT_S0) ^ t_step ^ (t_step << EM_SHIFT_T);
      s1_q <= rotl(t_step, EM_ROT_S1);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q  <= 1'b0;
      sum_last_q   <= 1'b0;
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
      wr_row_q     <= '0;
      wr_part_q    <= '0;
    end else begin
      sum_valid_q  <= (exp_state_q == EXP_RUN) && (step_q >= STEP_W'(EM_SEED_WARMUP));
      sum_last_q   <= (exp_state_q == EXP_RUN) && (step_q == STEP_W'(NUM_STEPS - 1));
      word_valid_q <= sum_valid_q;
      word_last_q  <= sum_last_q;
      // matrix word address: row i takes words 3i .. 3i+2
      if (exp_state_q == EXP_SEED) begin
        wr_row_q  <= '0;
        wr_part_q <= '0;
      end else if (word_valid_q) begin
        if (wr_part_q == PART_W'(EM_WORDS_PER_ROW - 1)) begin
          wr_part_q <= '0;
          wr_row_q  <= wr_row_q + 1'b1;
        end else begin
          wr_part_q <= wr_part_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (exp_state_q == EXP_RUN) begin
      sum_q    <= s0_q + s1_q;
      sum_s0_q <= s0_q;
    end
    if (sum_valid_q) begin
      word_q <= rotl(sum_q, EM_ROT_SUM) + sum_s0_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Matrices: data flops without reset, written a word at a time by the job. The
  // way being written holds no entry, so a key hashed with a partly new matrix
  // finds nothing there either way.
  // ---------------------------------------------------------------------------
  logic [ROW_BITS-1:0][EM_HKEY_W-1:0] matrix_q[WAYS];

  for (genvar w = 0; w < WAYS; w++) begin : g_matrix_way
    for (genvar i = 0; i < ROW_BITS; i++) begin : g_matrix_row
      logic row_we;
      assign row_we = word_valid_q && (job_way_q == EM_WAY_W'(w)) && (wr_row_q == ROW_IDX_W'(i));
      for (genvar p = 0; p < EM_WORDS_PER_ROW; p++) begin : g_part
        localparam int unsigned PART_BITS = (p == EM_WORDS_PER_ROW - 1) ? LAST_PART_W : WORD_W;
        logic part_we;
        assign part_we = row_we && (wr_part_q == PART_W'(p));
        always_ff @(posedge clk) begin
          if (part_we) matrix_q[w][i][p*WORD_W+:PART_BITS] <= word_q[PART_BITS-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row hashes: bit i of way w = parity(M_w[i] & key), 142-input trees, one set
  // per port; rows registered. Unused ways and row bits read zero.
  // ---------------------------------------------------------------------------
  ilx_em_rows_t                 lookup_rows;
  ilx_em_rows_t                 engine_rows;
  logic         [ ROW_BITS-1:0] lookup_rows_q   [WAYS];
  logic         [ ROW_BITS-1:0] engine_rows_q   [WAYS];
  logic                         eng_rsp_valid_q;
  logic         [EM_NODE_W-1:0] eng_rsp_id_q;

  for (genvar w = 0; w < WAYS; w++) begin : g_hash_way
    logic [ROW_BITS-1:0] lookup_row;
    logic [ROW_BITS-1:0] engine_row;
    for (genvar i = 0; i < ROW_BITS; i++) begin : g_bit
      assign lookup_row[i] = ^(matrix_q[w][i] & pipe_hash_hkey_i);
      assign engine_row[i] = ^(matrix_q[w][i] & upd_hash_req_i.hkey);
    end
    always_ff @(posedge clk) begin
      if (pipe_hash_valid_i) lookup_rows_q[w] <= lookup_row;
      if (upd_hash_req_i.valid) engine_rows_q[w] <= engine_row;
    end
  end

  always_comb begin
    lookup_rows = '0;
    engine_rows = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      lookup_rows[w][ROW_BITS-1:0] = lookup_rows_q[w];
      engine_rows[w][ROW_BITS-1:0] = engine_rows_q[w];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_rsp_valid_q <= 1'b0;
    end else begin
      eng_rsp_valid_q <= upd_hash_req_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_hash_req_i.valid) eng_rsp_id_q <= upd_hash_req_i.id;
  end

  assign hash_pipe_rows_o     = lookup_rows;
  assign hash_upd_rsp_o.valid = eng_rsp_valid_q;
  assign hash_upd_rsp_o.rows  = engine_rows;
  assign hash_upd_rsp_o.id    = eng_rsp_id_q;

  // ---------------------------------------------------------------------------
  // SEED values: the seed in force per way; a load's seed replaces it with done.
  // ---------------------------------------------------------------------------
  logic [EM_SEED_W-1:0] seed_q[WAYS];

  for (genvar w = 0; w < WAYS; w++) begin : g_seed
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        seed_q[w] <= EM_RESET_SEED[w];
      end else if (job_end && !job_init_q && (job_way_q == EM_WAY_W'(w))) begin
        seed_q[w] <= job_seed_q;
      end
    end
    assign hash_regs_seed_o[w] = seed_q[w];
  end

  assign hash_upd_seed_ready_o = seed_ready;
  assign hash_upd_seed_done_o  = seed_done_q;
  assign hash_init_done_o      = init_done_q;

endmodule
