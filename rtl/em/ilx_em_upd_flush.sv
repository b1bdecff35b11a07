// EM_FLUSH of ilx_em_upd: the first access reads row 0 of every way (its ack starts
// the filter); then per way a scan pointer and a 4-deep queue of rows to clear, a
// queued clear taking the way's slot before the next read.
module ilx_em_upd_flush
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS = EM_DEF_ROWS,
    parameter int unsigned WAYS    = EM_DEF_WAYS,
    localparam int unsigned CNT_W  = $clog2(WAYS + 1)
) (
    input logic clk,
    input logic rst_ni,
    input logic start_i,  // one-cycle pulse
    input ilx_em_kind_e kind_i,  // held for the command
    input logic [EM_TABLE_W-1:0] table_i,
    output ilx_em_way_req_t flush_req_o[WAYS],
    input logic way_ack_i[WAYS],
    input logic [WAYS-1:0] way_rsp_valid_i,  // registered responses
    input ilx_em_way_rsp_t way_rsp_i[WAYS],
    output logic first_ack_o,  // the filter starts at this edge
    output logic [CNT_W-1:0] clear_count_o,  // clears performed this cycle
    output logic done_o,  // one-cycle pulse
    output logic [16:0] cleared_o,
    output logic [14:0] skipped_o  // saturating
);
  localparam int unsigned ROW_W = $clog2(EM_ROWS);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);

  logic            active_q;
  logic            first_q;  // the first access not yet acked
  logic [    16:0] cleared_q;
  logic [    14:0] skipped_q;
  logic            done_q;
  logic [WAYS-1:0] way_idle;  // scan done, nothing queued, requested or in flight
  logic [WAYS-1:0] way_ack;
  logic [WAYS-1:0] clear_ack;
  logic [WAYS-1:0] skip;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic                       req_valid_q;
    logic                       req_write_q;
    logic          [ ROW_W-1:0] req_row_q;
    logic          [ ROW_W-1:0] scan_row_q;
    logic                       scan_end_q;
    logic          [ ROW_W-1:0] rsp_row_q;  // reads return in row order
    logic          [QCNT_W-1:0] pend_q;  // reads requested, response not yet taken
    logic          [ ROW_W-1:0] queue_row_q                                        [QUEUE_DEPTH];
    logic          [QPTR_W-1:0] queue_head_q;
    logic          [QCNT_W-1:0] queue_count_q;
    logic                       free;
    logic                       load_clear;
    logic                       load_read;
    logic                       push;
    logic                       rsp_valid;
    /* verilator lint_off UNUSEDSIGNAL */
    ilx_em_entry_t              word;  // only valid, kind and table are compared
    /* verilator lint_on UNUSEDSIGNAL */
    logic          [QPTR_W-1:0] queue_tail;

    assign rsp_valid = active_q && way_rsp_valid_i[w];
    assign word = way_rsp_i[w].data;
    assign free = ~req_valid_q | way_ack_i[w];
    assign load_clear = active_q && !first_q && free && (queue_count_q != '0);
    assign load_read = active_q && !first_q && free && (queue_count_q == '0) && !scan_end_q &&
                       ((queue_count_q + pend_q) < QCNT_W'(QUEUE_DEPTH));
    assign push = rsp_valid && !way_rsp_i[w].ecc_uncorr && word.valid &&
                  (word.kind == kind_i) && (word.table_id == table_i);
    assign queue_tail = queue_head_q + QPTR_W'(queue_count_q);
    assign way_ack[w] = way_ack_i[w] & req_valid_q;
    assign clear_ack[w] = way_ack_i[w] & req_valid_q & req_write_q;
    assign skip[w] = rsp_valid && way_rsp_i[w].ecc_uncorr;
    assign way_idle[w] = scan_end_q && !req_valid_q && (pend_q == '0) && (queue_count_q == '0);

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid_q <= 1'b0;
        req_write_q <= 1'b0;
        req_row_q <= '0;
        scan_row_q <= '0;
        scan_end_q <= 1'b0;
        rsp_row_q <= '0;
        pend_q <= '0;
        queue_head_q <= '0;
        queue_count_q <= '0;
      end else if (start_i) begin
        // first access: row 0 of every way, raised together
        req_valid_q <= 1'b1;
        req_write_q <= 1'b0;
        req_row_q <= '0;
        scan_row_q <= ROW_W'(1);
        scan_end_q <= 1'b0;
        rsp_row_q <= '0;
        pend_q <= QCNT_W'(1);
        queue_head_q <= '0;
        queue_count_q <= '0;
      end else begin
        if (way_ack_i[w]) req_valid_q <= 1'b0;
        if (load_clear) begin
          req_valid_q <= 1'b1;
          req_write_q <= 1'b1;
          req_row_q <= queue_row_q[queue_head_q];
          queue_head_q <= queue_head_q + 1'b1;
        end else if (load_read) begin
          req_valid_q <= 1'b1;
          req_write_q <= 1'b0;
          req_row_q   <= scan_row_q;
          scan_row_q  <= scan_row_q + 1'b1;
          if (scan_row_q == ROW_W'(EM_ROWS - 1)) scan_end_q <= 1'b1;
        end
        pend_q <= pend_q + QCNT_W'(load_read) - QCNT_W'(rsp_valid);
        queue_count_q <= queue_count_q + QCNT_W'(push) - QCNT_W'(load_clear);
        if (rsp_valid) rsp_row_q <= rsp_row_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push) queue_row_q[queue_tail] <= rsp_row_q;
    end

    assign flush_req_o[w] = '{
            valid: req_valid_q,
            write: req_write_q,
            row: EM_ROW_W'(req_row_q),
            data: '0
        };
  end

  logic [CNT_W-1:0] skip_count;
  logic [     15:0] skipped_sum;

  always_comb begin
    clear_count_o = '0;
    skip_count = '0;
    for (int w = 0; w < WAYS; w++) begin
      clear_count_o = clear_count_o + CNT_W'(clear_ack[w]);
      skip_count = skip_count + CNT_W'(skip[w]);
    end
    skipped_sum = {1'b0, skipped_q} + 16'(skip_count);
  end

  assign first_ack_o = active_q && first_q && (way_ack != '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_q <= 1'b0;
      cleared_q <= '0;
      skipped_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        active_q  <= 1'b1;
        first_q   <= 1'b1;
        cleared_q <= '0;
        skipped_q <= '0;
      end else if (active_q) begin
        if (first_ack_o) first_q <= 1'b0;
        cleared_q <= cleared_q + 17'(clear_count_o);
        skipped_q <= skipped_sum[15] ? '1 : skipped_sum[14:0];
        if (!first_q && (&way_idle)) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign cleared_o = cleared_q;
  assign skipped_o = skipped_q;

endmodule
