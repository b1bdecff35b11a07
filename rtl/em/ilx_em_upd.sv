// Exact-match update engine control: commands in order (probe, insert, delete, row
// clear and read), init sweep, epoch, flush filter, entry counts and completions;
// the way ports, the probe compare, the drain and flush scans and the search sit in
// their own units.
module ilx_em_upd
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS   = EM_DEF_ROWS,
    parameter int unsigned EM_SEARCH = EM_DEF_SEARCH,
    parameter int unsigned WAYS      = EM_DEF_WAYS
) (
    input  logic                               clk,
    input  logic                               rst_ni,
    // commands and completions
    input  logic                               regs_upd_cmd_valid_i,
    output logic                               upd_regs_cmd_ready_o,
    input  ilx_em_cmd_t                        regs_upd_cmd_i,
    output logic                               upd_regs_cpl_valid_o,
    input  logic                               regs_upd_cpl_ready_i,
    output ilx_em_cpl_t                        upd_regs_cpl_o,
    // way ports
    output ilx_em_way_req_t                    upd_pipe_way_req_o   [        WAYS],
    input  logic                               pipe_upd_way_ack_i   [        WAYS],
    input  ilx_em_way_rsp_t                    pipe_upd_way_rsp_i   [        WAYS],
    // engine hash port and seed load
    output ilx_em_hash_req_t                   upd_hash_req_o,
    input  ilx_em_hash_rsp_t                   hash_upd_rsp_i,
    output ilx_em_seed_load_t                  upd_hash_seed_o,
    input  logic                               hash_upd_seed_ready_i,
    input  logic                               hash_upd_seed_done_i,
    input  logic                               hash_init_done_i,
    // state seen by the pipe, slot generator and registers
    output logic              [   EPOCH_W-1:0] upd_epoch_o,
    output ilx_em_filter_t                     upd_pipe_filter_o,
    output logic                               upd_busy_o,
    output logic                               upd_init_done_o,
    output logic              [EM_COUNT_W-1:0] upd_regs_entries_o   [EM_NUM_KINDS]
);
  localparam int unsigned ROW_W = $clog2(EM_ROWS);
  localparam int unsigned CNT_W = $clog2(WAYS + 1);

  if (EM_ROWS < 4 || (EM_ROWS & (EM_ROWS - 1)) != 0) begin : g_rows_check
    $error("EM_ROWS must be a power of two of 4 or more");
  end
  if (WAYS < 3 || WAYS > EM_MAX_WAYS) begin : g_ways_check
    $error("WAYS must be 3 to 5");
  end

  typedef enum logic [3:0] {
    ST_INIT,      // reset sweep: every row of every way written empty
    ST_IDLE,
    ST_HASH,      // probe key on the engine hash port
    ST_PROBE,     // five candidate reads, then the decision
    ST_WRITE,     // probe or row-clear writes; the last ack is the change
    ST_SEARCH,    // insert handed to u_search
    ST_ROW_READ,
    ST_DRAIN,     // EM_REHASH in u_drain
    ST_FLUSH,     // EM_FLUSH in u_flush
    ST_CPL        // completion offered
  } state_e;

  typedef enum logic [1:0] {
    ENT_NONE,
    ENT_INC,
    ENT_DEC
  } entries_op_e;

  state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ilx_em_cmd_t cmd_q;  // reject is used at the take; row bits above ROW_W
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Way ports: search first, else the control (flush, drain or own request)
  // ---------------------------------------------------------------------------
  ilx_em_way_req_t main_req_q[WAYS];
  ilx_em_way_req_t flush_req[WAYS];
  ilx_em_way_req_t drain_req;
  ilx_em_way_req_t srch_way_req[WAYS];
  logic srch_way_ack[WAYS];
  logic main_ack[WAYS];
  logic flush_ack[WAYS];
  logic drain_ack;
  logic [WAYS-1:0] main_pend_after;  // own requests still unacked after this cycle
  logic [WAYS-1:0] ctl_rsp_valid_q;
  ilx_em_way_rsp_t ctl_rsp_q[WAYS];
  logic cmd_rsp_valid;  // response of the command's way (drain scan, row read)
  ilx_em_way_rsp_t cmd_rsp;
  logic [EM_WAY_W-1:0] drain_way;

  ilx_em_upd_ports #(
      .WAYS(WAYS)
  ) u_ports (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .main_req_i        (main_req_q),
      .flush_req_i       (flush_req),
      .drain_req_i       (drain_req),
      .drain_way_i       (drain_way),
      .srch_req_i        (srch_way_req),
      .main_ack_o        (main_ack),
      .flush_ack_o       (flush_ack),
      .drain_ack_o       (drain_ack),
      .srch_ack_o        (srch_way_ack),
      .upd_pipe_way_req_o(upd_pipe_way_req_o),
      .pipe_upd_way_ack_i(pipe_upd_way_ack_i),
      .pipe_upd_way_rsp_i(pipe_upd_way_rsp_i),
      .ctl_rsp_valid_o   (ctl_rsp_valid_q),
      .ctl_rsp_o         (ctl_rsp_q),
      .sel_way_i         (cmd_q.way),
      .sel_rsp_valid_o   (cmd_rsp_valid),
      .sel_rsp_o         (cmd_rsp)
  );

  always_comb begin
    for (int w = 0; w < WAYS; w++) main_pend_after[w] = main_req_q[w].valid & ~main_ack[w];
  end

  // ---------------------------------------------------------------------------
  // Search and move sequencer
  // ---------------------------------------------------------------------------
  logic                            main_srch_start_q;
  logic                            drain_srch_start;
  ilx_em_entry_t                   drain_srch_entry;
  logic             [EM_ROW_W-1:0] drain_srch_row;
  ilx_em_entry_t                   cmd_entry;
  ilx_em_rows_t                    probe_rows_q;
  ilx_em_entry_t                   srch_probe        [WAYS];
  logic                            srch_busy;
  logic                            srch_done;
  ilx_em_status_e                  srch_status;
  logic             [EM_WAY_W-1:0] srch_way;
  logic             [EM_ROW_W-1:0] srch_row;
  logic             [         3:0] srch_moves;
  logic             [         8:0] srch_reads;
  logic                            srch_change;
  ilx_em_hash_req_t                srch_hash_req;
  ilx_em_hash_req_t                ctl_hash_req_q;

  always_comb begin
    cmd_entry = '{
        valid: 1'b1,
        kind: cmd_q.kind,
        table_id: cmd_q.table_id,
        value: cmd_q.value,
        next_hop: cmd_q.next_hop,
        data: cmd_q.data
    };
    for (int w = 0; w < WAYS; w++) srch_probe[w] = ctl_rsp_q[w].data;
  end

  ilx_em_upd_search #(
      .EM_ROWS  (EM_ROWS),
      .EM_SEARCH(EM_SEARCH),
      .WAYS     (WAYS)
  ) u_search (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .ctl_srch_start_i    (main_srch_start_q | drain_srch_start),
      .ctl_srch_drain_i    (state_q == ST_DRAIN),
      .ctl_srch_entry_i    (state_q == ST_DRAIN ? drain_srch_entry : cmd_entry),
      .ctl_srch_rows_i     (probe_rows_q),
      .ctl_srch_probe_i    (srch_probe),
      .ctl_srch_drain_way_i(cmd_q.way),
      .ctl_srch_drain_row_i(drain_srch_row),
      .srch_ctl_busy_o     (srch_busy),
      .srch_ctl_done_o     (srch_done),
      .srch_ctl_status_o   (srch_status),
      .srch_ctl_way_o      (srch_way),
      .srch_ctl_row_o      (srch_row),
      .srch_ctl_moves_o    (srch_moves),
      .srch_ctl_reads_o    (srch_reads),
      .srch_ctl_change_o   (srch_change),
      .srch_way_req_o      (srch_way_req),
      .srch_way_ack_i      (srch_way_ack),
      .srch_way_rsp_i      (pipe_upd_way_rsp_i),
      .srch_hash_req_o     (srch_hash_req),
      .srch_hash_rsp_i     (hash_upd_rsp_i)
  );

  // The search owns the hash port while busy; the control hashes only probe keys.
  assign upd_hash_req_o = srch_hash_req.valid ? srch_hash_req : ctl_hash_req_q;

  // ---------------------------------------------------------------------------
  // Drain (EM_REHASH) and flush scans
  // ---------------------------------------------------------------------------
  logic                       drain_start_q;
  logic                       drain_done;
  ilx_em_status_e             drain_status;
  logic           [     15:0] drain_moved;
  logic                       flush_start_q;
  logic                       flush_first_ack;
  logic           [CNT_W-1:0] flush_clear_count;
  logic                       flush_done;
  logic           [     16:0] flush_cleared;
  logic           [     14:0] flush_skipped;
  logic                       drain_rsp_valid;

  assign drain_way = cmd_q.way;
  assign drain_rsp_valid = cmd_rsp_valid & (state_q == ST_DRAIN);

  ilx_em_upd_drain #(
      .EM_ROWS(EM_ROWS)
  ) u_drain (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .start_i        (drain_start_q),
      .way_i          (cmd_q.way),
      .seed_i         (cmd_q.seed),
      .drain_req_o    (drain_req),
      .way_ack_i      (drain_ack),
      .way_rsp_valid_i(drain_rsp_valid),
      .way_rsp_i      (cmd_rsp),
      .srch_start_o   (drain_srch_start),
      .srch_entry_o   (drain_srch_entry),
      .srch_row_o     (drain_srch_row),
      .srch_busy_i    (srch_busy),
      .srch_done_i    (srch_done),
      .srch_status_i  (srch_status),
      .seed_o         (upd_hash_seed_o),
      .seed_ready_i   (hash_upd_seed_ready_i),
      .seed_done_i    (hash_upd_seed_done_i),
      .done_o         (drain_done),
      .status_o       (drain_status),
      .moved_o        (drain_moved)
  );

  ilx_em_upd_flush #(
      .EM_ROWS(EM_ROWS),
      .WAYS   (WAYS)
  ) u_flush (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .start_i        (flush_start_q),
      .kind_i         (cmd_q.kind),
      .table_i        (cmd_q.table_id),
      .flush_req_o    (flush_req),
      .way_ack_i      (flush_ack),
      .way_rsp_valid_i(ctl_rsp_valid_q & {WAYS{state_q == ST_FLUSH}}),
      .way_rsp_i      (ctl_rsp_q),
      .first_ack_o    (flush_first_ack),
      .clear_count_o  (flush_clear_count),
      .done_o         (flush_done),
      .cleared_o      (flush_cleared),
      .skipped_o      (flush_skipped)
  );

  // ---------------------------------------------------------------------------
  // Probe decision: per-way flags registered from the registered responses
  // ---------------------------------------------------------------------------
  logic [    WAYS-1:0] probe_match_q;
  logic                probe_decide;
  logic                any_match;
  logic                all_same;
  logic                any_uncorr;
  logic                any_empty;
  logic [EM_WAY_W-1:0] match_way;
  logic [EM_WAY_W-1:0] uncorr_way;
  logic [EM_WAY_W-1:0] empty_way;

  ilx_em_upd_probe #(
      .WAYS(WAYS)
  ) u_probe (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .probe_i     (state_q == ST_PROBE),
      .cmd_entry_i (cmd_entry),
      .rsp_valid_i (ctl_rsp_valid_q),
      .rsp_i       (ctl_rsp_q),
      .decide_o    (probe_decide),
      .match_o     (probe_match_q),
      .any_match_o (any_match),
      .all_same_o  (all_same),
      .any_uncorr_o(any_uncorr),
      .any_empty_o (any_empty),
      .match_way_o (match_way),
      .uncorr_way_o(uncorr_way),
      .empty_way_o (empty_way)
  );

  function automatic logic [31:0] place_data(
      input logic [EM_WAY_W-1:0] way, input logic [EM_ROW_W-1:0] row, input logic [3:0] moves);
    ilx_em_cpl_place_t place;
    place = '0;
    place.way = way;
    place.row = row;
    place.moves = moves;
    return place;
  endfunction

  // ---------------------------------------------------------------------------
  // Command sequencing
  // ---------------------------------------------------------------------------
  logic init_done_q;
  logic [ROW_W-1:0] init_row_q;
  logic [EPOCH_W-1:0] epoch_q;
  ilx_em_filter_t filter_q;
  logic [EM_COUNT_W-1:0] entries_q[EM_NUM_KINDS];
  entries_op_e entries_op_q;  // applied at the change edge of ST_WRITE
  ilx_em_kind_e entries_kind_q;
  ilx_em_status_e cpl_status_q;
  logic [31:0] cpl_data_q;
  logic cpl_changed_q;
  ilx_em_entry_t cpl_row_entry_q;
  logic write_change;  // the last probe or clear write is acked now
  logic cmd_take;
  ilx_em_entry_t row_word;
  logic row_uncorr;
  logic row_rsp_valid;
  ilx_em_row_state_e row_state;

  assign cmd_take = upd_regs_cmd_ready_o && regs_upd_cmd_valid_i;
  assign write_change = (state_q == ST_WRITE) && (main_pend_after == '0);

  always_comb begin
    row_word = cmd_rsp.data;
    row_uncorr = cmd_rsp.ecc_uncorr;
    row_rsp_valid = cmd_rsp_valid;
    if (row_uncorr) row_state = EM_ROW_UNCORR;
    else if (row_word.valid) row_state = EM_ROW_VALID;
    else row_state = EM_ROW_EMPTY;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_INIT;
      cmd_q <= '0;
      init_done_q <= 1'b0;
      init_row_q <= '0;
      for (int w = 0; w < WAYS; w++) main_req_q[w] <= '0;
      ctl_hash_req_q <= '0;
      main_srch_start_q <= 1'b0;
      drain_start_q <= 1'b0;
      flush_start_q <= 1'b0;
      probe_rows_q <= '0;
      entries_op_q <= ENT_NONE;
      entries_kind_q <= EM_KIND_IPV4;
      cpl_status_q <= EM_ST_OK;
      cpl_data_q <= '0;
      cpl_changed_q <= 1'b0;
      cpl_row_entry_q <= '0;
    end else begin
      ctl_hash_req_q.valid <= 1'b0;
      main_srch_start_q <= 1'b0;
      drain_start_q <= 1'b0;
      flush_start_q <= 1'b0;
      for (int w = 0; w < WAYS; w++) if (main_ack[w]) main_req_q[w].valid <= 1'b0;

      unique case (state_q)
        ST_INIT: begin
          // One row of every way per cycle: each request is reloaded at the edge
          // of the ack that finishes the row in all ways.
          if (main_pend_after == '0) begin
            if (init_done_q) begin
              state_q <= ST_IDLE;
            end else begin
              for (int w = 0; w < WAYS; w++) begin
                main_req_q[w] <= '{
                    valid: 1'b1,
                    write: 1'b1,
                    row: EM_ROW_W'(init_row_q),
                    data: '0
                };
              end
              init_row_q <= init_row_q + 1'b1;
              if (init_row_q == ROW_W'(EM_ROWS - 1)) init_done_q <= 1'b1;
            end
          end
        end

        ST_IDLE: begin
          if (cmd_take) begin
            cmd_q <= regs_upd_cmd_i;
            cpl_data_q <= '0;
            cpl_changed_q <= 1'b0;
            cpl_row_entry_q <= '0;
            cpl_status_q <= regs_upd_cmd_i.reject;
            entries_op_q <= ENT_NONE;
            entries_kind_q <= regs_upd_cmd_i.kind;
            if (regs_upd_cmd_i.reject != EM_ST_OK) begin
              state_q <= ST_CPL;
            end else begin
              unique case (regs_upd_cmd_i.opcode)
                EM_INSERT, EM_DELETE: begin
                  ctl_hash_req_q <= '{
                      valid: 1'b1,
                      hkey: '{
                          kind: regs_upd_cmd_i.kind,
                          table_id: regs_upd_cmd_i.table_id,
                          value: regs_upd_cmd_i.value
                      },
                      id: '0
                  };
                  state_q <= ST_HASH;
                end
                EM_REHASH: begin
                  drain_start_q <= 1'b1;
                  state_q <= ST_DRAIN;
                end
                EM_FLUSH: begin
                  flush_start_q <= 1'b1;
                  state_q <= ST_FLUSH;
                end
                EM_CLEAR_ROW, EM_READ_ROW: begin
                  for (int w = 0; w < WAYS; w++) begin
                    if (regs_upd_cmd_i.way == EM_WAY_W'(w)) begin
                      main_req_q[w] <= '{
                          valid: 1'b1,
                          write: 1'b0,
                          row: EM_ROW_W'(regs_upd_cmd_i.row[ROW_W-1:0]),
                          data: '0
                      };
                    end
                  end
                  state_q <= ST_ROW_READ;
                end
                default: begin
                  cpl_status_q <= EM_ST_BAD_COMMAND;  // the framer rejects these first
                  state_q <= ST_CPL;
                end
              endcase
            end
          end
        end

        ST_HASH: begin
          if (hash_upd_rsp_i.valid) begin
            for (int w = 0; w < WAYS; w++) begin
              // a smaller build uses the low row bits
              probe_rows_q[w] <= EM_ROW_W'(hash_upd_rsp_i.rows[w][ROW_W-1:0]);
              main_req_q[w] <= '{
                  valid: 1'b1,
                  write: 1'b0,
                  row: EM_ROW_W'(hash_upd_rsp_i.rows[w][ROW_W-1:0]),
                  data: '0
              };
            end
            state_q <= ST_PROBE;
          end
        end

        ST_PROBE: begin
          if (probe_decide) begin
            if (cmd_q.opcode == EM_INSERT) begin
              if (any_match) begin
                cpl_status_q <= EM_ST_REPLACED;
                cpl_data_q   <= place_data(match_way, probe_rows_q[match_way], 4'd0);
                if (all_same) begin
                  state_q <= ST_CPL;
                end else begin
                  for (int w = 0; w < WAYS; w++) begin
                    if (probe_match_q[w]) begin
                      main_req_q[w] <= '{
                          valid: 1'b1,
                          write: 1'b1,
                          row: probe_rows_q[w],
                          data: cmd_entry
                      };
                    end
                  end
                  cpl_changed_q <= 1'b1;
                  state_q <= ST_WRITE;
                end
              end else if (any_uncorr) begin
                cpl_status_q <= EM_ST_ECC_ERROR;
                cpl_data_q <= place_data(uncorr_way, probe_rows_q[uncorr_way], 4'd0);
                state_q <= ST_CPL;
              end else if (any_empty) begin
                for (int w = 0; w < WAYS; w++) begin
                  if (empty_way == EM_WAY_W'(w)) begin
                    main_req_q[w] <= '{
                        valid: 1'b1,
                        write: 1'b1,
                        row: probe_rows_q[w],
                        data: cmd_entry
                    };
                  end
                end
                cpl_status_q <= EM_ST_OK;
                cpl_data_q <= place_data(empty_way, probe_rows_q[empty_way], 4'd0);
                cpl_changed_q <= 1'b1;
                entries_op_q <= ENT_INC;
                state_q <= ST_WRITE;
              end else begin
                main_srch_start_q <= 1'b1;
                state_q <= ST_SEARCH;
              end
            end else begin
              if (any_match) begin
                for (int w = 0; w < WAYS; w++) begin
                  if (probe_match_q[w]) begin
                    main_req_q[w] <= '{
                        valid: 1'b1,
                        write: 1'b1,
                        row: probe_rows_q[w],
                        data: '0
                    };
                  end
                end
                cpl_status_q <= EM_ST_OK;
                cpl_data_q <= place_data(match_way, probe_rows_q[match_way], 4'd0);
                cpl_changed_q <= 1'b1;
                entries_op_q <= ENT_DEC;
                state_q <= ST_WRITE;
              end else if (any_uncorr) begin
                cpl_status_q <= EM_ST_ECC_ERROR;
                cpl_data_q <= place_data(uncorr_way, probe_rows_q[uncorr_way], 4'd0);
                state_q <= ST_CPL;
              end else begin
                cpl_status_q <= EM_ST_NOT_FOUND;
                state_q <= ST_CPL;
              end
            end
          end
        end

        ST_WRITE: begin
          if (write_change) state_q <= ST_CPL;
        end

        ST_SEARCH: begin
          if (srch_done) begin
            cpl_status_q <= srch_status;
            unique case (srch_status)
              EM_ST_OK: begin
                cpl_data_q <= place_data(srch_way, srch_row, srch_moves);
                cpl_changed_q <= 1'b1;
              end
              EM_ST_TABLE_FULL: cpl_data_q <= 32'(srch_reads);
              default: cpl_data_q <= place_data(srch_way, srch_row, 4'd0);
            endcase
            state_q <= ST_CPL;
          end
        end

        ST_ROW_READ: begin
          if (row_rsp_valid) begin
            cpl_row_entry_q <= row_state == EM_ROW_EMPTY ? '0 : row_word;
            cpl_data_q <= {
              15'd0, cmd_q.way, row_state, row_state == EM_ROW_EMPTY ? EM_DATA_W'(0) : row_word.data
            };
            cpl_status_q <= EM_ST_OK;
            if (cmd_q.opcode == EM_CLEAR_ROW && row_state != EM_ROW_EMPTY) begin
              for (int w = 0; w < WAYS; w++) begin
                if (cmd_q.way == EM_WAY_W'(w)) begin
                  main_req_q[w] <= '{
                      valid: 1'b1,
                      write: 1'b1,
                      row: EM_ROW_W'(cmd_q.row[ROW_W-1:0]),
                      data: '0
                  };
                end
              end
              cpl_changed_q <= 1'b1;
              // an uncorrectable row counts against the kind as read
              entries_op_q <= (row_word.valid && row_word.kind != EM_KIND_RESERVED) ?
                  ENT_DEC : ENT_NONE;
              entries_kind_q <= row_word.kind;
              state_q <= ST_WRITE;
            end else begin
              state_q <= ST_CPL;
            end
          end
        end

        ST_DRAIN: begin
          if (drain_done) begin
            cpl_status_q <= drain_status;
            cpl_data_q <= 32'(drain_moved);
            state_q <= ST_CPL;
          end
        end

        ST_FLUSH: begin
          if (flush_done) begin
            cpl_status_q <= flush_skipped != '0 ? EM_ST_ECC_ERROR : EM_ST_OK;
            cpl_data_q <= {flush_skipped, flush_cleared};
            cpl_changed_q <= 1'b1;
            state_q <= ST_CPL;
          end
        end

        ST_CPL: begin
          if (regs_upd_cpl_ready_i) state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch, filter and entry counts: change only at the edge ending the ack cycle
  // of the write that makes the change (the flush: of its first access)
  // ---------------------------------------------------------------------------
  logic epoch_advance;
  logic insert_change;
  logic in_flush;

  assign in_flush = (state_q == ST_FLUSH);

  assign insert_change = (state_q == ST_SEARCH) && srch_change;
  assign epoch_advance = write_change | insert_change | flush_first_ack;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q  <= '0;
      filter_q <= '0;
    end else begin
      if (epoch_advance) epoch_q <= epoch_q + 1'b1;
      if (flush_first_ack) begin
        filter_q <= '{active: 1'b1, kind: cmd_q.kind, table_id: cmd_q.table_id};
      end else if (state_q == ST_FLUSH && flush_done) begin
        filter_q.active <= 1'b0;
      end
    end
  end

  for (genvar k = 0; k < EM_NUM_KINDS; k++) begin : g_entries
    logic inc;
    logic dec;
    logic flush_kind;
    assign inc = (insert_change || (write_change && entries_op_q == ENT_INC)) &&
                 entries_kind_q == ilx_em_kind_e'(k);
    assign dec = write_change && entries_op_q == ENT_DEC && entries_kind_q == ilx_em_kind_e'(k);
    assign flush_kind = (state_q == ST_FLUSH) && cmd_q.kind == ilx_em_kind_e'(k);
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        entries_q[k] <= '0;
      end else if (inc) begin
        entries_q[k] <= entries_q[k] + 1'b1;
      end else if (dec) begin
        entries_q[k] <= entries_q[k] - 1'b1;
      end else if (flush_kind && flush_clear_count != '0) begin
        entries_q[k] <= entries_q[k] - EM_COUNT_W'(flush_clear_count);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign upd_regs_cmd_ready_o = (state_q == ST_IDLE) && hash_init_done_i;
  assign upd_regs_cpl_valid_o = (state_q == ST_CPL);
  always_comb begin
    upd_regs_cpl_o = '{
        opcode: cmd_q.opcode,
        status: cpl_status_q,
        tag: cmd_q.tag,
        epoch: epoch_q,
        data: cpl_data_q,
        changed: cpl_changed_q,
        row_entry: cpl_row_entry_q
    };
  end
  assign upd_epoch_o = epoch_q;
  assign upd_pipe_filter_o = filter_q;
  assign upd_busy_o = (state_q != ST_IDLE);
  assign upd_init_done_o = init_done_q & (state_q != ST_INIT) & hash_init_done_i;
  assign upd_regs_entries_o = entries_q;

endmodule
