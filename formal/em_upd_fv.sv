// Formal harness of ilx_em_upd with a hash model and a bank model of the way ports
// (3 ways x 4 rows): free legal commands one at a time, free update slots, free
// uncorrectable reads; the set checker ilx_em_set_chk holds the properties.
module em_upd_fv
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter int unsigned KEY_BITS    = 4,     // value[123:120]; all other hash key bits 0
    parameter int unsigned EM_ROWS     = 4,
    parameter int unsigned WAYS        = 3,
    parameter int unsigned EM_SEARCH   = 8,
    parameter bit          REHASH      = 1'b1,  // drains in the command mix
    parameter bit          ONLY_REHASH = 1'b0,  // every command EM_REHASH
    parameter bit          FLUSH       = 1'b0,
    parameter bit          UNCORR      = 1'b1,  // reads may come back uncorrectable
    parameter bit          STALLS      = 1'b1,  // free update slots and completion backpressure
    parameter int unsigned COMMANDS    = 1      // commands issued after init
) (
    input logic clk,
    // command source: a new command when none is pending or in progress
    input logic cmd_new,
    input logic [1:0] cmd_op,
    input logic [KEY_BITS-1:0] cmd_key,
    input logic [1:0] cmd_payload,
    input logic [1:0] cmd_way,
    input logic cmd_seed_sel,
    input logic cpl_ready,
    // bank model
    input logic update_slot,  // no key observed: every requesting way is acked
    input logic [WAYS-1:0] rd_uncorr,
    input logic [WAYS-1:0] rd_corr,
    input logic [KEY_BITS-1:0] track_bits,  // tracked key, fixed after reset
    // hash model: rows of the small keys under seeds A and B (fixed), free rows, load timing
    input logic [2:1][WAYS-1:0][(1<<KEY_BITS)-1:0][$clog2(EM_ROWS)-1:0] hash_table,
    input logic [WAYS-1:0][$clog2(EM_ROWS)-1:0] hash_free_rows,
    input logic seed_take_ok,
    input logic seed_load_end,
    // table at the start (fixed): per way and row, valid, key bits, payload
    input logic [WAYS*EM_ROWS-1:0] pre_valid,
    input logic [WAYS*EM_ROWS-1:0][KEY_BITS-1:0] pre_key,
    input logic [WAYS*EM_ROWS-1:0][1:0] pre_payload
);
  localparam int unsigned ROW_W = $clog2(EM_ROWS);
  localparam logic [EM_SEED_W-1:0] SEED_A = 64'h0123_4567_89AB_CDEF;
  localparam logic [EM_SEED_W-1:0] SEED_B = 64'h082E_FA98_EC4E_6C89;

  function automatic ilx_em_hkey_t small_hkey(input logic [KEY_BITS-1:0] bits);
    ilx_em_hkey_t k;
    k                = '0;
    k.kind           = EM_KIND_IPV4;
    k.value[123:120] = bits;
    return k;
  endfunction

  function automatic logic is_small(input ilx_em_hkey_t k);
    return k == small_hkey(k.value[123:120]);
  endfunction

  // Rows of the small keys under the reset seeds (H3 is linear, and the other key bits
  // are 0): XOR of the matrix columns of hash key bits 120..123, from the generator of
  // the exact-match block interface (Hash generator), first two matrix rows.
  localparam logic [1:0] RESET_COLUMN[3][4] = '{
      '{2'd3, 2'd3, 2'd2, 2'd2},  // way 0, bits 120..123
      '{2'd0, 2'd3, 2'd3, 2'd1},  // way 1
      '{2'd2, 2'd1, 2'd3, 2'd1}  // way 2
  };

  function automatic logic [ROW_W-1:0] h3_row(input int way, input logic [KEY_BITS-1:0] bits);
    logic [1:0] row;
    row = '0;
    for (int i = 0; i < KEY_BITS; i++) if (bits[i]) row ^= RESET_COLUMN[way][i];
    return ROW_W'(row);
  endfunction

  // Row of a small key in way w under matrix sel (0 reset, 1 seed A, 2 seed B)
  function automatic logic [ROW_W-1:0] table_row(input logic [1:0] sel, input int way,
                                                 input logic [KEY_BITS-1:0] bits);
    return (sel == 2'd0) ? h3_row(way, bits) : hash_table[sel][way][bits];
  endfunction

  function automatic logic [ROW_W-1:0] reset_row(input int way, input logic [KEY_BITS-1:0] bits);
    return table_row(2'd0, way, bits);
  endfunction

  function automatic ilx_em_entry_t small_entry(input logic valid, input logic [KEY_BITS-1:0] bits,
                                                input logic [1:0] payload);
    ilx_em_entry_t e;
    e                             = '0;
    e.valid                       = valid;
    {e.kind, e.table_id, e.value} = small_hkey(bits);
    e.next_hop                    = NH_W'(payload);
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only, from an initialized flop so that the solver
  // sees the reset state as constants; the tracked key is constant
  // ---------------------------------------------------------------------------
  logic                first_q = 1'b1;
  logic                rst_ni;
  logic [KEY_BITS-1:0] track_bits_q;
  always_ff @(posedge clk) begin
    first_q      <= 1'b0;
    track_bits_q <= track_bits;
  end
  assign rst_ni = ~first_q;

  logic [2:1][WAYS-1:0][(1<<KEY_BITS)-1:0][ROW_W-1:0] hash_table_q;
  always_ff @(posedge clk) hash_table_q <= hash_table;

  always_comb begin
    if (!first_q) begin
      assume (track_bits == track_bits_q);
      assume (hash_table == hash_table_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Start table: every entry at its candidate row, no key twice. Any such table is
  // reachable (insert it with blocker keys from outside these 16, then delete
  // them); only the epoch and the entry counts, outputs alone, differ.
  // ---------------------------------------------------------------------------
  logic [WAYS*EM_ROWS-1:0]               pre_valid_q;
  logic [WAYS*EM_ROWS-1:0][KEY_BITS-1:0] pre_key_q;
  logic [WAYS*EM_ROWS-1:0][         1:0] pre_payload_q;
  always_ff @(posedge clk) begin
    pre_valid_q   <= pre_valid;
    pre_key_q     <= pre_key;
    pre_payload_q <= pre_payload;
  end

  always_comb begin
    if (!first_q) begin
      assume (pre_valid == pre_valid_q);
      assume (pre_key == pre_key_q);
      assume (pre_payload == pre_payload_q);
    end
    for (int w = 0; w < WAYS; w++) begin
      for (int r = 0; r < EM_ROWS; r++) begin
        if (pre_valid[w*EM_ROWS+r]) begin
          assume (reset_row(w, pre_key[w*EM_ROWS+r]) == ROW_W'(r));
          for (int i = 0; i < WAYS * EM_ROWS; i++) begin
            if (i > w * EM_ROWS + r && pre_valid[i]) assume (pre_key[i] != pre_key[w*EM_ROWS+r]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands: legal by construction, held until taken, one in progress at a time
  // ---------------------------------------------------------------------------
  logic                 init_done;
  logic                 cpl_take_ready;
  logic           [3:0] issued_q;
  logic                 cmd_valid;
  logic                 cmd_ready;
  ilx_em_cmd_t          cmd;
  logic                 cpl_valid;
  ilx_em_cpl_t          cpl;
  logic                 in_progress_q;
  ilx_em_opcode_e       new_opcode;
  ilx_em_cmd_t          new_cmd;

  always_comb begin
    case (cmd_op)
      2'd0:    new_opcode = EM_INSERT;
      2'd1:    new_opcode = EM_DELETE;
      2'd2:    new_opcode = REHASH ? EM_REHASH : EM_INSERT;
      default: new_opcode = FLUSH ? EM_FLUSH : EM_DELETE;
    endcase
    new_cmd                                         = '0;
    new_cmd.opcode                                  = new_opcode;
    new_cmd.reject                                  = EM_ST_OK;
    {new_cmd.kind, new_cmd.table_id, new_cmd.value} = small_hkey(cmd_key);
    new_cmd.next_hop                                = NH_W'(cmd_payload);
    new_cmd.way                                     = (cmd_way == 2'd3) ? '0 : EM_WAY_W'(cmd_way);
    new_cmd.seed                                    = cmd_seed_sel ? SEED_A : SEED_B;
    if (ONLY_REHASH) new_cmd.opcode = EM_REHASH;
    if (new_opcode == EM_FLUSH) new_cmd.value = '0;  // flush: kind and table only
  end

  assign cpl_take_ready = cpl_ready | ~STALLS;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid     <= 1'b0;
      cmd           <= '0;
      in_progress_q <= 1'b0;
      issued_q      <= '0;
    end else begin
      if (cpl_valid && cpl_take_ready) in_progress_q <= 1'b0;
      if (cmd_valid && cmd_ready) begin
        cmd_valid     <= 1'b0;
        in_progress_q <= 1'b1;
      end else if (!cmd_valid && !in_progress_q && (cmd_new || COMMANDS == 1) && init_done &&
                   issued_q != COMMANDS[3:0]) begin
        cmd_valid <= 1'b1;
        cmd       <= new_cmd;
        issued_q  <= issued_q + 4'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  ilx_em_way_req_t                    way_req        [        WAYS];
  logic                               way_ack        [        WAYS];
  ilx_em_way_rsp_t                    way_rsp        [        WAYS];
  ilx_em_hash_req_t                   hash_req;
  ilx_em_hash_rsp_t                   hash_rsp;
  ilx_em_seed_load_t                  seed_load;
  logic                               seed_ready;
  logic                               seed_done;
  logic                               hash_init_done;
  logic              [   EPOCH_W-1:0] epoch;
  ilx_em_filter_t                     filter;
  logic                               busy;
  logic              [EM_COUNT_W-1:0] entries        [EM_NUM_KINDS];

  // Checker prelude steps (below); the hash model reports init done at their end
  localparam int unsigned PRE_STEPS = EM_ROWS;  // one table row per way a step; beside them
  // the tracked key's insert (step 0), its completion (1) and its hash (2, 3)
  logic [$clog2(PRE_STEPS+1)-1:0] pre_step_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) pre_step_q <= '0;
    else if (pre_step_q != PRE_STEPS[$clog2(PRE_STEPS+1)-1:0]) pre_step_q <= pre_step_q + 1'b1;
  end

  // Hash model in place of ilx_em_hash: the reset seeds' rows for the small keys, and for a
  // loaded seed (A or B) any fixed rows (hash_table); free rows for any other key and, while
  // its matrix is loaded, for that way. A load ends after a free delay of one or more
  // cycles; done follows with the new matrix in force, as in ilx_em_hash. Engine port only.
  logic         [          1:0] matrix_q                                           [WAYS];
  logic                         load_busy_q;
  logic         [          1:0] load_sel_q;
  logic         [ EM_WAY_W-1:0] load_way_q;
  logic                         seed_done_q;
  logic                         hash_rsp_valid_q;
  logic         [EM_NODE_W-1:0] hash_rsp_id_q;
  ilx_em_rows_t                 hash_rsp_rows_q;
  ilx_em_rows_t                 model_rows;  // rows of this cycle's engine request

  assign hash_init_done = pre_step_q == PRE_STEPS[$clog2(PRE_STEPS+1)-1:0];
  assign seed_ready = hash_init_done && !load_busy_q && !seed_done_q && seed_take_ok;
  assign seed_done = seed_done_q;
  assign hash_rsp = '{valid: hash_rsp_valid_q, rows: hash_rsp_rows_q, id: hash_rsp_id_q};

  always_comb begin
    model_rows = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (is_small(hash_req.hkey) && !(load_busy_q && load_way_q == EM_WAY_W'(w))) begin
        model_rows[w] = EM_ROW_W'(table_row(matrix_q[w], w, hash_req.hkey.value[123:120]));
      end else begin
        model_rows[w] = EM_ROW_W'(hash_free_rows[w]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < WAYS; w++) matrix_q[w] <= 2'd0;
      load_busy_q      <= 1'b0;
      load_sel_q       <= 2'd0;
      load_way_q       <= '0;
      seed_done_q      <= 1'b0;
      hash_rsp_valid_q <= 1'b0;
      hash_rsp_id_q    <= '0;
      hash_rsp_rows_q  <= '0;
    end else begin
      seed_done_q      <= 1'b0;
      hash_rsp_valid_q <= hash_req.valid;
      if (hash_req.valid) begin
        hash_rsp_id_q   <= hash_req.id;
        hash_rsp_rows_q <= model_rows;
      end
      if (seed_load.valid && seed_ready) begin
        load_busy_q <= 1'b1;
        load_way_q  <= seed_load.way;
        load_sel_q  <= (seed_load.seed == SEED_A) ? 2'd1 : 2'd2;
      end else if (load_busy_q && seed_load_end) begin
        load_busy_q <= 1'b0;
        seed_done_q <= 1'b1;
        for (int w = 0; w < WAYS; w++) begin
          if (load_way_q == EM_WAY_W'(w)) matrix_q[w] <= load_sel_q;
        end
      end
    end
  end

  ilx_em_upd #(
      .EM_ROWS  (EM_ROWS),
      .EM_SEARCH(EM_SEARCH),
      .WAYS     (WAYS)
  ) u_upd (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .regs_upd_cmd_valid_i (cmd_valid),
      .upd_regs_cmd_ready_o (cmd_ready),
      .regs_upd_cmd_i       (cmd),
      .upd_regs_cpl_valid_o (cpl_valid),
      .regs_upd_cpl_ready_i (cpl_take_ready),
      .upd_regs_cpl_o       (cpl),
      .upd_pipe_way_req_o   (way_req),
      .pipe_upd_way_ack_i   (way_ack),
      .pipe_upd_way_rsp_i   (way_rsp),
      .upd_hash_req_o       (hash_req),
      .hash_upd_rsp_i       (hash_rsp),
      .upd_hash_seed_o      (seed_load),
      .hash_upd_seed_ready_i(seed_ready),
      .hash_upd_seed_done_i (seed_done),
      .hash_init_done_i     (hash_init_done),
      .upd_epoch_o          (epoch),
      .upd_pipe_filter_o    (filter),
      .upd_busy_o           (busy),
      .upd_init_done_o      (init_done),
      .upd_regs_entries_o   (entries)
  );

  // ---------------------------------------------------------------------------
  // Checker view: before init is done it sees the start table written into its
  // shadow (the bank), an insert of the tracked key if the table holds it, and
  // the key's rows; the engine's init sweep is not passed on. Then the engine.
  // ---------------------------------------------------------------------------
  logic                   track_pre;
  logic             [1:0] track_pre_payload;
  ilx_em_way_req_t        chk_req           [WAYS];
  logic                   chk_ack           [WAYS];
  logic                   chk_cmd_valid;
  logic                   chk_cmd_ready;
  ilx_em_cmd_t            chk_cmd;
  logic                   chk_cpl_valid;
  ilx_em_cpl_t            chk_cpl;
  ilx_em_hash_req_t       chk_hash_req;
  ilx_em_hash_rsp_t       chk_hash_rsp;

  always_comb begin
    track_pre         = 1'b0;
    track_pre_payload = '0;
    for (int i = 0; i < WAYS * EM_ROWS; i++) begin
      if (pre_valid[i] && pre_key[i] == track_bits) begin
        track_pre         = 1'b1;
        track_pre_payload = pre_payload[i];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      chk_req[w] = way_req[w];
      chk_ack[w] = way_ack[w];
    end
    chk_cmd_valid = cmd_valid;
    chk_cmd_ready = cmd_ready;
    chk_cmd       = cmd;
    chk_cpl_valid = cpl_valid;
    chk_cpl       = cpl;
    chk_hash_req  = hash_req;
    chk_hash_rsp  = hash_rsp;
    if (!init_done) begin
      chk_cmd_valid = 1'b0;
      chk_cpl_valid = 1'b0;
      chk_hash_req  = '0;
      chk_hash_rsp  = '0;
      for (int w = 0; w < WAYS; w++) begin
        chk_req[w] = '0;
        chk_ack[w] = 1'b0;
        if (pre_step_q < EM_ROWS) begin
          chk_req[w].valid = 1'b1;
          chk_req[w].write = 1'b1;
          chk_req[w].row = EM_ROW_W'(pre_step_q);
          chk_req[w].data = small_entry(
            pre_valid[w*EM_ROWS+pre_step_q[ROW_W-1:0]],
            pre_key[w*EM_ROWS+pre_step_q[ROW_W-1:0]],
            pre_payload[w*EM_ROWS+pre_step_q[ROW_W-1:0]]
          );
          chk_ack[w] = 1'b1;
        end
      end
      if (pre_step_q == 0 && track_pre) begin
        chk_cmd_valid                                   = 1'b1;
        chk_cmd_ready                                   = 1'b1;
        chk_cmd                                         = '0;
        chk_cmd.opcode                                  = EM_INSERT;
        chk_cmd.reject                                  = EM_ST_OK;
        {chk_cmd.kind, chk_cmd.table_id, chk_cmd.value} = small_hkey(track_bits);
        chk_cmd.next_hop                                = NH_W'(track_pre_payload);
      end
      if (pre_step_q == 1 && track_pre) begin
        chk_cpl_valid  = 1'b1;
        chk_cpl        = '0;
        chk_cpl.status = EM_ST_OK;
      end
      if (pre_step_q == 2) begin
        chk_hash_req.valid = 1'b1;
        chk_hash_req.hkey  = small_hkey(track_bits);
      end
      if (pre_step_q == 3) begin
        chk_hash_rsp.valid = 1'b1;
        for (int w = 0; w < WAYS; w++) chk_hash_rsp.rows[w] = EM_ROW_W'(reset_row(w, track_bits));
      end
    end
  end

  ilx_em_set_chk #(
      .EM_ROWS           (EM_ROWS),
      .WAYS              (WAYS),
      .TRACK_FIRST_INSERT(1'b0),
      .FULL_SCAN         (1'b1)
  ) u_chk (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .regs_upd_cmd_valid_i (chk_cmd_valid),
      .upd_regs_cmd_ready_o (chk_cmd_ready),
      .regs_upd_cmd_i       (chk_cmd),
      .upd_regs_cpl_valid_o (chk_cpl_valid),
      .regs_upd_cpl_ready_i (cpl_take_ready | ~init_done),
      .upd_regs_cpl_o       (chk_cpl),
      .upd_pipe_way_req_o   (chk_req),
      .pipe_upd_way_ack_i   (chk_ack),
      .upd_hash_req_o       (chk_hash_req),
      .hash_upd_rsp_i       (chk_hash_rsp),
      .upd_hash_seed_o      (seed_load),
      .hash_upd_seed_ready_i(seed_ready),
      .hash_upd_seed_done_i (seed_done),
      .upd_epoch_o          (epoch),
      .upd_init_done_o      (init_done),
      .track_hkey_i         (small_hkey(track_bits))
  );

  // ---------------------------------------------------------------------------
  // Bank model: the checker's shadow is the way contents. A read is performed at
  // its ack and answers EM_UPD_RD_LAT cycles later; an uncorrectable answer
  // carries its raw word with two bits flipped (valid and a key bit).
  // ---------------------------------------------------------------------------
  ilx_em_way_rsp_t rsp_q[EM_UPD_RD_LAT][WAYS];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      // in init no key is accepted: every cycle is a slot
      way_ack[w] = way_req[w].valid & (update_slot | ~STALLS | ~init_done);
      way_rsp[w] = rsp_q[EM_UPD_RD_LAT-1][w];
      if (UNCORR && rd_uncorr[w] && way_rsp[w].valid) begin
        way_rsp[w].ecc_uncorr      = 1'b1;
        way_rsp[w].data.valid      = ~way_rsp[w].data.valid;
        way_rsp[w].data.value[120] = ~way_rsp[w].data.value[120];
      end else begin
        way_rsp[w].ecc_corr = way_rsp[w].valid & rd_corr[w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < EM_UPD_RD_LAT; s++) begin
        for (int w = 0; w < WAYS; w++) rsp_q[s][w] <= '0;
      end
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        rsp_q[0][w].valid      <= way_ack[w] & ~way_req[w].write;
        rsp_q[0][w].data       <= u_chk.shadow_q[w][way_req[w].row[ROW_W-1:0]];
        rsp_q[0][w].ecc_corr   <= 1'b0;
        rsp_q[0][w].ecc_uncorr <= 1'b0;
        for (int s = 1; s < EM_UPD_RD_LAT; s++) rsp_q[s][w] <= rsp_q[s-1][w];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability: a move inside an insert, a mid-path stop, a drain that moved
  // entries and completed OK
  // ---------------------------------------------------------------------------
  logic       copied_q;  // the command in progress has made a copy
  logic [3:0] copies_q;
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      copied_q <= 1'b0;
      copies_q <= '0;
    end else if (cmd_valid && cmd_ready) begin
      copied_q <= 1'b0;
      copies_q <= '0;
    end else if (init_done && u_chk.wr_copy != '0) begin
      copied_q <= 1'b1;
      if (copies_q != 4'hF) copies_q <= copies_q + 4'd1;
    end
  end

`ifdef WITNESS
  // A witness run narrows the inputs to its case (any trace found is still one): the
  // first command's opcode, and no uncorrectable read unless the case needs one.
  always_comb begin
    if (`WITNESS != 5 && `WITNESS != 10) assume (rd_uncorr == '0);
    if (`WITNESS == 3 || `WITNESS == 4 || `WITNESS == 5 || `WITNESS == 8) assume (cmd_op == 2'd0);
    if (`WITNESS == 9 || `WITNESS == 10) assume (cmd_op == 2'd2);
  end
  `define EM_REACH(name, idx, cond) if (`WITNESS == idx) name : assert (!(cond));  // its trace
`else
  `define EM_REACH(name, idx, cond) name : cover (cond);
`endif
  logic cpl_take;
  logic src_rewritten;  // a write on the source of the open copy closes the move
  assign cpl_take = cpl_valid && cpl_take_ready;
  always_comb begin
    src_rewritten = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (u_chk.wr[w] && u_chk.last_src_q.way == EM_WAY_W'(w) &&
          u_chk.last_src_q.row == u_chk.wr_row[w])
        src_rewritten = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      `EM_REACH(c_init_done, 1, init_done)
      `EM_REACH(c_insert_ok, 2, cpl_take && cmd.opcode == EM_INSERT && cpl.status == EM_ST_OK)
      `EM_REACH(c_insert_move, 3,
                cpl_take && cmd.opcode == EM_INSERT && cpl.status == EM_ST_OK && copied_q)
      `EM_REACH(c_insert_two_moves, 4,
                cpl_take && cmd.opcode == EM_INSERT && cpl.status == EM_ST_OK && copies_q >= 4'd2)
      `EM_REACH(c_midpath_stop, 5,
                cpl_take && cmd.opcode == EM_INSERT && cpl.status == EM_ST_ECC_ERROR && copied_q)
      `EM_REACH(c_table_full, 6,
                cpl_take && cmd.opcode == EM_INSERT && cpl.status == EM_ST_TABLE_FULL)
      `EM_REACH(c_delete_ok, 7, cpl_take && cmd.opcode == EM_DELETE && cpl.status == EM_ST_OK)
      `EM_REACH(c_track_moved, 8,
                u_chk.wr_copy != '0 && u_chk.in_set_now && u_chk.track_count == 3'd2)
      `EM_REACH(c_copy, 11, init_done && u_chk.wr_copy != '0)
      `EM_REACH(c_move_closed, 12, init_done && u_chk.last_src_valid_q && src_rewritten)
      if (REHASH) begin
        `EM_REACH(c_drain_ok, 9,
                  cpl_take && cmd.opcode == EM_REHASH && cpl.status == EM_ST_OK && copied_q)
        `EM_REACH(c_drain_stop, 10,
                  cpl_take && cmd.opcode == EM_REHASH && cpl.status != EM_ST_OK && copied_q)
      end
    end
  end

endmodule
