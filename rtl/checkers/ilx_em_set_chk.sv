// Set invariants of ilx_em_upd seen at its ports: E1 presence and E2 uniqueness of one
// tracked key, no stale copy of it, and the way writes of a path in path order. A shadow
// of the ways follows the acked writes; the formal harness also reads its rows from it.
`ifndef SYNTHESIS
module ilx_em_set_chk
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS            = EM_DEF_ROWS,
    parameter int unsigned WAYS               = EM_DEF_WAYS,
    parameter bit          TRACK_FIRST_INSERT = 1'b1,         // track the first insert's key
    parameter bit          FULL_SCAN          = 1'b0          // count the key's rows each cycle
) (
    input logic                            clk,
    input logic                            rst_ni,
    input logic                            regs_upd_cmd_valid_i,
    input logic                            upd_regs_cmd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input ilx_em_cmd_t                     regs_upd_cmd_i,
    input logic                            upd_regs_cpl_valid_o,
    input logic                            regs_upd_cpl_ready_i,
    input ilx_em_cpl_t                     upd_regs_cpl_o,
    input ilx_em_way_req_t                 upd_pipe_way_req_o   [WAYS],
    input logic                            pipe_upd_way_ack_i   [WAYS],
    input ilx_em_hash_req_t                upd_hash_req_o,
    input ilx_em_hash_rsp_t                hash_upd_rsp_i,
    input ilx_em_seed_load_t               upd_hash_seed_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            hash_upd_seed_ready_i,
    input logic                            hash_upd_seed_done_i,
    input logic              [EPOCH_W-1:0] upd_epoch_o,
    input logic                            upd_init_done_o,
    input ilx_em_hkey_t                    track_hkey_i                  // or this key
);
  localparam int unsigned ROW_W = $clog2(EM_ROWS);
  localparam int unsigned PAYLOAD_W = NH_W + EM_DATA_W;

  typedef struct packed {
    logic [EM_WAY_W-1:0] way;
    logic [ROW_W-1:0]    row;
  } loc_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ilx_em_hkey_t entry_hkey(input ilx_em_entry_t e);
    return '{kind: e.kind, table_id: e.table_id, value: e.value};
  endfunction

  function automatic logic [PAYLOAD_W-1:0] entry_payload(input ilx_em_entry_t e);
    return {e.next_hop, e.data};
  endfunction

  function automatic ilx_em_hkey_t cmd_hkey(input ilx_em_cmd_t c);
    return '{kind: c.kind, table_id: c.table_id, value: c.value};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Shadow of the ways: the data of every acked write (no reset, as the RAM)
  // ---------------------------------------------------------------------------
  ilx_em_entry_t             shadow_q[WAYS] [EM_ROWS];
  logic          [ WAYS-1:0] wr;
  logic          [ROW_W-1:0] wr_row  [WAYS];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      wr[w]     = pipe_upd_way_ack_i[w] & upd_pipe_way_req_o[w].valid & upd_pipe_way_req_o[w].write;
      wr_row[w] = upd_pipe_way_req_o[w].row[ROW_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WAYS; w++) begin
      if (wr[w]) shadow_q[w][wr_row[w]] <= upd_pipe_way_req_o[w].data;
    end
  end

  // ---------------------------------------------------------------------------
  // The command in progress (one at a time) and the epoch at its accept
  // ---------------------------------------------------------------------------
  logic                       cmd_accept;
  logic                       cpl_take;
  logic                       busy_q;
  ilx_em_cmd_t                cmd_q;
  logic         [EPOCH_W-1:0] accept_epoch_q;
  logic                       clear_hits_track_q;  // row clear of the row holding the tracked key
  logic                       track_valid_q;
  ilx_em_hkey_t               track_q;
  ilx_em_hkey_t               track;
  logic                       track_valid;
  logic                       cmd_is_track;
  logic                       changed_now;

  assign cmd_accept   = regs_upd_cmd_valid_i & upd_regs_cmd_ready_o;
  assign cpl_take     = upd_regs_cpl_valid_o & regs_upd_cpl_ready_i;
  assign track        = TRACK_FIRST_INSERT ? track_q : track_hkey_i;
  assign track_valid  = TRACK_FIRST_INSERT ? track_valid_q : 1'b1;
  assign cmd_is_track = track_valid && cmd_hkey(cmd_q) == track;
  assign changed_now  = busy_q && upd_epoch_o != accept_epoch_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q             <= 1'b0;
      cmd_q              <= '0;
      accept_epoch_q     <= '0;
      clear_hits_track_q <= 1'b0;
      track_valid_q      <= 1'b0;
      track_q            <= '0;
    end else begin
      if (cpl_take) busy_q <= 1'b0;
      if (cmd_accept) begin
        busy_q <= 1'b1;
        cmd_q <= regs_upd_cmd_i;
        accept_epoch_q <= upd_epoch_o;
        clear_hits_track_q <= regs_upd_cmd_i.way < EM_WAY_W'(WAYS) && shadow_q[
            regs_upd_cmd_i.way][regs_upd_cmd_i.row[ROW_W-1:0]].valid && entry_hkey(
            shadow_q[regs_upd_cmd_i.way][regs_upd_cmd_i.row[ROW_W-1:0]]
        ) == track;
        if (!track_valid_q && regs_upd_cmd_i.opcode == EM_INSERT &&
            regs_upd_cmd_i.reject == EM_ST_OK) begin
          track_valid_q <= 1'b1;
          track_q       <= cmd_hkey(regs_upd_cmd_i);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked key in S: by the completions, plus the change of the command in
  // progress once its epoch step has been seen (the change and the step share an edge)
  // ---------------------------------------------------------------------------
  logic                 in_set_q;  // by completions
  logic [PAYLOAD_W-1:0] payload_q;
  logic                 in_set_now;
  logic [PAYLOAD_W-1:0] payload_now;
  logic                 cmd_removes_track;
  logic                 cmd_ok_insert;

  always_comb begin
    cmd_removes_track = 1'b0;
    case (cmd_q.opcode)
      EM_DELETE: cmd_removes_track = cmd_is_track;
      EM_FLUSH:
      cmd_removes_track = track_valid && cmd_q.kind == track.kind &&
                                        cmd_q.table_id == track.table_id;
      EM_CLEAR_ROW: cmd_removes_track = clear_hits_track_q;
      default: cmd_removes_track = 1'b0;
    endcase
    in_set_now  = in_set_q;
    payload_now = payload_q;
    if (changed_now && cmd_q.reject == EM_ST_OK) begin
      if (cmd_q.opcode == EM_INSERT && cmd_is_track) begin
        in_set_now  = 1'b1;
        payload_now = {cmd_q.next_hop, cmd_q.data};
      end
      if (cmd_removes_track) in_set_now = 1'b0;
    end
  end

  assign cmd_ok_insert = cmd_q.opcode == EM_INSERT && (upd_regs_cpl_o.status == EM_ST_OK ||
                                                       upd_regs_cpl_o.status == EM_ST_REPLACED);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_set_q  <= 1'b0;
      payload_q <= '0;
    end else if (cpl_take && busy_q && cmd_q.reject == EM_ST_OK) begin
      if (cmd_ok_insert && cmd_is_track) begin
        in_set_q  <= 1'b1;
        payload_q <= {cmd_q.next_hop, cmd_q.data};
      end
      if (upd_regs_cpl_o.changed && cmd_removes_track) in_set_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked key's candidate rows, from the engine hash port (the matrices in
  // force); a way's row is unknown from its seed load until the key is hashed again
  // ---------------------------------------------------------------------------
  logic                         hash_req_track_q;
  logic         [EM_NODE_W-1:0] hash_req_id_q;
  logic         [     WAYS-1:0] rows_known_q;
  ilx_em_rows_t                 rows_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_req_track_q <= 1'b0;
      hash_req_id_q    <= '0;
      rows_known_q     <= '0;
      rows_q           <= '0;
    end else begin
      hash_req_track_q <= upd_hash_req_o.valid && track_valid && upd_hash_req_o.hkey == track;
      hash_req_id_q    <= upd_hash_req_o.id;
      if (hash_upd_rsp_i.valid && hash_req_track_q && hash_upd_rsp_i.id == hash_req_id_q) begin
        rows_q       <= hash_upd_rsp_i.rows;
        rows_known_q <= '1;
      end
      if ((upd_hash_seed_o.valid && hash_upd_seed_ready_i) || hash_upd_seed_done_i) begin
        for (int w = 0; w < WAYS; w++) begin
          if (upd_hash_seed_o.way == EM_WAY_W'(w)) rows_known_q[w] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Copies: a valid write of a key already held in another row. Writes of one
  // edge (different ways) are judged together against the rows before the edge.
  // ---------------------------------------------------------------------------
  logic [WAYS-1:0] wr_copy;  // write i copies an entry held at copy_src[i]
  loc_t            copy_src                                                        [WAYS];
  logic [WAYS-1:0] copy_same_payload;
  logic [WAYS-1:0] copy_open;  // its source is not rewritten at the same edge
  logic [WAYS-1:0] wr_legal;
  logic            last_src_valid_q;
  loc_t            last_src_q;  // source of the last copy, still holding the entry

  always_comb begin
    for (int i = 0; i < WAYS; i++) begin
      wr_copy[i]           = 1'b0;
      copy_src[i]          = '0;
      copy_same_payload[i] = 1'b1;
      copy_open[i]         = 1'b0;
      wr_legal[i]          = 1'b1;
    end
    if (wr != '0) begin
      for (int i = 0; i < WAYS; i++) begin
        if (wr[i] && upd_pipe_way_req_o[i].data.valid) begin
          for (int w = 0; w < WAYS; w++) begin
            for (int r = 0; r < EM_ROWS; r++) begin
              if (!wr_copy[i] && !(w == i && r == int'(wr_row[i])) && shadow_q[w][r].valid &&
                  entry_hkey(
                      shadow_q[w][r]
                  ) == entry_hkey(
                      upd_pipe_way_req_o[i].data
                  )) begin
                wr_copy[i] = 1'b1;
                copy_src[i] = '{way: EM_WAY_W'(w), row: ROW_W'(r)};
                copy_same_payload[i] = entry_payload(shadow_q[w][r]) ==
                    entry_payload(upd_pipe_way_req_o[i].data);
              end
            end
          end
        end
      end
      for (int i = 0; i < WAYS; i++) begin
        if (wr_copy[i]) begin
          copy_open[i] = 1'b1;
          for (int j = 0; j < WAYS; j++) begin
            if (wr[j] && copy_src[i] == loc_t'{way: EM_WAY_W'(j), row: wr_row[j]}) begin
              copy_open[i] = 1'b0;
            end
          end
        end
      end
      // A write lands on an empty row, on the source of the last copy or of a copy at
      // the same edge, on its own key (replace), or clears what the command removes.
      for (int i = 0; i < WAYS; i++) begin
        if (wr[i]) begin
          automatic ilx_em_entry_t old = shadow_q[i][wr_row[i]];
          automatic ilx_em_entry_t new_entry = upd_pipe_way_req_o[i].data;
          automatic loc_t          dst = '{way: EM_WAY_W'(i), row: wr_row[i]};
          automatic logic          src_of_copy = last_src_valid_q && last_src_q == dst;
          for (int j = 0; j < WAYS; j++) begin
            if (wr_copy[j] && copy_src[j] == dst) src_of_copy = 1'b1;
          end
          if (new_entry.valid) begin
            wr_legal[i] = !old.valid || src_of_copy ||
                          (busy_q && cmd_q.opcode == EM_INSERT &&
                           entry_hkey(old) == cmd_hkey(cmd_q) &&
                entry_hkey(new_entry) == cmd_hkey(cmd_q));
          end else begin
            wr_legal[i] = !old.valid || src_of_copy ||
                          (busy_q && cmd_q.opcode == EM_DELETE &&
                           entry_hkey(old) == cmd_hkey(cmd_q)) ||
                (busy_q && cmd_q.opcode == EM_FLUSH && old.kind == cmd_q.kind && old.table_id ==
                 cmd_q.table_id) || (busy_q && cmd_q.opcode == EM_CLEAR_ROW &&
                                     cmd_q.way == dst.way && cmd_q.row[ROW_W-1:0] == dst.row);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_src_valid_q <= 1'b0;
      last_src_q       <= '0;
    end else if (!upd_init_done_o) begin
      last_src_valid_q <= 1'b0;  // the init sweep is no move
    end else if (copy_open != '0) begin
      last_src_valid_q <= 1'b1;
      for (int i = 0; i < WAYS; i++) begin
        if (copy_open[i]) last_src_q <= copy_src[i];
      end
    end else begin
      for (int i = 0; i < WAYS; i++) begin
        if (wr[i] && last_src_q == loc_t'{way: EM_WAY_W'(i), row: wr_row[i]}) begin
          last_src_valid_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked key: rows holding it, and whether a candidate row holds it with its payload
  // ---------------------------------------------------------------------------
  logic [          2:0] track_count;  // rows holding the tracked key (saturates at 7)
  logic [          2:0] track_count_q;
  logic                 track_at_candidate;
  logic                 copy_of_track_open;
  logic [PAYLOAD_W-1:0] last_src_payload;

  function automatic logic holds_track(input ilx_em_entry_t e, input ilx_em_hkey_t k);
    return e.valid && entry_hkey(e) == k;
  endfunction

  if (FULL_SCAN) begin : g_full_scan
    always_comb begin
      track_count = '0;
      for (int w = 0; w < WAYS; w++) begin
        for (int r = 0; r < EM_ROWS; r++) begin
          if (holds_track(shadow_q[w][r], track) && track_count != 3'd7) track_count += 3'd1;
        end
      end
    end
    assign track_count_q = track_count;
  end else begin : g_count
    // Counted at the writes; exact once the init sweep has written every row.
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        track_count_q <= '0;
      end else if (!upd_init_done_o || !track_valid) begin
        track_count_q <= '0;
      end else begin
        automatic logic [2:0] count = track_count_q;
        for (int w = 0; w < WAYS; w++) begin
          if (wr[w]) begin
            if (holds_track(shadow_q[w][wr_row[w]], track)) count -= 3'd1;
            if (holds_track(upd_pipe_way_req_o[w].data, track)) count += 3'd1;
          end
        end
        track_count_q <= count;
      end
    end
    assign track_count = track_count_q;
  end

  always_comb begin
    track_at_candidate = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (rows_known_q[w] && holds_track(
              shadow_q[w][rows_q[w][ROW_W-1:0]], track
          ) && entry_payload(
              shadow_q[w][rows_q[w][ROW_W-1:0]]
          ) == payload_now)
        track_at_candidate = 1'b1;
    end
    copy_of_track_open = last_src_valid_q &&
        holds_track(shadow_q[last_src_q.way][last_src_q.row], track);
    last_src_payload = entry_payload(shadow_q[last_src_q.way][last_src_q.row]);
  end

  // ---------------------------------------------------------------------------
  // Properties (one boolean each, checked in every cycle after init)
  // ---------------------------------------------------------------------------
  logic check;
  logic e1_present;
  logic e2_unique;
  logic e2_no_stale;
  logic order_legal;
  logic order_copy_payload;
  logic order_one_open;
  logic order_on_source;
  logic cpl_no_open_copy;
  logic cpl_changed_epoch;
  logic one_command;

  assign check = upd_init_done_o && track_valid;
  assign e1_present = !in_set_now || track_at_candidate;
  assign e2_unique = track_count <= 3'd1 || (track_count == 3'd2 && copy_of_track_open &&
                                             last_src_payload == payload_now);
  // A flush leaves S at its filter and clears the rows behind it.
  assign e2_no_stale = in_set_now || track_count == '0 ||
                       (busy_q && cmd_q.opcode == EM_FLUSH && cmd_removes_track);
  assign order_legal = &wr_legal;
  assign order_copy_payload = &copy_same_payload;
  assign order_one_open = $countones(copy_open) <= 1;
  // Path order: while a copy is open the next write of any way lands on its source
  // (the next copy, the new key, the drain's clear or the stop's clear), never elsewhere.
  always_comb begin
    order_on_source = 1'b1;
    for (int i = 0; i < WAYS; i++) begin
      automatic loc_t dst = '{way: EM_WAY_W'(i), row: wr_row[i]};
      if (last_src_valid_q && wr[i] && dst != last_src_q) order_on_source = 1'b0;
    end
  end
  assign cpl_no_open_copy = !cpl_take || !last_src_valid_q;
  assign cpl_changed_epoch = !cpl_take || !busy_q ||
                             (upd_regs_cpl_o.changed == changed_now &&
                              upd_epoch_o == accept_epoch_q + EPOCH_W'(upd_regs_cpl_o.changed));
  assign one_command = !cmd_accept || !busy_q || cpl_take;

`ifdef FORMAL
  always_comb begin
    if (rst_ni && check) begin
      a_e1_present : assert (e1_present);
      a_e2_unique : assert (e2_unique);
      a_e2_no_stale : assert (e2_no_stale);
      a_cpl_changed_epoch : assert (cpl_changed_epoch);
    end
    if (rst_ni && upd_init_done_o) begin
      a_order_legal : assert (order_legal);
      a_order_copy_payload : assert (order_copy_payload);
      a_order_one_open : assert (order_one_open);
      a_order_on_source : assert (order_on_source);
      a_cpl_no_open_copy : assert (cpl_no_open_copy);
      a_one_command : assert (one_command);
    end
  end
`else
  // disable iff samples the asynchronous reset: assertion-only use
  // verilator lint_off SYNCASYNCNET
  a_e1_present :
  assert property (@(posedge clk) disable iff (!rst_ni) check |-> e1_present)
  else $error("E1: the tracked key is in S but at none of its candidate rows with its payload");
  a_e2_unique :
  assert property (@(posedge clk) disable iff (!rst_ni) check |-> e2_unique)
  else $error("E2: the tracked key is held in %0d rows outside a move", track_count);
  a_e2_no_stale :
  assert property (@(posedge clk) disable iff (!rst_ni) check |-> e2_no_stale)
  else $error("the tracked key is not in S but a row still holds it");
  a_cpl_changed_epoch :
  assert property (@(posedge clk) disable iff (!rst_ni) check |-> cpl_changed_epoch)
  else $error("completion changed bit disagrees with the epoch steps of its command");
  a_order_legal :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_init_done_o |-> order_legal)
  else $error("way write out of path order: its row held another entry");
  a_order_copy_payload :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_init_done_o |-> order_copy_payload)
  else $error("a move copied an entry with another payload");
  a_order_one_open :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_init_done_o |-> order_one_open)
  else $error("two copies left open at one edge");
  a_order_on_source :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_init_done_o |-> order_on_source)
  else $error("a write away from the source of the open copy (path order)");
  a_cpl_no_open_copy :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_init_done_o |-> cpl_no_open_copy)
  else $error("command completed with an entry in two rows");
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_init_done_o |-> one_command)
  else $error("a command accepted before the previous one completed");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule

`ifndef FORMAL
bind ilx_em_upd ilx_em_set_chk #(
    .EM_ROWS(EM_ROWS),
    .WAYS   (WAYS)
) u_set_chk (
    .clk                  (clk),
    .rst_ni               (rst_ni),
    .regs_upd_cmd_valid_i (regs_upd_cmd_valid_i),
    .upd_regs_cmd_ready_o (upd_regs_cmd_ready_o),
    .regs_upd_cmd_i       (regs_upd_cmd_i),
    .upd_regs_cpl_valid_o (upd_regs_cpl_valid_o),
    .regs_upd_cpl_ready_i (regs_upd_cpl_ready_i),
    .upd_regs_cpl_o       (upd_regs_cpl_o),
    .upd_pipe_way_req_o   (upd_pipe_way_req_o),
    .pipe_upd_way_ack_i   (pipe_upd_way_ack_i),
    .upd_hash_req_o       (upd_hash_req_o),
    .hash_upd_rsp_i       (hash_upd_rsp_i),
    .upd_hash_seed_o      (upd_hash_seed_o),
    .hash_upd_seed_ready_i(hash_upd_seed_ready_i),
    .hash_upd_seed_done_i (hash_upd_seed_done_i),
    .upd_epoch_o          (upd_epoch_o),
    .upd_init_done_o      (upd_init_done_o),
    .track_hkey_i         ('0)
);
`endif
`endif
