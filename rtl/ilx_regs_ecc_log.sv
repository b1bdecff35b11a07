// ECC error log: a holding register per source, a round-robin move of one
// record per cycle into a 16-record log, saturating event counters.
module ilx_regs_ecc_log
  import ilx_pkg::*;
#(
    parameter int unsigned NUM_SRC = NUM_ECC_SRC + 2,
    parameter int unsigned LOG_DEPTH = 16,
    localparam int unsigned CNT_W = $clog2(LOG_DEPTH + 1),
    localparam int unsigned SUM_W = $clog2(NUM_SRC + 1)
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    input  ilx_ecc_evt_t             evt_i           [NUM_SRC],
    input  logic                     pop_i,
    input  logic                     clear_overflow_i,
    output ilx_ecc_evt_t             head_o,                     // valid = log not empty
    output logic         [CNT_W-1:0] count_o,
    output logic                     overflow_o,
    output logic         [     31:0] corr_count_o,
    output logic         [     31:0] uncorr_count_o,
    output logic                     uncorr_seen_o               // pulse: an uncorrectable event
);
  typedef struct packed {
    logic                  uncorr;
    logic [5:0]            ram_id;
    logic [ECC_ADDR_W-1:0] addr;
    logic [SYNDROME_W-1:0] syndrome;
  } ecc_rec_t;
  localparam int unsigned REC_W = $bits(ecc_rec_t);

  logic [NUM_SRC-1:0] hold_valid_q;
  ecc_rec_t hold_rec_q[NUM_SRC];
  logic [NUM_SRC-1:0] grant;
  logic [NUM_SRC-1:0] hold_load;
  logic [NUM_SRC-1:0] hold_drop;
  ecc_rec_t move_rec;
  logic move_valid_q;
  ecc_rec_t move_rec_q;
  logic log_push_ready;
  logic log_pop_valid;
  logic [REC_W-1:0] log_head;
  logic overflow_q;
  logic log_drop;

  // A holding register frees in the cycle its record moves, so it can take
  // that source's next event in the same cycle.
  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) begin
      hold_load[i] = evt_i[i].valid & (!hold_valid_q[i] | grant[i]);
      hold_drop[i] = evt_i[i].valid & hold_valid_q[i] & !grant[i];
    end
  end

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_hold
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[i] <= 1'b0;
      end else if (hold_load[i] || grant[i]) begin
        hold_valid_q[i] <= hold_load[i];
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_rec_q[i] <= '0;
      end else if (hold_load[i]) begin
        hold_rec_q[i].uncorr   <= evt_i[i].uncorr;
        hold_rec_q[i].ram_id   <= evt_i[i].ram_id;
        hold_rec_q[i].addr     <= evt_i[i].addr;
        hold_rec_q[i].syndrome <= evt_i[i].syndrome;
      end
    end
  end

  // Records move every cycle whatever the log holds, so no source waits on it.
  ilx_regs_rr_arb #(
      .NUM_REQ(NUM_SRC)
  ) u_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .request_i(hold_valid_q),
      .advance_i(1'b1),
      .grant_o  (grant)
  );

  always_comb begin
    move_rec = '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (grant[i]) move_rec = move_rec | hold_rec_q[i];
    end
  end

  // Register the selected record: the wide arbiter and mux end at a flop.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
    end else begin
      move_valid_q <= |hold_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      move_rec_q <= '0;
    end else if (|hold_valid_q) begin
      move_rec_q <= move_rec;
    end
  end

  ilx_regs_queue #(
      .WIDTH(REC_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(move_valid_q),
      .push_ready_o(log_push_ready),
      .push_data_i (move_rec_q),
      .pop_valid_o (log_pop_valid),
      .pop_ready_i (pop_i),
      .pop_data_o  (log_head),
      .count_o     (count_o)
  );

  assign log_drop = move_valid_q & !log_push_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if ((|hold_drop) || log_drop) begin
      overflow_q <= 1'b1;  // a new drop wins over a clear in the same cycle
    end else if (clear_overflow_i) begin
      overflow_q <= 1'b0;
    end
  end

  always_comb begin
    ecc_rec_t head_rec;
    head_rec = ecc_rec_t'(log_head);
    head_o   = '0;
    if (log_pop_valid) begin
      head_o.valid    = 1'b1;
      head_o.uncorr   = head_rec.uncorr;
      head_o.ram_id   = head_rec.ram_id;
      head_o.addr     = head_rec.addr;
      head_o.syndrome = head_rec.syndrome;
    end
  end

  assign overflow_o = overflow_q;

  // Counters: register the event bits, count them, then add with saturation.
  logic [NUM_SRC-1:0] corr_evt_q;
  logic [NUM_SRC-1:0] uncorr_evt_q;
  logic [SUM_W-1:0] corr_sum_q;
  logic [SUM_W-1:0] uncorr_sum_q;
  logic [SUM_W-1:0] corr_sum;
  logic [SUM_W-1:0] uncorr_sum;
  logic [32:0] corr_next;
  logic [32:0] uncorr_next;
  logic [31:0] corr_count_q;
  logic [31:0] uncorr_count_q;
  logic uncorr_seen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_evt_q   <= '0;
      uncorr_evt_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SRC; i++) begin
        corr_evt_q[i]   <= evt_i[i].valid & !evt_i[i].uncorr;
        uncorr_evt_q[i] <= evt_i[i].valid & evt_i[i].uncorr;
      end
    end
  end

  always_comb begin
    corr_sum   = '0;
    uncorr_sum = '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      corr_sum   = corr_sum + SUM_W'(corr_evt_q[i]);
      uncorr_sum = uncorr_sum + SUM_W'(uncorr_evt_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_sum_q    <= '0;
      uncorr_sum_q  <= '0;
      uncorr_seen_q <= 1'b0;
    end else begin
      corr_sum_q    <= corr_sum;
      uncorr_sum_q  <= uncorr_sum;
      uncorr_seen_q <= |uncorr_evt_q;
    end
  end

  assign corr_next   = {1'b0, corr_count_q} + 33'(corr_sum_q);
  assign uncorr_next = {1'b0, uncorr_count_q} + 33'(uncorr_sum_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_count_q   <= '0;
      uncorr_count_q <= '0;
    end else begin
      corr_count_q   <= corr_next[32] ? '1 : corr_next[31:0];
      uncorr_count_q <= uncorr_next[32] ? '1 : uncorr_next[31:0];
    end
  end

  assign corr_count_o   = corr_count_q;
  assign uncorr_count_o = uncorr_count_q;
  assign uncorr_seen_o  = uncorr_seen_q;
endmodule
