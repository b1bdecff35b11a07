// ECC error logs: a holding register per source, a round-robin move of one
// record per cycle into a corrected or an uncorrectable 16-record log, each
// behind a filter of its last 16 logged (RAM id, address); event counters.
module ilx_regs_ecc_log
  import ilx_pkg::*;
#(
    parameter int unsigned NUM_PORT_SRC = NUM_ECC_SRC + 2,  // evt_i[i] is RAM id i
    parameter int unsigned NUM_CTX_SRC = NUM_LPM_ECC,  // sources below it name a route table
    parameter int unsigned LOG_DEPTH = 16,
    parameter int unsigned FILTER_DEPTH = 16,
    parameter int unsigned CE_LOG_RAM_ID = RAM_ID_CE_LOG,  // the log RAMs' ids follow the ports
    parameter int unsigned UE_LOG_RAM_ID = RAM_ID_UE_LOG,
    localparam int unsigned NUM_LOGS = 2,  // LOG_CE, LOG_UE
    localparam int unsigned CNT_W = $clog2(LOG_DEPTH + 1),
    localparam int unsigned NUM_SRC = NUM_PORT_SRC + NUM_LOGS,  // and the two log RAMs
    localparam int unsigned SUM_W = $clog2(NUM_SRC + 1)
) (
    input logic clk,
    input logic rst_ni,
    // The source gives the RAM id, and the table fields past NUM_CTX_SRC (0 there).
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_ecc_evt_t evt_i[NUM_PORT_SRC],
    /* verilator lint_on UNUSEDSIGNAL */
    // per log: index 0 corrected, 1 uncorrectable
    input logic pop_i[NUM_LOGS],
    input logic clear_overflow_i[NUM_LOGS],
    input logic filter_clear_i[NUM_LOGS],
    output ilx_ecc_evt_t head_o[NUM_LOGS],  // valid = log not empty
    output logic head_damaged_o[NUM_LOGS],  // unreadable in the log RAM
    output logic [CNT_W-1:0] count_o[NUM_LOGS],
    output logic overflow_o[NUM_LOGS],
    output logic [31:0] corr_count_o,
    output logic [31:0] uncorr_count_o,
    output logic uncorr_seen_o  // pulse: an uncorrectable event
);
  localparam int unsigned LOG_CE = 0;
  localparam int unsigned LOG_UE = 1;
  localparam int unsigned FILTER_PTR_W = $clog2(FILTER_DEPTH);
  localparam int unsigned RAM_ID_W = 6;

  if (NUM_PORT_SRC != CE_LOG_RAM_ID || UE_LOG_RAM_ID != CE_LOG_RAM_ID + 1) begin : g_id_check
    $error("the log RAMs' ids must follow the port sources");
  end

  // The filter key of a record: which word of which RAM.
  typedef struct packed {
    logic [RAM_ID_W-1:0]   ram_id;
    logic [ECC_ADDR_W-1:0] addr;
  } ecc_key_t;

  // A log entry; its log gives the uncorrectable bit.
  typedef struct packed {
    ecc_key_t              key;
    logic [SYNDROME_W-1:0] syndrome;
    logic                  ctx_valid;
    ilx_route_ctx_t        ctx;
  } ecc_rec_t;
  localparam int unsigned REC_W = $bits(ecc_rec_t);

  // What a holding register keeps of an event; the table fields only below NUM_CTX_SRC.
  typedef struct packed {
    logic                  uncorr;
    logic [ECC_ADDR_W-1:0] addr;
    logic [SYNDROME_W-1:0] syndrome;
  } hold_rec_t;

  typedef struct packed {
    logic           valid;
    ilx_route_ctx_t ctx;
  } hold_ctx_t;

  // Events of the port sources, then of the two log RAMs (RAM id and table
  // fields as at evt_i).
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_ecc_evt_t src_evt[NUM_SRC];
  /* verilator lint_on UNUSEDSIGNAL */
  ilx_ecc_evt_t log_ram_evt[NUM_LOGS];

  for (genvar i = 0; i < NUM_PORT_SRC; i++) begin : g_port_src
    assign src_evt[i] = evt_i[i];
  end
  for (genvar g = 0; g < NUM_LOGS; g++) begin : g_log_src
    assign src_evt[NUM_PORT_SRC+g] = log_ram_evt[g];
  end

  // ---------------------------------------------------------------------------
  // Holding registers. One record waits per source; an uncorrectable event
  // replaces a corrected one. A record lost here for a different word than the
  // one kept sets its log's overflow; a repeat of the kept word is not a loss.
  // ---------------------------------------------------------------------------
  logic      [NUM_SRC-1:0] hold_valid_q;
  hold_rec_t               hold_rec_q     [NUM_SRC];
  logic      [NUM_SRC-1:0] grant;
  logic      [NUM_SRC-1:0] hold_load;
  logic      [NUM_SRC-1:0] hold_lost_ce;
  logic      [NUM_SRC-1:0] hold_lost_ue;
  logic                    hold_lost_ce_q;
  logic                    hold_lost_ue_q;

  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) begin
      logic busy;
      logic replace;
      logic same_word;
      busy = src_evt[i].valid & hold_valid_q[i] & !grant[i];
      replace = busy & src_evt[i].uncorr & !hold_rec_q[i].uncorr;
      same_word = (src_evt[i].addr == hold_rec_q[i].addr);  // same source, same RAM
      hold_load[i] = src_evt[i].valid & (!hold_valid_q[i] | grant[i] | replace);
      // replace loses the held CE; otherwise a busy register loses the event
      hold_lost_ce[i] = busy & !same_word & (replace | !src_evt[i].uncorr);
      hold_lost_ue[i] = busy & !same_word & !replace & src_evt[i].uncorr;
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

    // Record data: read only under hold_valid_q.
    always_ff @(posedge clk) begin
      if (hold_load[i]) begin
        hold_rec_q[i].uncorr   <= src_evt[i].uncorr;
        hold_rec_q[i].addr     <= src_evt[i].addr;
        hold_rec_q[i].syndrome <= src_evt[i].syndrome;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_lost_ce_q <= 1'b0;
      hold_lost_ue_q <= 1'b0;
    end else begin
      hold_lost_ce_q <= |hold_lost_ce;
      hold_lost_ue_q <= |hold_lost_ue;
    end
  end

  // ---------------------------------------------------------------------------
  // Move: one record per cycle, whatever the logs hold, so no source waits on
  // them. The arbiter and the wide mux end at a flop; the filter compare runs
  // on the registered record in the next cycle. The grant's index is the RAM id.
  // ---------------------------------------------------------------------------
  ecc_rec_t       move_rec;
  logic           move_uncorr;
  logic           move_ctx_valid;
  ilx_route_ctx_t move_ctx;
  logic           move_valid_q;
  ecc_rec_t       move_rec_q;
  logic           move_uncorr_q;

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
    move_uncorr = 1'b0;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (grant[i]) begin
        move_rec.key.ram_id = move_rec.key.ram_id | RAM_ID_W'(i);
        move_rec.key.addr = move_rec.key.addr | hold_rec_q[i].addr;
        move_rec.syndrome = move_rec.syndrome | hold_rec_q[i].syndrome;
        move_uncorr = move_uncorr | hold_rec_q[i].uncorr;
      end
    end
    move_rec.ctx_valid = move_ctx_valid;
    move_rec.ctx = move_ctx;
  end

  // Table fields: held and moved only for the sources that have them.
  if (NUM_CTX_SRC > 0) begin : g_ctx
    hold_ctx_t hold_ctx_q[NUM_CTX_SRC];

    for (genvar i = 0; i < NUM_CTX_SRC; i++) begin : g_hold_ctx
      always_ff @(posedge clk) begin
        if (hold_load[i]) begin
          hold_ctx_q[i].valid <= src_evt[i].ctx_valid;
          hold_ctx_q[i].ctx   <= src_evt[i].ctx_valid ? src_evt[i].ctx : '0;
        end
      end
    end

    always_comb begin
      move_ctx_valid = 1'b0;
      move_ctx = '0;
      for (int i = 0; i < NUM_CTX_SRC; i++) begin
        if (grant[i]) begin
          move_ctx_valid = move_ctx_valid | hold_ctx_q[i].valid;
          move_ctx = move_ctx | hold_ctx_q[i].ctx;
        end
      end
    end
  end else begin : g_no_ctx
    assign move_ctx_valid = 1'b0;
    assign move_ctx = '0;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
    end else begin
      move_valid_q <= |hold_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      move_rec_q    <= '0;
      move_uncorr_q <= 1'b0;
    end else if (|hold_valid_q) begin
      move_rec_q    <= move_rec;
      move_uncorr_q <= move_uncorr;
    end
  end

  // ---------------------------------------------------------------------------
  // Logs: filter compare, push or drop, filter update in the same cycle, so
  // the next record already sees this one in the filter. The filter stays in
  // flops: every record is compared with all its keys in one cycle. The log is
  // a register-file FIFO with SECDED whose head waits in its output register,
  // so an APB read of the head needs no wait state.
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < NUM_LOGS; g++) begin : g_log
    logic     [FILTER_DEPTH-1:0] filter_valid_q;
    ecc_key_t                    filter_key_q   [FILTER_DEPTH];
    logic     [FILTER_PTR_W-1:0] filter_ptr_q;
    logic     [FILTER_DEPTH-1:0] filter_match;
    logic                        rec_here;
    logic                        filter_hit;
    logic                        push_ready;
    logic                        push;
    logic                        drop;
    logic                        pop_valid;
    logic     [       REC_W-1:0] head_bits;
    logic                        head_uncorr;
    logic                        hold_lost_q;
    logic                        overflow_q;

    assign rec_here = move_valid_q & (move_uncorr_q == (g == LOG_UE));

    always_comb begin
      for (int e = 0; e < FILTER_DEPTH; e++) begin
        filter_match[e] = filter_valid_q[e] & (filter_key_q[e] == move_rec_q.key);
      end
    end
    assign filter_hit = |filter_match;
    assign push = rec_here & !filter_hit & push_ready;
    assign drop = rec_here & !filter_hit & !push_ready;

    ilx_fifo #(
        .WIDTH       (REC_W),
        .DEPTH       (LOG_DEPTH),
        .RAM_ID      (CE_LOG_RAM_ID + g),
        .BYPASS      (1'b1),
        .ALWAYS_MACRO(1'b1)
    ) u_log (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .push_valid_i(push),
        .push_ready_o(push_ready),
        .push_data_i (move_rec_q),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_i[g]),
        .pop_data_o  (head_bits),
        .pop_uncorr_o(head_uncorr),
        .count_o     (count_o[g]),
        .ecc_evt_o   (log_ram_evt[g])
    );

    // A record logged in the cycle of a clear enters the emptied filter.
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        filter_valid_q <= '0;
      end else if (push || filter_clear_i[g]) begin
        filter_valid_q <= (filter_clear_i[g] ? '0 : filter_valid_q) |
            (push ? (FILTER_DEPTH'(1) << filter_ptr_q) : '0);
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        filter_ptr_q <= '0;
      end else if (push) begin
        filter_ptr_q <= filter_ptr_q + FILTER_PTR_W'(1);
      end
    end

    // Keys need no reset: each is read only under its valid bit.
    always_ff @(posedge clk) begin
      if (push) filter_key_q[filter_ptr_q] <= move_rec_q.key;
    end

    assign hold_lost_q = (g == LOG_UE) ? hold_lost_ue_q : hold_lost_ce_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        overflow_q <= 1'b0;
      end else if (drop || hold_lost_q) begin
        overflow_q <= 1'b1;  // a new loss wins over a clear in the same cycle
      end else if (clear_overflow_i[g]) begin
        overflow_q <= 1'b0;
      end
    end

    always_comb begin
      ecc_rec_t head_rec;
      head_rec = ecc_rec_t'(head_bits);
      head_o[g] = '0;
      head_damaged_o[g] = 1'b0;
      if (pop_valid) begin
        head_o[g].valid     = 1'b1;
        head_o[g].uncorr    = (g == LOG_UE);
        head_o[g].ram_id    = head_rec.key.ram_id;
        head_o[g].addr      = head_rec.key.addr;
        head_o[g].syndrome  = head_rec.syndrome;
        head_o[g].ctx_valid = (NUM_CTX_SRC > 0) && head_rec.ctx_valid;  // none even if damaged
        head_o[g].ctx       = (NUM_CTX_SRC > 0) ? head_rec.ctx : '0;
        head_damaged_o[g]   = head_uncorr;
      end
    end

    assign overflow_o[g] = overflow_q;
  end

  // ---------------------------------------------------------------------------
  // Counters: register the event bits, count them, then add with saturation.
  // Every event counts, filtered or dropped.
  // ---------------------------------------------------------------------------
  logic [NUM_SRC-1:0] corr_evt_q;
  logic [NUM_SRC-1:0] uncorr_evt_q;
  logic [  SUM_W-1:0] corr_sum_q;
  logic [  SUM_W-1:0] uncorr_sum_q;
  logic [  SUM_W-1:0] corr_sum;
  logic [  SUM_W-1:0] uncorr_sum;
  logic [       32:0] corr_next;
  logic [       32:0] uncorr_next;
  logic [       31:0] corr_count_q;
  logic [       31:0] uncorr_count_q;
  logic               uncorr_seen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_evt_q   <= '0;
      uncorr_evt_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SRC; i++) begin
        corr_evt_q[i]   <= src_evt[i].valid & !src_evt[i].uncorr;
        uncorr_evt_q[i] <= src_evt[i].valid & src_evt[i].uncorr;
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
