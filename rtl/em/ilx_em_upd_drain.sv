// EM_REHASH of ilx_em_upd: scan of the drained way one read per update slot ahead of
// the moves (at most two found entries queued), one drain job at a time in the
// search, then the seed load and the quiet window.
module ilx_em_upd_drain
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS = EM_DEF_ROWS
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              start_i,          // one-cycle pulse
    input  logic              [ EM_WAY_W-1:0] way_i,            // held for the command
    input  logic              [EM_SEED_W-1:0] seed_i,
    // scan reads of the drained way
    output ilx_em_way_req_t                   drain_req_o,
    input  logic                              way_ack_i,
    input  logic                              way_rsp_valid_i,  // registered response
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilx_em_way_rsp_t                   way_rsp_i,        // valid and ecc_corr not needed
    /* verilator lint_on UNUSEDSIGNAL */
    // drain jobs
    output logic                              srch_start_o,
    output ilx_em_entry_t                     srch_entry_o,
    output logic              [ EM_ROW_W-1:0] srch_row_o,
    input  logic                              srch_busy_i,
    input  logic                              srch_done_i,
    input  ilx_em_status_e                    srch_status_i,
    // seed load
    output ilx_em_seed_load_t                 seed_o,
    input  logic                              seed_ready_i,
    input  logic                              seed_done_i,
    // result
    output logic                              done_o,           // one-cycle pulse
    output ilx_em_status_e                    status_o,
    output logic              [         15:0] moved_o
);
  localparam int unsigned ROW_W = $clog2(EM_ROWS);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUIET_W = $clog2(EM_QUIET_CYCLES + 1);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_SCAN,       // scan and moves
    PH_SEED,       // seed load offered
    PH_SEED_WAIT,  // matrix being expanded
    PH_QUIET       // keys hashed with the old matrix still to be observed
  } phase_e;

  phase_e phase_q;
  logic [ROW_W-1:0] scan_row_q;
  logic scan_end_q;  // every row read or requested
  logic req_valid_q;
  logic [ROW_W-1:0] req_row_q;
  logic [1:0] pend_q;  // reads requested, response not yet taken
  ilx_em_entry_t queue_entry_q[QUEUE_DEPTH];
  logic [ROW_W-1:0] queue_row_q[QUEUE_DEPTH];
  logic queue_head_q;
  logic [1:0] queue_count_q;
  logic job_q;  // a drain job in the search
  logic start_q;
  ilx_em_entry_t srch_entry_q;
  logic [ROW_W-1:0] srch_row_q;
  logic stop_ecc_q;  // uncorrectable word met in the drained way
  logic fail_q;  // a job ended TABLE_FULL or ECC_ERROR
  ilx_em_status_e status_q;
  logic [15:0] moved_q;
  logic seed_valid_q;
  logic [QUIET_W-1:0] quiet_q;
  logic done_q;

  logic req_free;
  logic issue_read;
  logic push;
  logic pop;
  logic scan_idle;  // no read requested or in flight, no job
  logic queue_tail;
  logic [ROW_W-1:0] rd_row_q[QUEUE_DEPTH];
  logic rd_wr_q;
  logic rd_rd_q;
  logic [ROW_W-1:0] req_row_of_rsp;

  assign req_free = ~req_valid_q | way_ack_i;
  assign issue_read = (phase_q == PH_SCAN) && req_free && !scan_end_q && !stop_ecc_q &&
                      !fail_q && (3'(queue_count_q) + 3'(pend_q) < 3'(QUEUE_DEPTH));
  assign push = (phase_q == PH_SCAN) && way_rsp_valid_i && !stop_ecc_q && !fail_q &&
                !way_rsp_i.ecc_uncorr && way_rsp_i.data.valid;
  assign pop = (phase_q == PH_SCAN) && !job_q && !start_q && !srch_busy_i && !fail_q &&
               (queue_count_q != '0);
  assign scan_idle = !req_valid_q && (pend_q == '0) && !job_q && !start_q;
  assign queue_tail = queue_head_q ^ queue_count_q[0];  // with a pop, the freed slot is reused

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      scan_row_q <= '0;
      scan_end_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_row_q <= '0;
      pend_q <= '0;
      queue_head_q <= 1'b0;
      queue_count_q <= '0;
      job_q <= 1'b0;
      start_q <= 1'b0;
      stop_ecc_q <= 1'b0;
      fail_q <= 1'b0;
      status_q <= EM_ST_OK;
      moved_q <= '0;
      seed_valid_q <= 1'b0;
      quiet_q <= '0;
      done_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      done_q  <= 1'b0;
      if (start_i) begin
        phase_q <= PH_SCAN;
        scan_row_q <= '0;
        scan_end_q <= 1'b0;
        pend_q <= '0;
        queue_head_q <= 1'b0;
        queue_count_q <= '0;
        job_q <= 1'b0;
        stop_ecc_q <= 1'b0;
        fail_q <= 1'b0;
        status_q <= EM_ST_OK;
        moved_q <= '0;
      end else begin
        // scan reads: request held until its ack
        if (way_ack_i) req_valid_q <= 1'b0;
        if (issue_read) begin
          req_valid_q <= 1'b1;
          req_row_q   <= scan_row_q;
          scan_row_q  <= scan_row_q + 1'b1;
          if (scan_row_q == ROW_W'(EM_ROWS - 1)) scan_end_q <= 1'b1;
        end
        pend_q <= pend_q + 2'(issue_read) - 2'(way_rsp_valid_i && phase_q == PH_SCAN);
        if (phase_q == PH_SCAN && way_rsp_valid_i && way_rsp_i.ecc_uncorr && !fail_q) begin
          stop_ecc_q <= 1'b1;
        end
        // queue of found entries
        if (push) begin
          queue_entry_q[queue_tail] <= way_rsp_i.data;
          queue_row_q[queue_tail]   <= req_row_of_rsp;
        end
        if (pop) begin
          start_q <= 1'b1;
          job_q <= 1'b1;
          queue_head_q <= ~queue_head_q;
        end
        queue_count_q <= queue_count_q + 2'(push) - 2'(pop);
        // job results
        if (job_q && srch_done_i) begin
          job_q <= 1'b0;
          if (srch_status_i == EM_ST_OK) begin
            moved_q <= moved_q + 1'b1;
          end else begin
            fail_q   <= 1'b1;
            status_q <= srch_status_i;
          end
        end

        unique case (phase_q)
          PH_SCAN: begin
            if (scan_idle) begin
              if (fail_q) begin
                done_q  <= 1'b1;
                phase_q <= PH_IDLE;
              end else if (queue_count_q == '0 && stop_ecc_q) begin
                status_q <= EM_ST_ECC_ERROR;
                done_q   <= 1'b1;
                phase_q  <= PH_IDLE;
              end else if (queue_count_q == '0 && scan_end_q) begin
                seed_valid_q <= 1'b1;  // the way holds no valid entry now
                phase_q <= PH_SEED;
              end
            end
          end
          PH_SEED: begin
            if (seed_ready_i) begin
              seed_valid_q <= 1'b0;
              phase_q <= PH_SEED_WAIT;
            end
          end
          PH_SEED_WAIT: begin
            if (seed_done_i) begin
              quiet_q <= QUIET_W'(EM_QUIET_CYCLES);
              phase_q <= PH_QUIET;
            end
          end
          PH_QUIET: begin
            if (quiet_q <= QUIET_W'(1)) begin
              done_q  <= 1'b1;
              phase_q <= PH_IDLE;
            end else begin
              quiet_q <= quiet_q - 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // The row of each response: reads return in request order, so a small FIFO of
  // requested rows (as deep as the reads in flight) names them.
  assign req_row_of_rsp = rd_row_q[rd_rd_q];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wr_q <= 1'b0;
      rd_rd_q <= 1'b0;
    end else if (start_i) begin
      rd_wr_q <= 1'b0;
      rd_rd_q <= 1'b0;
    end else begin
      if (issue_read) rd_wr_q <= ~rd_wr_q;
      if (way_rsp_valid_i && phase_q == PH_SCAN) rd_rd_q <= ~rd_rd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_read) rd_row_q[rd_wr_q] <= scan_row_q;
  end

  // Job fields from flops, stable for the whole job.
  always_ff @(posedge clk) begin
    if (pop) begin
      srch_entry_q <= queue_entry_q[queue_head_q];
      srch_row_q   <= queue_row_q[queue_head_q];
    end
  end

  assign drain_req_o = '{valid: req_valid_q, write: 1'b0, row: EM_ROW_W'(req_row_q), data: '0};
  assign srch_start_o = start_q;
  assign srch_entry_o = srch_entry_q;
  assign srch_row_o = EM_ROW_W'(srch_row_q);
  assign seed_o = '{valid: seed_valid_q, way: way_i, seed: seed_i};
  assign done_o = done_q;
  assign status_o = status_q;
  assign moved_o = moved_q;

endmodule
