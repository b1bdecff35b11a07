// Copy engine for the result bank: streams an old result array into a new
// block with one entry inserted, replaced or removed; entries shift across
// words through a two-word window of old words.
module ilx_lpm_upd_result_copy
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  res_job_t                               job_i,
    input  logic                [RESULT_PTR_W-1:0] dst_base_i,
    output logic                                   busy_o,
    output logic                                   err_o,
    output ilx_result_upd_req_t                    req_o,
    input  logic                                   ack_i,
    // rsp valid is implied by the ack timing; the data comes corrected
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilx_result_upd_rsp_t                    rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    R_IDLE,
    R_FILL,
    R_READ,
    R_WAIT,
    R_WRITE
  } res_state_e;

  localparam int unsigned LAT_W = $clog2(UPD_RD_LAT + 1);

  res_state_e                          state_q;
  res_state_e                          state_d;
  /* verilator lint_off UNUSEDSIGNAL */
  res_job_t                            job_q;  // counts kept as word counts below
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [RESULT_PTR_W-1:0] dst_q;
  logic             [     WORDS_W-1:0] old_words_q;
  logic             [     WORDS_W-1:0] new_words_q;
  logic             [     WORDS_W-1:0] word_q;  // new word being built
  logic             [     WORDS_W-1:0] rd_q;  // old words shifted into the window
  ilx_result_word_t                    lo_q;
  ilx_result_word_t                    hi_q;
  logic             [       LAT_W-1:0] lat_q;
  logic                                err_q;

  // Newest old word that new word j needs: j, or j+1 when removing.
  logic             [     WORDS_W-1:0] need;
  logic                                window_ready;
  assign need = (job_q.mode == RES_REMOVE) ? (word_q + 1'b1) : word_q;
  assign window_ready = (rd_q > need);

  always_comb begin
    state_d = state_q;
    case (state_q)
      R_IDLE:  if (start_i) state_d = R_FILL;
      R_FILL: begin
        if (word_q == new_words_q) state_d = R_IDLE;
        else if (window_ready) state_d = R_WRITE;
        else if (rd_q < old_words_q) state_d = R_READ;
        // else: past the old array, shift in an empty word and stay
      end
      R_READ:  if (ack_i) state_d = R_WAIT;
      R_WAIT:  if (lat_q == '0) state_d = R_FILL;
      R_WRITE: if (ack_i) state_d = R_FILL;
      default: state_d = R_IDLE;
    endcase
  end

  logic shift_zero;
  logic shift_read;
  assign shift_zero = (state_q == R_FILL) && (word_q != new_words_q) && !window_ready &&
      (rd_q >= old_words_q);
  assign shift_read = (state_q == R_WAIT) && (lat_q == '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= R_IDLE;
      word_q  <= '0;
      rd_q    <= '0;
      lat_q   <= '0;
      err_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == R_IDLE && start_i) begin
        word_q <= '0;
        rd_q   <= '0;
        err_q  <= 1'b0;
      end
      if (shift_zero || shift_read) begin
        rd_q <= rd_q + 1'b1;
      end
      if (state_q == R_WRITE && ack_i) begin
        word_q <= word_q + 1'b1;
      end
      if (state_q == R_READ && ack_i) begin
        lat_q <= LAT_W'(UPD_RD_LAT - 1);
      end else if (state_q == R_WAIT && lat_q != '0) begin
        lat_q <= lat_q - 1'b1;
      end
      if (shift_read && rsp_i.ecc_uncorr) begin
        err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == R_IDLE && start_i) begin
      job_q       <= job_i;
      dst_q       <= dst_base_i;
      old_words_q <= result_words(job_i.old_count);
      new_words_q <= result_words(job_i.new_count);
      lo_q        <= '0;
      hi_q        <= '0;
    end else if (shift_zero) begin
      lo_q <= hi_q;
      hi_q <= '0;
    end else if (shift_read) begin
      lo_q <= hi_q;
      hi_q <= rsp_i.data;  // corrected: the copy is written clean
    end
  end

  // New word j from the window: INSERT and COPY/REPLACE see hi = old[j],
  // lo = old[j-1]; REMOVE sees lo = old[j], hi = old[j+1].
  ilx_result_word_t wdata;
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [CNT_W-1:0] entry;
      logic [ NH_W-1:0] lane;
      entry = CNT_W'({word_q, 2'(l)});
      case (job_q.mode)
        RES_INSERT: begin
          if (entry < job_q.index) lane = hi_q.nh[l];
          else if (entry == job_q.index) lane = job_q.nh;
          else if (l == 0) lane = lo_q.nh[LANES-1];
          else lane = hi_q.nh[(l+LANES-1)%LANES];
        end
        RES_REMOVE: begin
          if (entry < job_q.index) lane = lo_q.nh[l];
          else if (l == LANES - 1) lane = hi_q.nh[0];
          else lane = lo_q.nh[(l+1)%LANES];
        end
        RES_REPLACE: lane = (entry == job_q.index) ? job_q.nh : hi_q.nh[l];
        default: lane = hi_q.nh[l];
      endcase
      wdata.nh[l] = (entry < job_q.new_count) ? lane : '0;  // unused lanes read as 0
    end
  end

  always_comb begin
    req_o = '0;
    req_o.valid = (state_q == R_READ) || (state_q == R_WRITE);
    req_o.write = (state_q == R_WRITE);
    req_o.addr  = (state_q == R_WRITE) ? (dst_q | RESULT_PTR_W'(word_q)) :
        (job_q.src_base | RESULT_PTR_W'(rd_q));
    req_o.data = wdata;
  end

  assign busy_o = (state_q != R_IDLE);
  assign err_o  = err_q;

endmodule
