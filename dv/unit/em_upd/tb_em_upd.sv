// ilx_em_upd unit testbench: behavioral way pipe, hash unit, command source and completion
// sink around the update engine; completions, table image, epoch and filter timing are
// checked against the exact-match reference model. Tests are in tb_em_upd_tests.svh.
module tb_em_upd #(
    parameter int unsigned EM_ROWS   = 1024,
    parameter int unsigned EM_SEARCH = 128
);
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import tb_em_upd_pkg::*;

  localparam int unsigned ROW_BITS = $clog2(EM_ROWS);
  localparam int unsigned TABLE_ROWS = EM_WAYS * EM_ROWS;
  localparam int unsigned SEED_LOAD_CYCLES = 52;  // hash unit: 8 warm-up + 42 words + 2
  localparam int unsigned IDLE_LIMIT = 400_000;  // cycles a command may take here: a hang

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                               rst_ni;
  logic                               cmd_valid;
  logic                               cmd_ready;
  ilx_em_cmd_t                        cmd;
  logic                               cpl_valid;
  logic                               cpl_ready;
  ilx_em_cpl_t                        cpl;
  ilx_em_way_req_t                    way_req        [     EM_WAYS];
  logic                               way_ack        [     EM_WAYS];
  ilx_em_way_rsp_t                    way_rsp        [     EM_WAYS];
  ilx_em_hash_req_t                   hash_req;
  ilx_em_hash_rsp_t                   hash_rsp;
  ilx_em_seed_load_t                  seed_load;
  logic                               seed_ready;
  logic                               seed_done;
  logic                               hash_init_done;
  logic              [   EPOCH_W-1:0] epoch_out;
  ilx_em_filter_t                     filter;
  logic                               busy;
  logic                               init_done;
  logic              [EM_COUNT_W-1:0] entries_out    [EM_NUM_KINDS];

  ilx_em_upd #(
      .EM_ROWS  (EM_ROWS),
      .EM_SEARCH(EM_SEARCH),
      .WAYS     (EM_WAYS)
  ) dut (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .regs_upd_cmd_valid_i (cmd_valid),
      .upd_regs_cmd_ready_o (cmd_ready),
      .regs_upd_cmd_i       (cmd),
      .upd_regs_cpl_valid_o (cpl_valid),
      .regs_upd_cpl_ready_i (cpl_ready),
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
      .upd_epoch_o          (epoch_out),
      .upd_pipe_filter_o    (filter),
      .upd_busy_o           (busy),
      .upd_init_done_o      (init_done),
      .upd_regs_entries_o   (entries_out)
  );

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------
  em_ref_model model;

  // way banks as the engine wrote them, and the bit flips applied since each row's write
  ilx_em_entry_t bank[EM_WAYS][EM_ROWS];
  logic [EM_CODE_W-1:0] bank_flips[EM_WAYS][EM_ROWS];

  // update slots: 0 every cycle, 1 random (slot_pct), 2 one in slot_ratio
  int slot_mode = 0;
  int slot_pct = 50;
  int slot_ratio = 16;
  bit slot_q;
  int cpl_ready_pct = 70;
  int cmd_gap_pct = 20;
  int seed_ready_pct = 60;
  int hash_init_cycles = 300;

  longint unsigned cycle;
  longint unsigned reset_cycle;
  bit in_init;
  int init_written[EM_WAYS][EM_ROWS];

  // way-port hold rule
  bit req_wait[EM_WAYS];
  ilx_em_way_req_t req_prev[EM_WAYS];
  ilx_em_way_rsp_t rsp_d1[EM_WAYS];

  // hash unit: matrices in force (way_loading: being rewritten, rows are garbage)
  ilx_em_hash_model_pkg::em_matrix_set_t hash_set;
  bit way_loading[EM_WAYS];
  bit load_busy;
  int load_way;
  logic [63:0] load_seed;
  int load_timer;
  longint unsigned quiet_until[EM_WAYS];  // no write to the way up to this cycle
  longint unsigned last_done_cycle;
  int seed_takes;
  int seed_dones;
  bit seed_wait;
  ilx_em_seed_load_t seed_prev;

  // commands
  ilx_em_cmd_t cmd_queue[$];
  cmd_rec pending[$];  // accepted, completion not yet taken
  cmd_rec active;  // the command the engine works on: the oldest without a valid completion
  int busy_idle_cycles;
  int init_busy_errors;
  int hold_errors;  // way-port hold rule violations in this test
  bit trace;  // +trace: every engine write and every completion with its model path
  int cmds_done;
  int cpl_checked;

  // epoch and filter timing
  bit epoch_known;
  logic [EPOCH_W-1:0] epoch_prev;
  int epoch_delta_exp;  // changes made by the accesses acked in the last cycle
  bit filter_prev;
  bit filter_rise_exp;

  // counts for the test-plan cover points
  int unsigned cover_hits[string];
  int errors_at_test_start;
  string test_name;
  int tests_passed;
  int tests_failed;

  function automatic void cover_point(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  function automatic int unsigned cover_count(string name);
    return cover_hits.exists(name) ? cover_hits[name] : 0;
  endfunction

  function automatic int row_key(int way, int row);
    return way * EM_ROWS + row;
  endfunction

  // ---------------------------------------------------------------------------
  // Table image helpers
  // ---------------------------------------------------------------------------
  function automatic bit bank_uncorr(int w, int r);
    return $countones(bank_flips[w][r]) >= 2;
  endfunction

  function automatic void env_rows(ilx_em_hkey_t k, output int rows[EM_WAYS]);
    ilx_em_rows_t hashed = ilx_em_hash_model_pkg::em_rows(hash_set, k);
    foreach (rows[w]) rows[w] = int'(hashed[w]) & int'(EM_ROWS - 1);
  endfunction

  // Readable copies of k in the banks and whether their payloads agree.
  function automatic int copies(ilx_em_hkey_t k, output logic [NH_W+EM_DATA_W-1:0] payload,
                                output bit mixed);
    int rows  [EM_WAYS];
    int n = 0;
    mixed   = 0;
    payload = '0;
    env_rows(k, rows);
    for (int w = 0; w < EM_WAYS; w++) begin
      ilx_em_entry_t e = bank[w][rows[w]];
      if (!e.valid || bank_uncorr(w, rows[w])) continue;
      if (em_ref_model::entry_hkey(e) != k) continue;
      if (n > 0 && payload != {e.next_hop, e.data}) mixed = 1;
      payload = {e.next_hop, e.data};
      n++;
    end
    return n;
  endfunction

  function automatic ilx_em_entry_t random_entry();
    ilx_em_entry_t e;
    e = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    return e;
  endfunction

  // Garbage in every row and some damaged words: init must write them all.
  function automatic void scramble_banks();
    for (int w = 0; w < EM_WAYS; w++)
    for (int r = 0; r < int'(EM_ROWS); r++) begin
      bank[w][r] = random_entry();
      bank_flips[w][r] = '0;
      if (tb_chance(5)) bank_flips[w][r][$urandom_range(EM_CODE_W-1, 0)] = 1'b1;
      if (tb_chance(3)) begin
        int b = $urandom_range(EM_CODE_W - 1, 0);
        bank_flips[w][r][b] = ~bank_flips[w][r][b];
      end
    end
  endfunction

  // Bit flips the test applies, in the pipe and in the model alike.
  function automatic void flip_bit(int w, int r, int b);
    bank_flips[w][r][b] = ~bank_flips[w][r][b];
    model.apply_flip(w, r, b);
  endfunction

  function automatic void make_uncorr(int w, int r);
    flip_bit(w, r, 7);
    flip_bit(w, r, 100);
  endfunction

  // ---------------------------------------------------------------------------
  // Change accounting of one slot's writes (exact-match interface, Table and
  // consistency): which keys the slot added, removed or gave a new payload.
  // ---------------------------------------------------------------------------
  typedef struct {
    int way;
    int row;
    ilx_em_entry_t old_entry;
    bit old_uncorr;
    ilx_em_entry_t new_entry;
  } write_t;

  ilx_em_hkey_t touched_keys[$];
  int touched_before[$];
  logic [NH_W+EM_DATA_W-1:0] touched_payload[$];

  function automatic void touch_key(ilx_em_hkey_t k);
    logic [NH_W+EM_DATA_W-1:0] p;
    bit mixed;
    foreach (touched_keys[i]) if (touched_keys[i] == k) return;
    touched_keys.push_back(k);
    touched_before.push_back(copies(k, p, mixed));
    touched_payload.push_back(p);
  endfunction

  int stray_changes;

  function automatic int count_changes(ref write_t writes[$]);
    int changes = stray_changes;
    foreach (writes[i]) if (writes[i].old_uncorr && !in_init) changes++;
    foreach (touched_keys[i]) begin
      logic [NH_W+EM_DATA_W-1:0] p;
      bit mixed;
      int n = copies(touched_keys[i], p, mixed);
      bit was = touched_before[i] > 0;
      bit is = n > 0;
      if (mixed)
        tb_error(
            $sformatf(
            "E2: %s in %0d rows with different payloads", em_ref_model::key_str(touched_keys[i]), n
            ));
      if (n > 2)
        tb_error($sformatf("E2: %s in %0d rows", em_ref_model::key_str(touched_keys[i]), n));
      if (was && !is && filter.active && filter.kind == touched_keys[i].kind &&
          filter.table_id == touched_keys[i].table_id)
        continue;  // a flush clear behind its filter
      if (was != is || (was && is && p != touched_payload[i])) changes++;
    end
    return changes;
  endfunction

  // ---------------------------------------------------------------------------
  // The environment, one edge at a time
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < EM_WAYS; w++) way_ack[w] = slot_q && way_req[w].valid;
  end

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
      for (int w = 0; w < EM_WAYS; w++) begin
        way_rsp[w] <= '0;
        rsp_d1[w] = '0;
        req_wait[w] = 0;
        way_loading[w] = 0;
        quiet_until[w] = 0;
      end
      hash_rsp <= '0;
      seed_ready <= 1'b0;
      seed_done <= 1'b0;
      hash_init_done <= 1'b0;
      cmd_valid <= 1'b0;
      cpl_ready <= 1'b0;
      load_busy = 0;
      seed_wait = 0;
      epoch_known = 0;
      epoch_delta_exp = 0;
      filter_prev = 0;
      filter_rise_exp = 0;
      in_init = 1;
      reset_cycle = cycle;
    end else begin
      env_edge();
    end
  end

  // Way banks are accessed and the other inputs driven here, once per rising edge; the DUT's
  // outputs are sampled as they were in the cycle that this edge ends.
  task automatic env_edge();
    write_t writes[$];
    int changes;
    bit flush_first;
    ilx_em_way_rsp_t rsp_next[EM_WAYS];
    cycle++;
    tb_cycle = cycle;
    touched_keys.delete();
    touched_before.delete();
    touched_payload.delete();
    stray_changes = 0;
    flush_first   = 0;
    if (tb_errors - errors_at_test_start >= 20) tb_stop_request = 1;

    // init: every cycle is a slot, row r of every way written empty
    if (in_init && init_done) begin
      in_init = 0;
      if (!hash_init_done) tb_error("init done before the hash unit's init");
      for (int w = 0; w < EM_WAYS; w++)
      for (int r = 0; r < int'(EM_ROWS); r++)
      if (bank[w][r] != '0 || bank_flips[w][r] != '0)
        tb_error($sformatf("init done with row %0d.%0d not written empty", w, r));
      if (epoch_out != '0) tb_error($sformatf("epoch %0d after reset", epoch_out));
      for (int k = 0; k < EM_NUM_KINDS; k++)
      if (entries_out[k] != '0)
        tb_error($sformatf("ENTRIES[%0d] %0d after reset", k, entries_out[k]));
      if (filter.active) tb_error("filter active after reset");
      cover_point("init_done");
    end
    if (in_init && cycle > reset_cycle + EM_ROWS + hash_init_cycles + 64)
      tb_error("no init done within EM_ROWS cycles of the hash unit's");

    // way ports
    for (int w = 0; w < EM_WAYS; w++) begin
      rsp_next[w] = '{
          valid: 1'b0,
          data: random_entry(),
          ecc_corr: $urandom_range(1, 0),
          ecc_uncorr: $urandom_range(1, 0)
      };
      if (req_wait[w] && (!way_req[w].valid || way_req[w] != req_prev[w]) &&
          hold_errors++
          >= 3);  // reported three times a test, then counted
      else if (req_wait[w] && !way_req[w].valid)
        tb_error($sformatf(
                 "way %0d request withdrawn before its ack: %s row %0d (%s)",
                 w,
                 req_prev[w].write ? "write" : "read",
                 req_prev[w].row,
                 active == null ? "no command" : active.cmd.opcode.name()
                 ));
      else if (req_wait[w] && way_req[w].valid && way_req[w] != req_prev[w])
        tb_error($sformatf(
                 "way %0d request changed before its ack: %s row %0d, was %s row %0d (%s)",
                 w,
                 way_req[w].write ? "write" : "read",
                 way_req[w].row,
                 req_prev[w].write ? "write" : "read",
                 req_prev[w].row,
                 active == null ? "no command" : active.cmd.opcode.name()
                 ));
      req_wait[w] = way_req[w].valid && !way_ack[w];
      req_prev[w] = way_req[w];
      if (!way_ack[w]) continue;
      if (way_req[w].row >= EM_ROW_W'(EM_ROWS)) begin
        tb_error($sformatf("way %0d access to row %0d of %0d", w, way_req[w].row, EM_ROWS));
        continue;
      end
      if (!in_init && active == null)
        tb_error($sformatf(
                 "way %0d %s of row %0d with no command in progress",
                 w,
                 way_req[w].write ? "write" : "read",
                 way_req[w].row
                 ));
      if (active != null) begin
        if (active.cmd.reject != EM_ST_OK)
          tb_error($sformatf("way %0d accessed by a rejected command", w));
        if (active.cmd.opcode == EM_FLUSH && !active.flush_acked) begin
          active.flush_acked = 1;
          flush_first = 1;
          if (way_req[w].write || way_req[w].row != 0)
            tb_error("a flush's first access is not a read of row 0");
        end
      end
      if (way_req[w].write) way_write(w, writes);
      else rsp_next[w] = way_read(w);
    end
    foreach (writes[i]) begin
      bank[writes[i].way][writes[i].row] = writes[i].new_entry;
      bank_flips[writes[i].way][writes[i].row] = '0;
    end
    changes = count_changes(writes) + int'(flush_first);
    if (changes > 1) tb_error($sformatf("%0d changes of the set in one slot", changes));
    if (active != null && active.cmd.opcode == EM_FLUSH && flush_first && writes.size() != 0)
      tb_error("a flush writes in its first slot");

    for (int w = 0; w < EM_WAYS; w++) begin
      way_rsp[w] <= rsp_d1[w];
      rsp_d1[w] = rsp_next[w];
    end

    // epoch and filter: they change at the edge that ends the ack cycle of the change
    if (!in_init && epoch_known) begin
      if (epoch_out != epoch_prev + EPOCH_W'(epoch_delta_exp))
        tb_error($sformatf(
                 "epoch %0d after %0d, expected %0d (changes acked: %0d)",
                 epoch_out,
                 epoch_prev,
                 epoch_prev + EPOCH_W'(epoch_delta_exp),
                 epoch_delta_exp
                 ));
      if (filter.active && !filter_prev && !filter_rise_exp)
        tb_error("filter rose without a flush's first access in the cycle before");
      if (filter_rise_exp && !filter.active)
        tb_error("filter not active in the cycle after the flush's first access");
      if (filter.active) begin
        if (active == null || active.cmd.opcode != EM_FLUSH)
          tb_error("filter active outside a flush");
        else if (filter.kind != active.cmd.kind || filter.table_id != active.cmd.table_id)
          tb_error($sformatf(
                   "filter on kind %0d table %0d, flush of kind %0d table %0d",
                   filter.kind,
                   filter.table_id,
                   active.cmd.kind,
                   active.cmd.table_id
                   ));
        else if (!filter_prev && active.filter_seen) tb_error("filter rose twice in one flush");
        if (active != null && !filter_prev) active.filter_seen = 1;
      end
    end
    if (!in_init) begin
      epoch_known = 1;
      epoch_prev = epoch_out;
      epoch_delta_exp = changes;
      filter_prev = filter.active;
      filter_rise_exp = flush_first;
    end

    hash_edge();
    seed_edge();
    cmd_edge();
    cpl_edge();

    // next cycle's slot
    if (in_init || !init_done) slot_q <= 1'b1;
    else
      case (slot_mode)
        0: slot_q <= 1'b1;
        1: slot_q <= tb_chance(slot_pct);
        default: slot_q <= (cycle % slot_ratio) == 0;
      endcase
  endtask

  function automatic void way_write(int w, ref write_t writes[$]);
    int r = int'(way_req[w].row);
    ilx_em_entry_t e = way_req[w].data;
    write_t wr;
    if (trace && !in_init)
      $display(
          "TRACE [cycle %0d] write %0d.%0d %s (tag %0d)",
          cycle,
          w,
          r,
          e.valid ? em_ref_model::key_str(
              em_ref_model::entry_hkey(e)
          ) : "empty",
          active == null ? -1 : int'(active.cmd.tag)
      );
    wr.way = w;
    wr.row = r;
    wr.old_entry = bank[w][r];
    wr.old_uncorr = bank_uncorr(w, r);
    wr.new_entry = e;
    if (in_init) begin
      if (e != '0) tb_error($sformatf("init writes a non-empty entry to row %0d.%0d", w, r));
      if (!busy && init_busy_errors++ == 0) tb_error("busy low during the init sweep");
      init_written[w][r]++;
    end else begin
      if (active != null) active.way_writes++;
      if (wr.old_uncorr && (active == null || active.cmd.opcode != EM_CLEAR_ROW))
        tb_error($sformatf("uncorrectable row %0d.%0d overwritten outside EM_CLEAR_ROW", w, r));
      if (way_loading[w] || cycle <= quiet_until[w])
        tb_error($sformatf("write to way %0d during its seed load or quiet window", w));
      if (!e.valid && e != '0)
        tb_error($sformatf("row %0d.%0d written empty with non-zero fields", w, r));
      if (e.valid) begin
        int rows[EM_WAYS];
        ilx_em_hkey_t k = em_ref_model::entry_hkey(e);
        env_rows(k, rows);
        if (rows[w] != r)
          tb_error($sformatf(
                   "%s written to row %0d.%0d, its candidate there is %0d",
                   em_ref_model::key_str(
                       k
                   ),
                   w,
                   r,
                   rows[w]
                   ));
        if (em_mask_value(e.kind, e.value) != e.value || e.kind == EM_KIND_RESERVED)
          tb_error($sformatf("row %0d.%0d written with an unmasked value or kind 3", w, r));
        touch_key(k);
      end
      if (wr.old_entry.valid && !wr.old_uncorr) begin
        int old_rows[EM_WAYS];
        ilx_em_hkey_t old_key = em_ref_model::entry_hkey(wr.old_entry);
        env_rows(old_key, old_rows);
        if (old_rows[w] != r) stray_changes++;  // a word the test put off its candidate row
        else touch_key(old_key);
      end
    end
    writes.push_back(wr);
  endfunction

  function automatic ilx_em_way_rsp_t way_read(int w);
    int r = int'(way_req[w].row);
    int key = row_key(w, r);
    int n = $countones(bank_flips[w][r]);
    ilx_em_way_rsp_t rsp;
    rsp.valid = 1'b1;
    rsp.ecc_corr = n == 1;
    rsp.ecc_uncorr = n >= 2;
    rsp.data = n >= 2 ? bank[w][r] ^ bank_flips[w][r][EM_ENTRY_W-1:0] : bank[w][r];
    if (in_init) tb_error($sformatf("read of row %0d.%0d during init", w, r));
    if (active != null) begin
      active.way_reads++;
      if (active.searched && active.nodes.size() != 0 && em_ref_model::node_count(
              active.nodes, w, r
          ) == 0)
        active.bad_reads++;
      // damage armed for this row: it takes effect after this (the search's) read
      if (active.arm_uncorr.exists(key)) begin
        foreach (model.reread_flip_bits[i]) begin  // the bits the model flips at its re-read
          int bit_idx = model.reread_flip_bits[i];
          bank_flips[w][r][bit_idx] = ~bank_flips[w][r][bit_idx];
        end
        active.arm_uncorr.delete(key);
        cover_point("armed_uncorr_applied");
      end else if (active.arm_replace.exists(key)) begin
        bank[w][r] = active.arm_replace[key];
        bank_flips[w][r] = '0;
        active.arm_replace.delete(key);
        cover_point("armed_replace_applied");
      end
    end
    if (n >= 2) cover_point("read_uncorr");
    if (n == 1) cover_point("read_corr");
    return rsp;
  endfunction

  // Hash unit: one request a cycle, rows a cycle later with the request cycle's matrices.
  task automatic hash_edge();
    ilx_em_hash_rsp_t rsp;
    rsp.valid = 1'b0;
    rsp.id = EM_NODE_W'($urandom());
    rsp.rows = {$urandom(), $urandom(), $urandom()};
    if (hash_req.valid) begin
      ilx_em_rows_t rows = ilx_em_hash_model_pkg::em_rows(hash_set, hash_req.hkey);
      rsp.valid = 1'b1;
      rsp.id = hash_req.id;
      for (int w = 0; w < EM_WAYS; w++)
      rsp.rows[w] = way_loading[w] ? EM_ROW_W'($urandom()) : rows[w] & EM_ROW_W'(EM_ROWS - 1);
      if (!init_done) tb_error("engine hash request before init done");
    end
    hash_rsp <= rsp;
    if (!hash_init_done && cycle >= reset_cycle + hash_init_cycles) hash_init_done <= 1'b1;
  endtask

  // Seed loads: taken when ready, done SEED_LOAD_CYCLES later; the way's rows are garbage
  // in between.
  task automatic seed_edge();
    seed_done <= 1'b0;
    if (load_busy) begin
      load_timer--;
      if (load_timer == 0) begin
        seed_done <= 1'b1;
        hash_set[load_way] = ilx_em_hash_model_pkg::em_expand(load_seed);
        way_loading[load_way] = 0;
        quiet_until[load_way] = cycle + EM_QUIET_CYCLES;
        last_done_cycle = cycle;
        load_busy = 0;
        seed_dones++;
      end
    end
    if (seed_wait && (!seed_load.valid || seed_load != seed_prev))
      tb_error("seed load withdrawn or changed before it was taken");
    if (seed_load.valid && seed_ready) begin
      int w = int'(seed_load.way);
      seed_wait = 0;
      seed_takes++;
      if (w >= EM_WAYS) tb_error($sformatf("seed load of way %0d", w));
      else begin
        for (int r = 0; r < int'(EM_ROWS); r++)
        if (bank[w][r].valid || bank_uncorr(w, r)) begin
          tb_error($sformatf("seed load of way %0d while row %0d holds a word", w, r));
          break;
        end
        if (active == null || active.cmd.opcode != EM_REHASH || active.cmd.way != seed_load.way
            || active.cmd.seed != seed_load.seed)
          tb_error($sformatf("seed load (way %0d, seed %h) outside its rehash", w, seed_load.seed));
        load_busy = 1;
        load_way = w;
        load_seed = seed_load.seed;
        load_timer = SEED_LOAD_CYCLES;
        way_loading[w] = 1;
      end
    end else begin
      seed_wait = seed_load.valid;
      seed_prev = seed_load;
    end
    seed_ready <= !load_busy && tb_chance(seed_ready_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Command source and completion sink
  // ---------------------------------------------------------------------------
  function automatic void update_active();
    active = null;
    foreach (pending[i])
    if (!pending[i].cpl_seen) begin
      active = pending[i];
      break;
    end
  endfunction

  function automatic ilx_em_status_e expect_of(cmd_rec rec);
    ilx_em_cmd_t c = rec.cmd;
    if (c.reject != EM_ST_OK) begin
      rec.exp = model.base_cpl(c.opcode, c.tag);
      rec.exp.status = c.reject;
      return rec.exp.status;
    end
    case (c.opcode)
      EM_INSERT: begin
        rec.exp = model.insert(c.tag, c.kind, c.table_id, c.value, c.next_hop, c.data);
        rec.nodes = model.last_nodes;
        rec.path = model.last_path;
        rec.searched = model.last_nodes.size() != 0;
        rec.model_reads = model.last_reads;
        rec.model_moves = model.last_path.size() > 0 ? model.last_path.size() - 1 : 0;
      end
      EM_DELETE: rec.exp = model.delete_key(c.tag, c.kind, c.table_id, c.value);
      EM_REHASH: rec.exp = model.rehash(c.tag, int'(c.way), c.seed);
      EM_FLUSH: rec.exp = model.flush(c.tag, c.kind, c.table_id);
      EM_CLEAR_ROW: rec.exp = model.row_cmd(c.tag, 1, int'(c.way), int'(c.row));
      EM_READ_ROW: rec.exp = model.row_cmd(c.tag, 0, int'(c.way), int'(c.row));
      default: tb_error($sformatf("testbench: opcode %0d sent unrejected", c.opcode));
    endcase
    return rec.exp.status;
  endfunction

  // Armed damage for the next command sent (set by a test before it queues the command).
  bit next_arm_uncorr[int];
  ilx_em_entry_t next_arm_replace[int];
  cmd_rec last_rec;

  task automatic cmd_edge();
    if (cmd_valid && cmd_ready) begin
      cmd_rec rec = new();
      rec.cmd = cmd_queue.pop_front();
      rec.accept_cycle = cycle;
      rec.arm_uncorr = next_arm_uncorr;
      rec.arm_replace = next_arm_replace;
      // the model damages the row at its re-read; a replacement is then put in its place
      model.reread_uncorr.delete();
      foreach (next_arm_uncorr[k]) model.reread_uncorr[k] = 1;
      foreach (next_arm_replace[k]) model.reread_uncorr[k] = 1;
      next_arm_uncorr.delete();
      next_arm_replace.delete();
      void'(expect_of(rec));
      foreach (rec.arm_replace[k]) begin
        if (model.reread_uncorr.exists(k)) rec.arm_replace.delete(k);
        else model.write_row(k / EM_ROWS, k % EM_ROWS, rec.arm_replace[k]);
      end
      foreach (rec.arm_uncorr[k]) if (model.reread_uncorr.exists(k)) rec.arm_uncorr.delete(k);
      if (model.reread_uncorr.size() != 0) begin
        tb_error("testbench: armed damage on a row the model's command does not re-read");
        model.reread_uncorr.delete();
      end
      pending.push_back(rec);
      last_rec = rec;
      update_active();
    end
    if (!cmd_valid || cmd_ready) begin
      if (cmd_queue.size() != 0 && !tb_chance(cmd_gap_pct)) begin
        cmd_valid <= 1'b1;
        cmd <= cmd_queue[0];
      end else begin
        cmd_valid <= 1'b0;
        cmd <= ilx_em_cmd_t'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        });
      end
    end
  endtask

  function automatic void check_cpl(cmd_rec rec);
    em_cpl_exp_t e = rec.exp;
    string what = $sformatf("completion of %s tag %0d", rec.cmd.opcode.name(), rec.cmd.tag);
    if (cpl.opcode != ilx_em_opcode_e'(e.code) || cpl.tag != e.tag)
      tb_error($sformatf("%s: opcode %0d tag %0d", what, cpl.opcode, cpl.tag));
    if (cpl.status != e.status)
      tb_error($sformatf("%s: status %s, expected %s", what, cpl.status.name(), e.status.name()));
    if (cpl.changed != e.changed)
      tb_error($sformatf("%s: changed %0d, expected %0d", what, cpl.changed, e.changed));
    if (cpl.epoch != EPOCH_W'(e.epoch))
      tb_error($sformatf("%s: epoch %0d, expected %0d", what, cpl.epoch, EPOCH_W'(e.epoch)));
    if (cpl.data != e.data) tb_error($sformatf("%s: data %h, expected %h", what, cpl.data, e.data));
    if (e.row_cmd) begin
      ilx_em_entry_t got = cpl.row_entry;
      ilx_em_entry_t exp = e.row_entry;
      got.valid = 1'b0;
      exp.valid = 1'b0;
      if (got != exp) tb_error($sformatf("%s: row entry %h, expected %h", what, got, exp));
    end else if (cpl.row_entry != '0) begin
      tb_error($sformatf("%s: row entry %h, expected 0", what, cpl.row_entry));
    end
    cover_point($sformatf("status_%s_%s", rec.cmd.opcode.name(), e.status.name()));
    if (trace) begin
      string path_text = "";
      foreach (rec.path[i])
      path_text = {path_text, $sformatf(" %0d.%0d", rec.path[i].way, rec.path[i].row)};
      $display("TRACE [cycle %0d] %s tag %0d: %s, model path (empty end first):%s", cycle,
               rec.cmd.opcode.name(), rec.cmd.tag, e.status.name(), path_text);
    end
    if (rec.cmd.reject != EM_ST_OK) begin
      cover_point($sformatf("reject_%s", e.status.name()));
      if (rec.way_reads + rec.way_writes != 0)
        tb_error($sformatf("%s: rejected, yet accessed", what));
    end
    if (e.status == EM_ST_TABLE_FULL && rec.cmd.opcode == EM_INSERT && rec.way_writes != 0)
      tb_error($sformatf("%s: TABLE_FULL after %0d writes", what, rec.way_writes));
    if (rec.searched && rec.bad_reads != 0)
      tb_error($sformatf(
               "%s: %0d reads of rows outside the reference search list", what, rec.bad_reads));
    if (rec.searched && rec.way_reads > EM_WAYS + rec.model_reads + EM_MAX_DEPTH + rec.model_moves)
      tb_error($sformatf(
               "%s: %0d reads, the reference search reads %0d (read-ahead 8, %0d moves)",
               what,
               rec.way_reads,
               rec.model_reads,
               rec.model_moves
               ));
    cpl_checked++;
  endfunction

  task automatic cpl_edge();
    if (cpl_valid && pending.size() != 0 && !pending[0].cpl_seen) begin
      cmd_rec done = pending[0];
      done.cpl_seen = 1;
      update_active();
      if (filter.active) tb_error("completion of a flush with its filter still active");
      if (done.cmd.opcode == EM_REHASH && done.exp.status == EM_ST_OK &&
          cycle < last_done_cycle + EM_QUIET_CYCLES)
        tb_error("rehash completed inside the quiet window of its seed load");
      if (done.cmd.opcode == EM_REHASH && done.exp.status == EM_ST_OK && load_busy)
        tb_error("rehash completed before its seed load was done");
      if (!done.exp.changed && cpl.epoch != epoch_out)
        tb_error($sformatf("completion epoch %0d, epoch output %0d", cpl.epoch, epoch_out));
    end
    if (cpl_valid && pending.size() == 0) tb_error("completion with no command taken");
    if (cpl_valid && cpl_ready && pending.size() != 0) begin
      check_cpl(pending[0]);
      void'(pending.pop_front());
      cmds_done++;
      update_active();
    end
    if (pending.size() == 0 && cmd_queue.size() == 0 && busy && !in_init &&
        !cmd_valid && cycle > reset_cycle + 4)
      busy_idle_cycles++;
    else busy_idle_cycles = 0;
    if (busy_idle_cycles == 3) tb_error("busy high with no command taken");
    if (active != null && !busy && cycle > active.accept_cycle + 1)
      tb_error("busy low while a command is in progress");
    cpl_ready <= tb_chance(cpl_ready_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  logic [TAG_W-1:0] next_tag;

  function automatic ilx_em_cmd_t blank_cmd(ilx_em_opcode_e op);
    ilx_em_cmd_t c;
    c = ilx_em_cmd_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    c.opcode = op;
    c.tag = next_tag++;
    c.reject = EM_ST_OK;
    return c;
  endfunction

  function automatic ilx_em_cmd_t insert_cmd(ilx_em_hkey_t k, logic [NH_W-1:0] next_hop,
                                             logic [EM_DATA_W-1:0] data);
    ilx_em_cmd_t c = blank_cmd(EM_INSERT);
    c.kind = k.kind;
    c.table_id = k.table_id;
    c.value = k.value;
    c.next_hop = next_hop;
    c.data = data;
    return c;
  endfunction

  function automatic ilx_em_cmd_t delete_cmd(ilx_em_hkey_t k);
    ilx_em_cmd_t c = blank_cmd(EM_DELETE);
    c.kind = k.kind;
    c.table_id = k.table_id;
    c.value = k.value;
    return c;
  endfunction

  function automatic ilx_em_cmd_t rehash_cmd(int way, logic [63:0] seed);
    ilx_em_cmd_t c = blank_cmd(EM_REHASH);
    c.way  = EM_WAY_W'(way);
    c.seed = seed;
    return c;
  endfunction

  function automatic ilx_em_cmd_t flush_cmd(ilx_em_kind_e kind, logic [EM_TABLE_W-1:0] table_id);
    ilx_em_cmd_t c = blank_cmd(EM_FLUSH);
    c.kind = kind;
    c.table_id = table_id;
    return c;
  endfunction

  function automatic ilx_em_cmd_t row_cmd(bit clear, int way, int row);
    ilx_em_cmd_t c = blank_cmd(clear ? EM_CLEAR_ROW : EM_READ_ROW);
    c.way = EM_WAY_W'(way);
    c.row = EM_ROW_W'(row);
    return c;
  endfunction

  function automatic ilx_em_hkey_t random_key(int tables = 4);
    ilx_em_hkey_t k;
    k.kind = ilx_em_kind_e'($urandom_range(2, 0));
    k.table_id = EM_TABLE_W'($urandom_range(tables - 1, 0));
    k.value = em_mask_value(k.kind, tb_rand128());
    return k;
  endfunction

  function automatic ilx_em_hkey_t new_key(int tables = 4);
    ilx_em_hkey_t k;
    do k = random_key(tables); while (model.present_now(k));
    return k;
  endfunction

  task automatic send(ilx_em_cmd_t c);
    cmd_queue.push_back(c);
  endtask

  // Waits until every queued command has completed; a hang is reported and ends the test.
  task automatic wait_idle(int limit = IDLE_LIMIT);
    int n = 0;
    while ((cmd_queue.size() != 0 || pending.size() != 0) && n < limit && !tb_stop_request) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      tb_error($sformatf(
               "no completion in %0d cycles (%0d commands pending, active %s)",
               limit,
               pending.size(),
               active == null ? "none" : active.cmd.opcode.name()
               ));
      tb_stop_request = 1;
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic run(ilx_em_cmd_t c);
    send(c);
    wait_idle();
  endtask

  // Banks, ENTRIES and epoch against the model (the engine idle).
  function automatic void compare_image(string where);
    int shown = 0;
    for (int w = 0; w < EM_WAYS; w++)
    for (int r = 0; r < int'(EM_ROWS); r++)
    if (bank[w][r] != model.img[w][r] || bank_flips[w][r] != model.flips[w][r]) begin
      if (shown++ < 4)
        tb_error($sformatf(
                 "%s: row %0d.%0d holds %s%h, model %s%h",
                 where,
                 w,
                 r,
                 bank_uncorr(
                     w, r
                 ) ? "(uncorr) " : "",
                 bank[w][r],
                 model.uncorr(
                     w, r
                 ) ? "(uncorr) " : "",
                 model.img[w][r]
                 ));
    end
    if (shown > 4) tb_error($sformatf("%s: %0d rows differ in all", where, shown));
    for (int k = 0; k < EM_NUM_KINDS; k++)
    if (entries_out[k] != EM_COUNT_W'(model.entries[k]))
      tb_error($sformatf(
               "%s: ENTRIES[%0d] %0d, model %0d", where, k, entries_out[k], model.entries[k]));
    if (epoch_out != EPOCH_W'(model.epoch))
      tb_error($sformatf("%s: epoch %0d, model %0d", where, epoch_out, model.epoch));
    for (int w = 0; w < EM_WAYS; w++)
    if (hash_set[w] != model.matrices[w])
      tb_error($sformatf("%s: way %0d hashes with another seed than the model's", where, w));
  endfunction

  // Reset (asynchronous, between edges) and init; the model and the environment start over.
  task automatic do_reset(int hold_cycles = 3);
    @(negedge clk);
    rst_ni = 1'b0;
    hash_init_cycles = $urandom_range(EM_ROWS + 200, 40);
    repeat (hold_cycles) @(negedge clk);
    scramble_banks();
    model.reset();
    cmd_queue.delete();
    pending.delete();
    active = null;
    next_arm_uncorr.delete();
    next_arm_replace.delete();
    hash_set = ilx_em_hash_model_pkg::em_reset_matrix_set();
    in_init  = 1;
    rst_ni   = 1'b1;
    wait_init();
  endtask

  task automatic wait_init();
    int n = 0;
    while (in_init && n < EM_ROWS + hash_init_cycles + 200) begin
      @(posedge clk);
      n++;
    end
    if (in_init) begin
      tb_error("init not done");
      tb_stop_request = 1;
    end
    repeat (2) @(posedge clk);
  endtask

  // Inserts random new keys until the set holds `fill` of the rows or TABLE_FULL comes
  // `full_limit` times; `batch` commands are queued at a time (engine kept busy).
  task automatic fill_to(real fill, int tables = 4, int batch = 8, int full_limit = 20);
    int fulls = 0;
    while (real'(model.set_size()) < fill * real'(TABLE_ROWS) && fulls < full_limit &&
           !tb_stop_request) begin
      for (int i = 0; i < batch; i++)
      send(insert_cmd(new_key(tables), 20'($urandom()), 12'($urandom())));
      wait_idle();
      if (last_rec != null && last_rec.exp.status == EM_ST_TABLE_FULL) fulls++;
    end
    compare_image($sformatf("fill to %0.2f", fill));
  endtask

  `include "tb_em_upd_tests.svh"

  // ---------------------------------------------------------------------------
  // Test runner: +test=NAME runs one test, else every test in turn, each from reset.
  // ---------------------------------------------------------------------------
  task automatic run_test(string name);
    int errors_before = tb_errors;
    errors_at_test_start = tb_errors;
    hold_errors = 0;
    test_name = name;
    tb_stop_request = 0;
    slot_mode = 0;
    model.reread_flip_bits = '{40, 41};
    cpl_ready_pct = 70;
    cmd_gap_pct = 20;
    seed_ready_pct = 60;
    tb_info($sformatf("test %s", name));
    do_reset();
    case (name)
      "placement": test_placement();
      "table_full": test_table_full();
      "midpath": test_midpath();
      "reread_elsewhere": test_reread_elsewhere();
      "drain": test_drain();
      "drain_fail": test_drain_fail();
      "flush": test_flush();
      "statuses": test_statuses();
      "reset": test_reset();
      "random": test_random();
      "duplicate": test_duplicate();
      "search_ecc": test_search_ecc();
      default: tb_error($sformatf("no test %s", name));
    endcase
    wait_idle();
    if (hold_errors > 3)
      tb_error($sformatf("%0d way-port hold rule violations in all", hold_errors));
    if (tb_errors == errors_before) begin
      tests_passed++;
      $display("PASS %s (%0d commands, %0d cycles)", name, cmds_done, cycle);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", name, tb_errors - errors_before);
    end
  endtask

  initial begin
    string name;
    string all_tests[$] = '{
        "statuses",
        "placement",
        "table_full",
        "midpath",
        "reread_elsewhere",
        "search_ecc",
        "drain",
        "drain_fail",
        "flush",
        "reset",
        "random",
        "duplicate"  // last: the engine's E2 assertion may stop the run here
    };
    model = new(EM_ROWS, EM_SEARCH);
    trace = $test$plusargs("trace");
    tb_max_errors = 1000000;  // a test stops itself; the run goes on to the next
    rst_ni = 1'b0;
    scramble_banks();
    if (ilx_em_hash_model_pkg::em_hash_self_check() != 0) tb_error("hash model self-check");
    // One call of run_test: Verilator inlines the whole suite at each call.
    if ($value$plusargs("test=%s", name)) all_tests = '{name};
    foreach (all_tests[i]) run_test(all_tests[i]);
    foreach (cover_hits[n]) $display("COVER %s %0d", n, cover_hits[n]);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "em_upd unit test failed");
    $finish;
  end

endmodule
