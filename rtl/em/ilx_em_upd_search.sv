// Breadth-first search for a cuckoo displacement path, in the reference order of the
// exact-match interface (Search and placement), for inserts and drains; the path found
// is executed by the move sequencer ilx_em_upd_move.
module ilx_em_upd_search
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned EM_ROWS   = EM_DEF_ROWS,
    parameter int unsigned EM_SEARCH = EM_DEF_SEARCH,
    parameter int unsigned WAYS      = EM_DEF_WAYS
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    // one job at a time: start only while busy is low
    input  logic                            ctl_srch_start_i,
    input  logic                            ctl_srch_drain_i,
    input  ilx_em_entry_t                   ctl_srch_entry_i,
    input  ilx_em_rows_t                    ctl_srch_rows_i,
    input  ilx_em_entry_t                   ctl_srch_probe_i    [WAYS],
    input  logic             [EM_WAY_W-1:0] ctl_srch_drain_way_i,
    /* verilator lint_off UNUSEDSIGNAL */  // row bits past EM_ROWS are zero
    input  logic             [EM_ROW_W-1:0] ctl_srch_drain_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            srch_ctl_busy_o,
    output logic                            srch_ctl_done_o,
    output ilx_em_status_e                  srch_ctl_status_o,
    output logic             [EM_WAY_W-1:0] srch_ctl_way_o,
    output logic             [EM_ROW_W-1:0] srch_ctl_row_o,
    output logic             [         3:0] srch_ctl_moves_o,
    output logic             [         8:0] srch_ctl_reads_o,
    output logic                            srch_ctl_change_o,
    // way ports and engine hash port, passed through by the control while busy
    output ilx_em_way_req_t                 srch_way_req_o      [WAYS],
    input  logic                            srch_way_ack_i      [WAYS],
    input  ilx_em_way_rsp_t                 srch_way_rsp_i      [WAYS],
    output ilx_em_hash_req_t                srch_hash_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // valid: due one cycle after each request (checker)
    input  ilx_em_hash_rsp_t                srch_hash_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);
  localparam int unsigned ROW_W = $clog2(EM_ROWS);
  localparam int unsigned NODES = EM_SEARCH + WAYS;  // every node a search can read, and level 1
  localparam int unsigned NODE_W = $clog2(NODES + 1);
  localparam int unsigned WIN = 8;  // read-ahead window after the processed node
  localparam int unsigned WIN_W = $clog2(WIN);
  localparam int unsigned LVL_W = EM_DEPTH_W;  // a node keeps depth - 1
  localparam int unsigned LAST_LVL = EM_MAX_DEPTH - 1;  // depth 8: read, never expanded
  localparam int unsigned READS_W = 9;
  localparam int unsigned WIDX_W = $clog2(WAYS);  // way index into the port arrays

  if (EM_ROWS < 4 || (EM_ROWS & (EM_ROWS - 1)) != 0) begin : g_rows_check
    $error("EM_ROWS must be a power of two of 4 or more");
  end
  if (EM_SEARCH < 8 || EM_SEARCH > EM_MAX_SEARCH) begin : g_search_check
    $error("EM_SEARCH must be 8 to 256");
  end
  if (WAYS < 3 || WAYS > EM_MAX_WAYS) begin : g_ways_check
    $error("WAYS must be 3 to 5");
  end

  typedef struct packed {
    logic [EM_WAY_W-1:0] way;
    logic [ROW_W-1:0]    row;
    logic [NODE_W-1:0]   parent;
    logic [LVL_W-1:0]    lvl;
  } node_t;

  typedef logic [WAYS-1:0][ROW_W-1:0] node_rows_t;  // the node's entry hashed, per way

  typedef enum logic [2:0] {
    S_IDLE,
    S_HASH_ENTRY,  // drain: candidate rows of the drained entry
    S_SEARCH,
    S_END,         // search over: outstanding reads and hashes retire
    S_MOVE,
    S_DONE
  } state_e;

  /* verilator lint_off UNUSEDSIGNAL */  // the payload is not hashed
  function automatic ilx_em_hkey_t entry_hkey(input ilx_em_entry_t entry);
    return '{kind: entry.kind, table_id: entry.table_id, value: entry.value};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  state_e state_q;
  logic drain_q;
  ilx_em_entry_t entry_q;
  logic [EM_WAY_W-1:0] drain_way_q;
  logic [ROW_W-1:0] drain_row_q;
  logic found_q;
  ilx_em_status_e status_q;
  logic [EM_WAY_W-1:0] result_way_q;
  logic [EM_ROW_W-1:0] result_row_q;
  logic [3:0] moves_q;
  logic [READS_W-1:0] reads_q;

  // node store: (way, row, parent, depth) in append order
  node_t store_q[NODES];
  logic [NODE_W-1:0] tail_q;
  logic [NODE_W-1:0] proc_q;  // node being processed
  logic [NODE_W-1:0] fill_q;  // next node to enter the window

  // window: node i in slot i mod WIN, from proc_q to proc_q + WIN - 1
  logic win_filled_q[WIN];
  logic win_req_q[WIN];  // read issued (or none needed)
  logic win_rsp_q[WIN];  // status known
  logic win_empty_q[WIN];
  logic win_uncorr_q[WIN];
  logic win_hashed_q[WIN];  // valid entry hashed: rows known
  node_t win_node_q[WIN];
  node_rows_t win_rows_q[WIN];

  // ancestors of the processed node, by level (depth - 1)
  logic chain_ok_q[EM_MAX_DEPTH];
  logic [NODE_W-1:0] chain_idx_q[EM_MAX_DEPTH];
  logic [EM_WAY_W-1:0] chain_way_q[EM_MAX_DEPTH];
  logic [ROW_W-1:0] chain_row_q[EM_MAX_DEPTH];
  logic walk_started_q;
  logic walk_done_q;
  logic [LVL_W-1:0] walk_lvl_q;
  logic [NODE_W-1:0] walk_node_q;

  // per bank: the search's read request, its response pipeline and hash buffer
  ilx_em_way_req_t bank_req_q[WAYS];
  logic [NODE_W-1:0] bank_node_q[WAYS];
  logic bank_ack_d1_q[WAYS];
  logic bank_ack_d2_q[WAYS];  // response on the port this cycle
  logic buf_pend_q[WAYS];  // valid entry waiting for the hash port
  ilx_em_hkey_t buf_hkey_q[WAYS];

  ilx_em_hash_req_t hash_req_q;
  logic hash_wait_q;  // response of last cycle's request is on the port

  // the path found: the empty node and its level
  logic [EM_WAY_W-1:0] end_way_q;
  logic [ROW_W-1:0] end_row_q;
  logic [LVL_W-1:0] end_lvl_q;

  // ---------------------------------------------------------------------------
  // Processing of node proc_q: status and chain, then end, skip or expand
  // ---------------------------------------------------------------------------
  logic [WIN_W-1:0] proc_slot;
  node_t proc_node;
  logic proc_known;
  logic [LVL_W-1:0] walk_lvl;
  logic [NODE_W-1:0] walk_node;
  logic walk_hit;
  logic walk_step;
  logic chain_ready;
  logic eval;
  logic proc_counted;
  logic [READS_W-1:0] reads_next;
  logic proc_found;
  logic proc_limit;
  logic proc_expand;
  logic proc_advance;
  logic proc_exhausted;
  logic [WAYS-1:0] child_keep;
  logic [NODE_W-1:0] read_end;  // nodes past this index are never read

  assign proc_slot = proc_q[WIN_W-1:0];
  assign proc_node = win_node_q[proc_slot];
  assign proc_known = win_filled_q[proc_slot] && win_rsp_q[proc_slot] &&
                      (win_empty_q[proc_slot] || win_uncorr_q[proc_slot] ||
                       win_hashed_q[proc_slot]);
  assign read_end = drain_q ? NODE_W'(NODES - 1) : NODE_W'(NODES);

  // The chain is rebuilt by parent pointers, one store read a cycle, from the top
  // level down to the first level that already holds the right ancestor.
  assign walk_lvl = walk_started_q ? walk_lvl_q : proc_node.lvl - LVL_W'(1);
  assign walk_node = walk_started_q ? walk_node_q : proc_node.parent;
  assign walk_hit = chain_ok_q[walk_lvl] && (chain_idx_q[walk_lvl] == walk_node);
  assign chain_ready = walk_done_q ||
                       (win_filled_q[proc_slot] && (proc_node.lvl == '0 || walk_hit));
  assign walk_step = (state_q == S_SEARCH) && win_filled_q[proc_slot] && !chain_ready;

  assign eval = (state_q == S_SEARCH) && proc_known && chain_ready;
  assign proc_counted = (proc_node.lvl != '0);  // level-1 rows are not counted
  assign reads_next = reads_q + READS_W'(proc_counted);
  assign proc_found = eval && win_empty_q[proc_slot];
  assign proc_limit = eval && !proc_found && proc_counted && (reads_next == READS_W'(EM_SEARCH));
  assign proc_advance = eval && !proc_found && !proc_limit;
  assign proc_expand = proc_advance && !win_uncorr_q[proc_slot] &&
                       (proc_node.lvl != LVL_W'(LAST_LVL));

  // Children in ascending way order: not the node's own way, not the drained way, not
  // equal to an ancestor (all ancestors compared at once).
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic ancestor_hit;
      ancestor_hit = 1'b0;
      for (int k = 0; k < LAST_LVL; k++) begin
        if (LVL_W'(k) < proc_node.lvl && chain_way_q[k] == EM_WAY_W'(w) &&
            chain_row_q[k] == win_rows_q[proc_slot][w]) begin
          ancestor_hit = 1'b1;
        end
      end
      child_keep[w] = (proc_node.way != EM_WAY_W'(w)) &&
                      !(drain_q && drain_way_q == EM_WAY_W'(w)) && !ancestor_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Appends: level 1 at start (insert) or after the entry's hash (drain); children
  // ---------------------------------------------------------------------------
  logic               app_en;
  logic  [NODE_W-1:0] app_base;
  logic  [  WAYS-1:0] app_valid;
  node_t              app_node   [WAYS];
  logic  [  WAYS-1:0] rank_valid;
  node_t              rank_node  [WAYS];
  logic  [NODE_W-1:0] tail_next;

  always_comb begin
    app_en   = 1'b0;
    app_base = tail_q;
    for (int w = 0; w < WAYS; w++) begin
      app_valid[w] = 1'b0;
      app_node[w]  = '{way: EM_WAY_W'(w), row: '0, parent: proc_q, lvl: proc_node.lvl + LVL_W'(1)};
    end
    if (state_q == S_IDLE && ctl_srch_start_i && !ctl_srch_drain_i) begin
      app_en   = 1'b1;
      app_base = '0;
      for (int w = 0; w < WAYS; w++) begin
        app_valid[w] = 1'b1;
        app_node[w] = '{
            way: EM_WAY_W'(w),
            row: ctl_srch_rows_i[w][ROW_W-1:0],
            parent: '0,
            lvl: '0
        };
      end
    end else if (state_q == S_HASH_ENTRY && hash_wait_q) begin
      app_en   = 1'b1;
      app_base = '0;
      for (int w = 0; w < WAYS; w++) begin
        app_valid[w] = (drain_way_q != EM_WAY_W'(w));
        app_node[w] = '{
            way: EM_WAY_W'(w),
            row: srch_hash_rsp_i.rows[w][ROW_W-1:0],
            parent: '0,
            lvl: '0
        };
      end
    end else if (proc_expand) begin
      app_en = 1'b1;
      for (int w = 0; w < WAYS; w++) begin
        app_valid[w] = child_keep[w];
        app_node[w].row = win_rows_q[proc_slot][w];
      end
    end
  end

  // Compaction: rank k takes the k-th valid lane.
  always_comb begin
    logic [$clog2(WAYS+1)-1:0] lanes_before;
    rank_valid = '0;
    for (int k = 0; k < WAYS; k++) rank_node[k] = '0;
    lanes_before = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int k = 0; k < WAYS; k++) begin
        if (app_valid[w] && lanes_before == ($clog2(WAYS + 1))'(k)) begin
          rank_valid[k] = 1'b1;
          rank_node[k]  = app_node[w];
        end
      end
      lanes_before = lanes_before + {{($clog2(WAYS + 1) - 1) {1'b0}}, app_valid[w]};
    end
  end

  always_comb begin
    logic [NODE_W:0] tail_sum;
    tail_sum = {1'b0, app_base};
    for (int w = 0; w < WAYS; w++) tail_sum = tail_sum + (NODE_W + 1)'(app_valid[w]);
    if (!app_en) tail_next = tail_q;
    else if (tail_sum > (NODE_W + 1)'(NODES)) tail_next = NODE_W'(NODES);  // store full
    else tail_next = tail_sum[NODE_W-1:0];
  end

  assign proc_exhausted = proc_advance && ((proc_q + NODE_W'(1)) == tail_next);

  // Store writes past the last node a search can read are dropped.
  always_ff @(posedge clk) begin
    for (int j = 0; j < NODES; j++) begin
      for (int k = 0; k < WAYS; k++) begin
        if (app_en && rank_valid[k] && (app_base == NODE_W'(j - k)) && j >= k) begin
          store_q[j] <= rank_node[k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window fill and bank read choice
  // ---------------------------------------------------------------------------
  logic                fill;
  logic [   WIN_W-1:0] fill_slot;
  logic [    WAYS-1:0] bank_free;
  logic [    WAYS-1:0] bank_issue;
  logic [   WIN_W-1:0] bank_sel_off   [WAYS];
  logic [   WIN_W-1:0] bank_sel_slot  [WAYS];
  logic [    WAYS-1:0] bank_sel_valid;
  logic [    WAYS-1:0] bank_capture;
  logic [    WAYS-1:0] buf_take;
  logic [EM_WAY_W-1:0] buf_take_way;
  logic                buf_take_any;

  assign fill_slot = fill_q[WIN_W-1:0];
  assign fill = (state_q == S_SEARCH) && (fill_q < tail_q) && (fill_q < read_end) &&
                ({1'b0, fill_q} < ({1'b0, proc_q} + (NODE_W + 1)'(WIN)));

  // Each bank reads the lowest-index unread node of its way in the window.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      bank_sel_valid[w] = 1'b0;
      bank_sel_off[w]   = '0;
      for (int off = WIN - 1; off >= 0; off--) begin
        logic [WIN_W-1:0] slot;
        slot = proc_slot + WIN_W'(off);
        if (win_filled_q[slot] && !win_req_q[slot] && win_node_q[slot].way == EM_WAY_W'(w)) begin
          bank_sel_valid[w] = 1'b1;
          bank_sel_off[w]   = WIN_W'(off);
        end
      end
      bank_sel_slot[w] = proc_slot + bank_sel_off[w];
      bank_free[w] = !bank_req_q[w].valid && !bank_ack_d1_q[w] && !bank_ack_d2_q[w] &&
                     !buf_pend_q[w];
      bank_issue[w] = (state_q == S_SEARCH) && bank_free[w] && bank_sel_valid[w];
      bank_capture[w] = bank_ack_d2_q[w] && (state_q == S_SEARCH);
    end
  end

  // One hash request a cycle: the lowest way with a buffered entry.
  always_comb begin
    buf_take     = '0;
    buf_take_way = '0;
    buf_take_any = 1'b0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (buf_pend_q[w] && state_q == S_SEARCH) begin
        buf_take_way = EM_WAY_W'(w);
        buf_take_any = 1'b1;
      end
    end
    for (int w = 0; w < WAYS; w++) buf_take[w] = buf_take_any && (buf_take_way == EM_WAY_W'(w));
  end

  // ---------------------------------------------------------------------------
  // Move sequencer
  // ---------------------------------------------------------------------------
  logic                           move_start;
  logic            [EM_WAY_W-1:0] path_way        [EM_MAX_DEPTH];
  logic            [   ROW_W-1:0] path_row        [EM_MAX_DEPTH];
  ilx_em_way_req_t                move_way_req    [        WAYS];
  logic                           move_hash_valid;
  ilx_em_hkey_t                   move_hash_hkey;
  logic                           move_done;
  ilx_em_status_e                 move_status;
  logic            [EM_WAY_W-1:0] move_way;
  logic            [EM_ROW_W-1:0] move_row;
  logic                           move_change;
  logic                           end_quiet;

  always_comb begin
    for (int k = 0; k < EM_MAX_DEPTH; k++) begin
      path_way[k] = (LVL_W'(k) == end_lvl_q) ? end_way_q : chain_way_q[k];
      path_row[k] = (LVL_W'(k) == end_lvl_q) ? end_row_q : chain_row_q[k];
    end
  end

  always_comb begin
    end_quiet = !hash_req_q.valid && !hash_wait_q;
    for (int w = 0; w < WAYS; w++) begin
      if (bank_req_q[w].valid || bank_ack_d1_q[w] || bank_ack_d2_q[w]) end_quiet = 1'b0;
    end
  end
  assign move_start = (state_q == S_END) && end_quiet && found_q;

  ilx_em_upd_move #(
      .EM_ROWS(EM_ROWS),
      .WAYS   (WAYS)
  ) u_move (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .start_i              (move_start),
      .drain_i              (drain_q),
      .entry_i              (entry_q),
      .drain_way_i          (drain_way_q),
      .drain_row_i          (drain_row_q),
      .path_way_i           (path_way),
      .path_row_i           (path_row),
      .path_end_i           (end_lvl_q),
      .move_way_req_o       (move_way_req),
      .srch_way_ack_i       (srch_way_ack_i),
      .srch_way_rsp_i       (srch_way_rsp_i),
      .move_hash_valid_o    (move_hash_valid),
      .move_hash_hkey_o     (move_hash_hkey),
      .move_hash_rsp_valid_i((state_q == S_MOVE) && hash_wait_q),
      .move_hash_rows_i     (srch_hash_rsp_i.rows),
      .move_done_o          (move_done),
      .move_status_o        (move_status),
      .move_way_o           (move_way),
      .move_row_o           (move_row),
      .move_change_o        (move_change)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign srch_ctl_busy_o = ctl_srch_start_i || (state_q != S_IDLE);
  assign srch_ctl_done_o = (state_q == S_DONE);
  assign srch_ctl_status_o = status_q;
  assign srch_ctl_way_o = result_way_q;
  assign srch_ctl_row_o = result_row_q;
  assign srch_ctl_moves_o = moves_q;
  assign srch_ctl_reads_o = reads_q;
  assign srch_ctl_change_o = move_change;
  assign srch_hash_req_o = hash_req_q;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      srch_way_req_o[w] = (state_q == S_MOVE) ? move_way_req[w] : bank_req_q[w];
    end
  end

  // ---------------------------------------------------------------------------
  // Sequential logic
  // ---------------------------------------------------------------------------
  // Job fields
  always_ff @(posedge clk) begin
    if (state_q == S_IDLE && ctl_srch_start_i) begin
      entry_q     <= ctl_srch_entry_i;
      drain_way_q <= ctl_srch_drain_way_i;
      drain_row_q <= ctl_srch_drain_row_i[ROW_W-1:0];
    end
  end

  // Job state, pointers and result
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= S_IDLE;
      drain_q      <= 1'b0;
      found_q      <= 1'b0;
      status_q     <= EM_ST_OK;
      result_way_q <= '0;
      result_row_q <= '0;
      moves_q      <= '0;
      reads_q      <= '0;
      tail_q       <= '0;
      proc_q       <= '0;
      fill_q       <= '0;
      end_way_q    <= '0;
      end_row_q    <= '0;
      end_lvl_q    <= '0;
    end else begin
      if (app_en) tail_q <= tail_next;
      if (fill) fill_q <= fill_q + NODE_W'(1);
      if (eval) reads_q <= reads_next;
      if (proc_advance) proc_q <= proc_q + NODE_W'(1);
      unique case (state_q)
        S_IDLE: begin
          if (ctl_srch_start_i) begin
            drain_q <= ctl_srch_drain_i;
            found_q <= 1'b0;
            reads_q <= '0;
            proc_q  <= '0;
            fill_q  <= '0;
            if (ctl_srch_drain_i) tail_q <= '0;
            state_q <= ctl_srch_drain_i ? S_HASH_ENTRY : S_SEARCH;
          end
        end
        S_HASH_ENTRY: if (hash_wait_q) state_q <= S_SEARCH;
        S_SEARCH: begin
          if (proc_found) begin
            found_q   <= 1'b1;
            end_way_q <= proc_node.way;
            end_row_q <= proc_node.row;
            end_lvl_q <= proc_node.lvl;
            state_q   <= S_END;
          end else if (proc_limit || proc_exhausted) begin
            status_q     <= EM_ST_TABLE_FULL;
            result_way_q <= '0;
            result_row_q <= '0;
            moves_q      <= '0;
            state_q      <= S_END;
          end
        end
        S_END:        if (end_quiet) state_q <= found_q ? S_MOVE : S_DONE;
        S_MOVE: begin
          if (move_done) begin
            status_q     <= move_status;
            result_way_q <= move_way;
            result_row_q <= move_row;
            moves_q      <= (move_status == EM_ST_OK) ? 4'(end_lvl_q) : 4'd0;
            state_q      <= S_DONE;
          end
        end
        S_DONE:       state_q <= S_IDLE;
        default:      state_q <= S_IDLE;
      endcase
    end
  end

  // Window status: cleared at start and when a node retires
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < WIN; s++) begin
        win_filled_q[s] <= 1'b0;
        win_req_q[s]    <= 1'b0;
        win_rsp_q[s]    <= 1'b0;
        win_empty_q[s]  <= 1'b0;
        win_uncorr_q[s] <= 1'b0;
        win_hashed_q[s] <= 1'b0;
      end
    end else if (state_q == S_IDLE && ctl_srch_start_i) begin
      for (int s = 0; s < WIN; s++) begin
        // insert: level-1 nodes hold the probe words, valid and readable: no read
        win_filled_q[s] <= 1'b0;
        win_req_q[s]    <= !ctl_srch_drain_i && (s < WAYS);
        win_rsp_q[s]    <= !ctl_srch_drain_i && (s < WAYS);
        win_empty_q[s]  <= 1'b0;
        win_uncorr_q[s] <= 1'b0;
        win_hashed_q[s] <= 1'b0;
      end
    end else begin
      if (fill) win_filled_q[fill_slot] <= 1'b1;
      for (int w = 0; w < WAYS; w++) begin
        if (bank_issue[w]) win_req_q[bank_sel_slot[w]] <= 1'b1;
        if (bank_capture[w]) begin
          win_rsp_q[bank_node_q[w][WIN_W-1:0]] <= 1'b1;
          if (srch_way_rsp_i[w].ecc_uncorr) begin
            win_uncorr_q[bank_node_q[w][WIN_W-1:0]] <= 1'b1;
          end else if (!srch_way_rsp_i[w].data.valid) begin
            win_empty_q[bank_node_q[w][WIN_W-1:0]] <= 1'b1;
          end
        end
      end
      if (state_q == S_SEARCH && hash_wait_q) win_hashed_q[srch_hash_rsp_i.id[WIN_W-1:0]] <= 1'b1;
      if (proc_advance) begin
        win_filled_q[proc_slot] <= 1'b0;
        win_req_q[proc_slot]    <= 1'b0;
        win_rsp_q[proc_slot]    <= 1'b0;
        win_empty_q[proc_slot]  <= 1'b0;
        win_uncorr_q[proc_slot] <= 1'b0;
        win_hashed_q[proc_slot] <= 1'b0;
      end
    end
  end

  // Window data
  always_ff @(posedge clk) begin
    if (fill) win_node_q[fill_slot] <= store_q[fill_q];
    if (state_q == S_SEARCH && hash_wait_q) begin
      for (int w = 0; w < WAYS; w++) begin
        win_rows_q[srch_hash_rsp_i.id[WIN_W-1:0]][w] <= srch_hash_rsp_i.rows[w][ROW_W-1:0];
      end
    end
  end

  // Chain walk
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < EM_MAX_DEPTH; k++) chain_ok_q[k] <= 1'b0;
      walk_started_q <= 1'b0;
      walk_done_q    <= 1'b0;
      walk_lvl_q     <= '0;
      walk_node_q    <= '0;
    end else if (state_q == S_IDLE && ctl_srch_start_i) begin
      for (int k = 0; k < EM_MAX_DEPTH; k++) chain_ok_q[k] <= 1'b0;
      walk_started_q <= 1'b0;
      walk_done_q    <= 1'b0;
    end else if (proc_advance) begin
      walk_started_q <= 1'b0;
      walk_done_q    <= 1'b0;
    end else if (walk_step) begin
      for (int k = 0; k < EM_MAX_DEPTH; k++) begin
        // a new top level: the levels above it no longer belong to this chain
        if (!walk_started_q && LVL_W'(k) > walk_lvl) chain_ok_q[k] <= 1'b0;
      end
      chain_ok_q[walk_lvl] <= 1'b1;
      walk_started_q <= 1'b1;
      if (walk_lvl == '0) begin
        walk_done_q <= 1'b1;
      end else begin
        walk_lvl_q  <= walk_lvl - LVL_W'(1);
        walk_node_q <= store_q[walk_node].parent;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_step) begin
      chain_idx_q[walk_lvl] <= walk_node;
      chain_way_q[walk_lvl] <= store_q[walk_node].way;
      chain_row_q[walk_lvl] <= store_q[walk_node].row;
    end
  end

  // Bank read requests, held until acked; responses EM_UPD_RD_LAT cycles after the ack
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < WAYS; w++) begin
        bank_req_q[w]    <= '0;
        bank_node_q[w]   <= '0;
        bank_ack_d1_q[w] <= 1'b0;
        bank_ack_d2_q[w] <= 1'b0;
        buf_pend_q[w]    <= 1'b0;
      end
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        if (bank_issue[w]) begin
          bank_req_q[w].valid <= 1'b1;
          bank_req_q[w].write <= 1'b0;
          bank_req_q[w].row   <= EM_ROW_W'(win_node_q[bank_sel_slot[w]].row);
          bank_req_q[w].data  <= '0;
          bank_node_q[w]      <= proc_q + NODE_W'(bank_sel_off[w]);
        end else if (bank_req_q[w].valid && srch_way_ack_i[w]) begin
          bank_req_q[w].valid <= 1'b0;
        end
        bank_ack_d1_q[w] <= bank_req_q[w].valid && srch_way_ack_i[w];
        bank_ack_d2_q[w] <= bank_ack_d1_q[w];
        if (state_q == S_IDLE && ctl_srch_start_i) begin
          buf_pend_q[w]  <= !ctl_srch_drain_i;  // insert: hash the probe words
          bank_node_q[w] <= NODE_W'(w);
        end else if (bank_capture[w]) begin
          buf_pend_q[w] <= !srch_way_rsp_i[w].ecc_uncorr && srch_way_rsp_i[w].data.valid;
        end else if (buf_take[w] || state_q != S_SEARCH) begin
          buf_pend_q[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WAYS; w++) begin
      if (state_q == S_IDLE && ctl_srch_start_i) begin
        buf_hkey_q[w] <= entry_hkey(ctl_srch_probe_i[w]);
      end else if (bank_capture[w]) begin
        buf_hkey_q[w] <= entry_hkey(srch_way_rsp_i[w].data);
      end
    end
  end

  // Engine hash port: the drained entry, buffered search entries, move re-reads
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_req_q  <= '0;
      hash_wait_q <= 1'b0;
    end else begin
      hash_wait_q <= hash_req_q.valid;
      hash_req_q.valid <= 1'b0;
      if (state_q == S_IDLE && ctl_srch_start_i && ctl_srch_drain_i) begin
        hash_req_q <= '{valid: 1'b1, hkey: entry_hkey(ctl_srch_entry_i), id: '0};
      end else if (buf_take_any) begin
        hash_req_q <= '{
            valid: 1'b1,
            hkey: buf_hkey_q[buf_take_way[WIDX_W-1:0]],
            id: EM_NODE_W'(bank_node_q[buf_take_way[WIDX_W-1:0]])
        };
      end else if (state_q == S_MOVE && move_hash_valid) begin
        hash_req_q <= '{valid: 1'b1, hkey: move_hash_hkey, id: '0};
      end
    end
  end

endmodule
