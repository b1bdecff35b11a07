// Tests of the ilx_em_upd unit testbench (included in tb_em_upd): each starts from reset.

// Every status of every command, rejected packets included.
task automatic test_statuses();
  ilx_em_hkey_t k;
  ilx_em_hkey_t other;
  int way, row;
  int rows[EM_WAYS];
  logic [3:0] reject_codes[] = '{4'd1, 4'd2, 4'd3, 4'd4, 4'd5, 4'd6, 4'd0, 4'd9, 4'hF};
  string cells[$] = '{
      "status_EM_INSERT_EM_ST_OK",
      "status_EM_INSERT_EM_ST_REPLACED",
      "status_EM_INSERT_EM_ST_TABLE_FULL",
      "status_EM_INSERT_EM_ST_ECC_ERROR",
      "status_EM_INSERT_EM_ST_BAD_COMMAND",
      "status_EM_DELETE_EM_ST_OK",
      "status_EM_DELETE_EM_ST_NOT_FOUND",
      "status_EM_DELETE_EM_ST_ECC_ERROR",
      "status_EM_DELETE_EM_ST_BAD_COMMAND",
      "status_EM_REHASH_EM_ST_OK",
      "status_EM_REHASH_EM_ST_TABLE_FULL",
      "status_EM_REHASH_EM_ST_ECC_ERROR",
      "status_EM_REHASH_EM_ST_BAD_COMMAND",
      "status_EM_FLUSH_EM_ST_OK",
      "status_EM_FLUSH_EM_ST_ECC_ERROR",
      "status_EM_FLUSH_EM_ST_BAD_COMMAND",
      "status_EM_CLEAR_ROW_EM_ST_OK",
      "status_EM_CLEAR_ROW_EM_ST_BAD_COMMAND",
      "status_EM_READ_ROW_EM_ST_OK",
      "status_EM_READ_ROW_EM_ST_BAD_COMMAND",
      "reject_EM_ST_ECC_ERROR"
  };
  int unsigned base[string];
  foreach (cells[i]) base[cells[i]] = cover_count(cells[i]);
  slot_mode = 1;
  slot_pct  = 40;

  // rejected packets: completed with the framer's status, no access
  foreach (reject_codes[i]) begin
    ilx_em_cmd_t c = blank_cmd(EM_INSERT);
    c.opcode = ilx_em_opcode_e'(reject_codes[i]);
    c.reject = EM_ST_BAD_COMMAND;
    send(c);
    c = blank_cmd(EM_INSERT);
    c.opcode = ilx_em_opcode_e'(reject_codes[i]);
    c.reject = EM_ST_ECC_ERROR;  // uncorrectable in the command FIFO
    send(c);
  end
  wait_idle();

  // insert into an empty candidate, replace with the same and a new payload, delete
  k = new_key();
  run(insert_cmd(k, 20'h12345, 12'h678));
  run(insert_cmd(k, 20'h12345, 12'h678));
  run(insert_cmd(k, 20'h54321, 12'h876));
  // a correctable word is corrected and used: replace and read find the key
  void'(model.find_key(k, way, row));
  flip_bit(way, row, 3);
  run(insert_cmd(k, 20'h0AAAA, 12'h555));
  flip_bit(way, row, 150);
  run(row_cmd(0, way, row));
  run(delete_cmd(k));
  run(delete_cmd(k));
  compare_image("insert, replace, delete");

  // probe with an uncorrectable candidate: the key not readable elsewhere
  k = new_key();
  model.rows_of(k, rows);
  make_uncorr(3, rows[3]);
  run(insert_cmd(k, 20'h1, 12'h2));
  run(delete_cmd(k));
  // the key readable in another candidate: replace and delete act on it
  other = new_key();
  run(insert_cmd(other, 20'h3, 12'h4));
  void'(model.find_key(other, way, row));
  model.rows_of(other, rows);
  make_uncorr((way + 1) % EM_WAYS, rows[(way+1)%EM_WAYS]);
  run(insert_cmd(other, 20'h5, 12'h6));
  run(delete_cmd(other));
  compare_image("probe with uncorrectable candidates");

  // row commands: uncorrectable, empty, valid, correctable
  model.rows_of(k, rows);
  run(row_cmd(0, 3, rows[3]));
  run(row_cmd(1, 3, rows[3]));
  run(row_cmd(1, 3, rows[3]));
  model.rows_of(other, rows);
  run(row_cmd(1, (way + 1) % EM_WAYS, rows[(way+1)%EM_WAYS]));
  k = new_key();
  run(insert_cmd(k, 20'h7, 12'h8));
  void'(model.find_key(k, way, row));
  flip_bit(way, row, 170);
  run(row_cmd(0, way, row));
  run(row_cmd(1, way, row));
  compare_image("row commands");

  // flush OK, flush of an empty table, flush over an uncorrectable row
  for (int i = 0; i < 40; i++) send(insert_cmd(new_key(2), 20'($urandom()), 12'($urandom())));
  wait_idle();
  run(flush_cmd(EM_KIND_IPV4, 0));
  run(flush_cmd(EM_KIND_IPV6, 12'd77));
  make_uncorr(1, 5);
  run(flush_cmd(EM_KIND_LABEL, 1));
  run(row_cmd(1, 1, 5));
  compare_image("flushes");

  // rehash: OK, an uncorrectable word in the way, then TABLE_FULL above the drain limit
  for (int i = 0; i < 60; i++) send(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
  wait_idle();
  run(rehash_cmd(4, tb_rand64() | 64'h1));
  make_uncorr(0, EM_ROWS - 1);
  run(rehash_cmd(0, tb_rand64() | 64'h1));
  run(row_cmd(1, 0, EM_ROWS - 1));
  compare_image("rehash OK and ECC_ERROR");
  fill_to(0.86);
  run(rehash_cmd(1, tb_rand64() | 64'h1));
  compare_image("rehash at 86% fill");
  // insert TABLE_FULL: fill on until the search fails
  fill_to(1.0, 4, 8, 2);
  compare_image("table full");

  foreach (cells[i])
    if (cover_count(cells[i]) == base[cells[i]]) tb_error($sformatf("not covered: %s", cells[i]));
endtask

// Placement against the model at 80-95% fill, deletes and replaces mixed in, update slots
// on a random pattern.
task automatic test_placement();
  ilx_em_hkey_t keys[$];
  slot_mode = 1;
  slot_pct  = 35;
  fill_to(0.80, 8, 16);
  while (real'(model.set_size()) < 0.93 * real'(TABLE_ROWS) && !tb_stop_request) begin
    for (int i = 0; i < 12; i++) send(insert_cmd(new_key(8), 20'($urandom()), 12'($urandom())));
    model.current_keys(keys);
    send(delete_cmd(keys[$urandom_range(keys.size()-1, 0)]));
    send(insert_cmd(keys[$urandom_range(keys.size()-1, 0)], 20'($urandom()), 12'($urandom())));
    wait_idle();
    compare_image("placement");
    if (last_rec != null && last_rec.exp.status == EM_ST_TABLE_FULL) break;
  end
  model.self_check("placement");
  tb_info($sformatf(
          "placement: %0d entries (%0.1f%%), %0d moves",
          model.set_size(),
          100.0 * real'(model.set_size()) / real'(TABLE_ROWS),
          model.total_moves
          ));
  if (model.total_moves == 0) tb_error("placement: no insert moved an entry");
endtask

// TABLE_FULL: reads counted as the reference search, nothing written, the table unchanged.
task automatic test_table_full();
  int fulls = 0;
  slot_mode = 1;
  slot_pct  = 60;
  fill_to(0.88, 4, 16);
  for (int i = 0; i < 2000 && fulls < 6 && !tb_stop_request; i++) begin
    run(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
    if (last_rec.exp.status == EM_ST_TABLE_FULL) begin
      fulls++;
      if (last_rec.model_reads < int'(EM_SEARCH)) cover_point("table_full_list_exhausted");
      else cover_point("table_full_search_limit");
      compare_image("after TABLE_FULL");
    end
  end
  tb_info($sformatf(
          "table_full: %0d TABLE_FULL at %0d entries (%0.1f%%)",
          fulls,
          model.set_size(),
          100.0 * real'(model.set_size()) / real'(TABLE_ROWS)
          ));
  if (fulls == 0) tb_error("table_full: no TABLE_FULL");
  // the table still takes deletes and inserts
  for (int i = 0; i < 20; i++) begin
    ilx_em_hkey_t keys[$];
    model.current_keys(keys);
    run(delete_cmd(keys[$urandom_range(keys.size()-1, 0)]));
    run(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
  end
  compare_image("table_full end");
endtask

// An insert whose path has at least `min_moves` moves and whose node `index` (path from
// the empty end) is read once in the search; returns 0 when none is found.
function automatic bit find_path_case(int min_moves, int index, output ilx_em_hkey_t k,
                                      output em_node_t target, output em_node_t dest);
  for (int tries = 0; tries < 3000; tries++) begin
    em_node_t path[$];
    em_node_t nodes[$];
    int moves;
    k = new_key();
    moves = model.plan(k, path, nodes);
    if (moves < min_moves || index >= path.size()) continue;
    if (em_ref_model::node_count(nodes, path[index].way, path[index].row) != 1) continue;
    target = path[index];
    dest   = path[index-1];
    return 1;
  end
  return 0;
endfunction

// Repair after damaged rows: clear them all, then re-insert the keys the host holds for
// them (another damaged candidate or a full small table may still refuse one, as the model
// says).
task automatic repair_rows(int row_keys[$], ilx_em_entry_t held[$]);
  foreach (row_keys[i]) run(row_cmd(1, row_keys[i] / EM_ROWS, row_keys[i] % EM_ROWS));
  foreach (held[i]) begin
    if (!held[i].valid) continue;
    run(insert_cmd(em_ref_model::entry_hkey(held[i]), held[i].next_hop, held[i].data));
    if (last_rec.exp.status != EM_ST_OK)
      tb_info($sformatf(
              "repair: re-insert of %s: %s",
              em_ref_model::key_str(
                  em_ref_model::entry_hkey(held[i])
              ),
              last_rec.exp.status.name()
              ));
  end
endtask

task automatic repair_row(int way, int row, ilx_em_entry_t held);
  repair_rows('{row_key(way, row)}, '{held});
endtask

// Uncorrectable re-read in mid-path: after one copy, and at the first re-read; the last two
// cases damage the payload only.
task automatic test_midpath();
  slot_mode = 1;
  slot_pct  = 50;
  fill_to(0.90, 4, 16);
  for (int n = 0; n < 6 && !tb_stop_request; n++) begin
    ilx_em_hkey_t k;
    em_node_t target, dest;
    ilx_em_entry_t held;
    bit after_copy = n % 2 == 0 && EM_SEARCH >= 64;  // a 16-row search stays at depth 2
    if (!find_path_case(after_copy ? 2 : 1, after_copy ? 2 : 1, k, target, dest)) begin
      tb_error($sformatf("midpath: no insert with a path of %0d moves", after_copy ? 2 : 1));
      break;
    end
    held = model.img[target.way][target.row];
    // key bits: the re-hash misses too; payload bits (data, next_hop): the key still
    // hashes to its row, so only the uncorrectable flag stops the copy
    model.reread_flip_bits = n >= 4 ? '{5, 20} : '{40, 41};
    next_arm_uncorr[row_key(target.way, target.row)] = 1;
    run(insert_cmd(k, 20'($urandom()), 12'($urandom())));
    if (last_rec.exp.status != EM_ST_ECC_ERROR) tb_error("midpath: the model did not stop");
    if (cover_count("armed_uncorr_applied") == 0) tb_error("midpath: the damaged row was not read");
    cover_point(after_copy ? "midpath_uncorr_after_copy" : "midpath_uncorr_first");
    compare_image("midpath ECC_ERROR");
    repair_row(target.way, target.row, held);
    run(insert_cmd(k, 20'($urandom()), 12'($urandom())));
    compare_image("midpath repaired");
  end
  model.self_check("midpath");
endtask

// A re-read that hashes elsewhere: the row holds another valid entry by then.
task automatic test_reread_elsewhere();
  slot_mode = 1;
  slot_pct  = 50;
  fill_to(0.90, 4, 16);
  for (int n = 0; n < 4 && !tb_stop_request; n++) begin
    ilx_em_hkey_t k;
    em_node_t target, dest;
    ilx_em_entry_t held, other;
    bit after_copy = n % 2 == 1 && EM_SEARCH >= 64;
    if (!find_path_case(after_copy ? 2 : 1, after_copy ? 2 : 1, k, target, dest)) begin
      tb_error("reread_elsewhere: no insert with a long enough path");
      break;
    end
    held = model.img[target.way][target.row];
    do begin
      other = held;
      other.value = em_mask_value(other.kind, tb_rand128());
    end while (model.row_of(
        em_ref_model::entry_hkey(other), dest.way
    ) == dest.row || model.present_now(
        em_ref_model::entry_hkey(other)
    ));
    next_arm_replace[row_key(target.way, target.row)] = other;
    run(insert_cmd(k, 20'($urandom()), 12'($urandom())));
    if (last_rec.exp.status != EM_ST_ECC_ERROR)
      tb_error("reread_elsewhere: the model did not stop");
    cover_point(after_copy ? "reread_elsewhere_after_copy" : "reread_elsewhere_first");
    compare_image("reread elsewhere");
    repair_row(target.way, target.row, held);
    compare_image("reread elsewhere repaired");
  end
  model.self_check("reread_elsewhere");
endtask

// Simulates the drain of way `way` on a copy of the model up to the first entry whose
// path makes a copy before the entry moves; picks node `index` of that chain, read by no
// earlier search of the drain and once in its own.
function automatic bit plan_drain_case(int way, int index, output em_node_t target);
  em_ref_model c = clone_model(model);
  bit seen[int];
  for (int r = 0; r < int'(EM_ROWS); r++) begin
    em_node_t nodes[$];
    em_node_t chain[$];
    int rows[EM_WAYS];
    int p = -1;
    int reads;
    if (c.uncorr(way, r)) return 0;
    if (!c.img[way][r].valid) continue;
    c.rows_of(em_ref_model::entry_hkey(c.img[way][r]), rows);
    for (int w = 0; w < EM_WAYS; w++)
    if (w != way) nodes.push_back('{way: w, row: rows[w], parent: -1, depth: 1});
    foreach (nodes[i])
    if (c.empty(nodes[i].way, nodes[i].row)) begin
      p = i;
      break;
    end
    if (p < 0) p = c.search(nodes, way, reads);
    if (p < 0) return 0;
    c.path_of(nodes, p, chain);
    chain.push_back('{way: way, row: r, parent: -1, depth: 0});
    // chain: empty end first, then the entries copied, (way, r) last
    if (index < chain.size() - 1 && !seen.exists(
            row_key(chain[index].way, chain[index].row)
        ) && em_ref_model::node_count(
            nodes, chain[index].way, chain[index].row
        ) == 1) begin
      target = chain[index];
      return 1;
    end
    foreach (nodes[i]) seen[row_key(nodes[i].way, nodes[i].row)] = 1;
    void'(c.execute(chain, chain.size() - 1));
    c.write_row(way, r, '0);
  end
  return 0;
endfunction

// Drains at 60% fill: every way in turn OK; an uncorrectable word in the way; uncorrectable
// search rows; uncorrectable re-reads mid-path (first re-read, after one copy).
task automatic test_drain();
  ilx_em_entry_t held;
  int damaged[$];
  ilx_em_entry_t damaged_held[$];
  slot_mode = 1;
  slot_pct  = 60;
  fill_to(0.60, 4, 16);
  for (int w = 0; w < EM_WAYS && !tb_stop_request; w++) begin
    run(rehash_cmd(w, tb_rand64() | 64'h1));
    if (last_rec.exp.status == EM_ST_OK) cover_point("rehash_ok");
    compare_image($sformatf("rehash of way %0d", w));
  end
  // an uncorrectable word in the draining way, halfway down
  for (int r = EM_ROWS / 2; r < int'(EM_ROWS); r++)
    if (model.img[2][r].valid) begin
      held = model.img[2][r];
      make_uncorr(2, r);
      run(rehash_cmd(2, tb_rand64() | 64'h1));
      if (last_rec.exp.status != EM_ST_ECC_ERROR) tb_error("drain: no ECC_ERROR in the model");
      compare_image("drain with an uncorrectable word in the way");
      repair_row(2, r, held);
      run(rehash_cmd(2, tb_rand64() | 64'h1));
      compare_image("drain after the repair");
      break;
    end
  // uncorrectable rows in the other ways: skipped by the searches
  for (int i = 0; i < 12; i++) begin
    int w = $urandom_range(EM_WAYS - 1, 1);
    int r = $urandom_range(EM_ROWS - 1, 0);
    if (model.uncorr(w, r)) continue;
    damaged.push_back(row_key(w, r));
    damaged_held.push_back(model.img[w][r]);
    make_uncorr(w, r);
  end
  run(rehash_cmd(0, tb_rand64() | 64'h1));
  compare_image("drain over uncorrectable search rows");
  repair_rows(damaged, damaged_held);
  compare_image("search rows repaired");
  // mid-path: the first re-read, then after one copy (a deeper path: fuller table, and a
  // search long enough to reach depth 3)
  for (int n = 0; n < (EM_SEARCH >= 64 ? 2 : 1) && !tb_stop_request; n++) begin
    em_node_t target;
    int way = -1;
    for (int tries = 0; tries < 4 && way < 0; tries++) begin
      for (int w = 0; w < EM_WAYS && way < 0; w++) if (plan_drain_case(w, n + 1, target)) way = w;
      if (way < 0) fill_to(0.62 + 0.03 * real'(tries), 4, 16);
    end
    if (way < 0) begin
      tb_error($sformatf("drain: no mid-path case with %0d copies before the entry", n + 1));
      continue;
    end
    held = model.img[target.way][target.row];
    next_arm_uncorr[row_key(target.way, target.row)] = 1;
    run(rehash_cmd(way, tb_rand64() | 64'h1));
    if (last_rec.exp.status != EM_ST_ECC_ERROR)
      tb_error("drain mid-path: no ECC_ERROR in the model");
    cover_point(n == 0 ? "drain_midpath_first" : "drain_midpath_after_copy");
    compare_image("drain mid-path");
    repair_row(target.way, target.row, held);
    run(rehash_cmd(way, tb_rand64() | 64'h1));
    compare_image("drain mid-path repaired");
  end
  model.self_check("drain");
endtask

// A drain that cannot succeed: TABLE_FULL partway, the moved entries in their new rows.
task automatic test_drain_fail();
  slot_mode = 1;
  slot_pct  = 70;
  fill_to(0.86, 4, 16);
  run(rehash_cmd(0, tb_rand64() | 64'h1));
  if (last_rec.exp.status != EM_ST_TABLE_FULL || last_rec.exp.data == 0)
    tb_error(
        $sformatf(
        "drain_fail: model gives %s after %0d moved", last_rec.exp.status.name(), last_rec.exp.data
        ));
  compare_image("drain TABLE_FULL");
  // the way keeps its old matrix: inserts and deletes go on as the model says
  for (int i = 0; i < 30; i++) begin
    ilx_em_hkey_t keys[$];
    model.current_keys(keys);
    send(delete_cmd(keys[$urandom_range(keys.size()-1, 0)]));
    send(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
  end
  wait_idle();
  compare_image("after the failed drain");
  model.self_check("drain_fail");
endtask

// Flushes with sparse update slots: count, filter timing, uncorrectable rows skipped.
task automatic test_flush();
  ilx_em_hkey_t keys[$];
  ilx_em_entry_t held_a, held_b;
  int row_a = -1, row_b = -1;
  slot_mode  = 2;
  slot_ratio = 5;
  fill_to(0.40, 3, 16);
  run(flush_cmd(EM_KIND_IPV6, 1));
  compare_image("flush");
  run(flush_cmd(EM_KIND_IPV6, 1));  // nothing left: count 0, still one change
  // uncorrectable rows: one of the flushed table, one of another
  for (int r = 0; r < int'(EM_ROWS) && (row_a < 0 || row_b < 0); r++) begin
    ilx_em_entry_t e = model.img[2][r];
    if (!e.valid || model.uncorr(2, r)) continue;
    if (row_a < 0 && e.kind == EM_KIND_LABEL && e.table_id == 2) row_a = r;
    else if (row_b < 0 && !(e.kind == EM_KIND_LABEL && e.table_id == 2)) row_b = r;
  end
  if (row_a < 0 || row_b < 0) tb_error("flush: no rows for the uncorrectable case");
  else begin
    held_a = model.img[2][row_a];
    held_b = model.img[2][row_b];
    make_uncorr(2, row_a);
    make_uncorr(2, row_b);
    slot_mode = 1;
    slot_pct  = 30;
    run(flush_cmd(EM_KIND_LABEL, 2));
    cover_point("flush_uncorr_skip");
    compare_image("flush over uncorrectable rows");
    run(row_cmd(1, 2, row_a));  // its key was flushed: nothing to re-insert
    repair_row(2, row_b, held_b);
    compare_image("flush repaired");
  end
  // flushes queued back to back with inserts between
  for (int i = 0; i < 3; i++) begin
    send(flush_cmd(ilx_em_kind_e'(i), 12'(i)));
    for (int j = 0; j < 5; j++) send(insert_cmd(new_key(3), 20'($urandom()), 12'($urandom())));
  end
  wait_idle();
  compare_image("flushes back to back");
  model.self_check("flush");
endtask

// Reset in mid-command: insert search, drain, seed load, flush.
task automatic test_reset();
  int n;
  slot_mode = 1;
  slot_pct  = 50;
  // mid-search: an insert whose probe rows are all full, reset after half its search reads
  fill_to(0.85, 4, 16);
  for (int tries = 0; tries < 500; tries++) begin
    em_node_t path[$];
    em_node_t nodes[$];
    ilx_em_hkey_t k = new_key();
    int moves = model.plan(k, path, nodes);
    if (moves == 0 || moves < -1) continue;  // no search: an empty or damaged probe row
    send(insert_cmd(k, 20'h1, 12'h2));
    n = 0;
    while ((active == null || active.way_reads < EM_WAYS + EM_SEARCH / 2) && n < 20000) begin
      @(posedge clk);
      n++;
    end
    cover_point("reset_mid_search");
    break;
  end
  if (cover_count("reset_mid_search") == 0) tb_error("reset: no insert that searches");
  do_reset();
  for (int i = 0; i < 20; i++) send(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
  wait_idle();
  compare_image("after reset in mid-search");
  // mid-drain
  fill_to(0.40, 4, 16);
  send(rehash_cmd(1, tb_rand64() | 64'h1));
  repeat (EM_ROWS / 2) @(posedge clk);
  cover_point("reset_mid_drain");
  do_reset();
  // mid seed load
  for (int i = 0; i < 10; i++) send(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
  wait_idle();
  n = seed_takes;
  send(rehash_cmd(2, tb_rand64() | 64'h1));
  for (int i = 0; i < 100000 && seed_takes == n; i++) @(posedge clk);
  repeat (10) @(posedge clk);
  if (seed_takes == n || !load_busy) tb_error("reset: no seed load to reset in");
  cover_point("reset_mid_seed_load");
  do_reset();
  // mid-flush, with the filter active
  fill_to(0.30, 2, 16);
  send(flush_cmd(EM_KIND_IPV4, 1));
  for (int i = 0; i < 100000 && !filter.active; i++) @(posedge clk);
  repeat (20) @(posedge clk);
  cover_point("reset_mid_flush");
  do_reset();
  for (int i = 0; i < 20; i++) send(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
  send(rehash_cmd(2, tb_rand64() | 64'h1));
  wait_idle();
  compare_image("after the resets");
endtask

// Random mix of every command, changing slot patterns and completion backpressure.
task automatic test_random();
  int flushed = 0;
  for (int batch = 0; batch < 150 && !tb_stop_request; batch++) begin
    ilx_em_hkey_t keys[$];
    slot_mode = $urandom_range(2, 0);
    slot_pct = $urandom_range(90, 10);
    slot_ratio = $urandom_range(8, 2);
    cpl_ready_pct = $urandom_range(100, 20);
    cmd_gap_pct = $urandom_range(60, 0);
    seed_ready_pct = $urandom_range(100, 10);
    model.current_keys(keys);
    for (int i = 0; i < 10; i++) begin
      int pick = $urandom_range(99, 0);
      if (pick < 55 || keys.size() == 0)
        send(insert_cmd(new_key(6), 20'($urandom()), 12'($urandom())));
      else if (pick < 70) send(delete_cmd(keys[$urandom_range(keys.size()-1, 0)]));
      else if (pick < 78)
        send(insert_cmd(keys[$urandom_range(keys.size()-1, 0)], 20'($urandom()), 12'($urandom())));
      else if (pick < 80) send(delete_cmd(new_key(6)));
      else if (pick < 86)
        send(row_cmd(pick[0], $urandom_range(EM_WAYS - 1, 0), $urandom_range(EM_ROWS - 1, 0)));
      else if (pick < 88) begin
        send(flush_cmd(ilx_em_kind_e'($urandom_range(2, 0)), 12'($urandom_range(5, 0))));
        flushed++;
      end else if (pick < 90) send(rehash_cmd($urandom_range(EM_WAYS - 1, 0), tb_rand64() | 64'h1));
      else if (pick < 93) begin
        ilx_em_cmd_t c = blank_cmd(ilx_em_opcode_e'($urandom_range(15, 0)));
        c.reject = tb_chance(80) ? EM_ST_BAD_COMMAND : EM_ST_ECC_ERROR;
        send(c);
      end else send(insert_cmd(new_key(6), 20'($urandom()), 12'($urandom())));
    end
    wait_idle();
    compare_image($sformatf("random batch %0d", batch));
  end
  model.self_check("random");
  tb_info($sformatf("random: %0d entries at the end, %0d flushes", model.set_size(), flushed));
endtask

// A key found in two readable rows at a probe (a state no command leaves; put there by the
// test): replace rewrites both, delete clears both (exact-match interface, EM_INSERT).
task automatic test_duplicate();
  slot_mode = 1;
  slot_pct  = 50;
  fill_to(0.30, 4, 16);
  // the engine's E2 assertion rightly flags the planted copy: assertions are off for the
  // probes of this test only, the testbench's checks stay on
  $assertoff;
  for (int n = 0; n < 4 && !tb_stop_request; n++) begin
    ilx_em_hkey_t k;
    int rows[EM_WAYS];
    int way, row, copy_way = -1;
    k = new_key();
    run(insert_cmd(k, 20'($urandom()), 12'($urandom())));
    void'(model.find_key(k, way, row));
    model.rows_of(k, rows);
    for (int w = 0; w < EM_WAYS; w++) if (w != way && model.empty(w, rows[w])) copy_way = w;
    if (copy_way < 0) continue;
    bank[copy_way][rows[copy_way]] = bank[way][row];
    model.write_row(copy_way, rows[copy_way], model.img[way][row]);
    cover_point("duplicate_made");
    if (n % 2 == 0) run(insert_cmd(k, 20'($urandom()), 12'($urandom())));
    run(delete_cmd(k));
    compare_image("duplicate key");
  end
  $asserton;
  if (cover_count("duplicate_made") == 0) tb_error("duplicate: no key with a free second row");
endtask

// Searches over damaged rows at 90% fill: uncorrectable rows are skipped (not expanded, not
// empty, counted as reads), correctable ones are corrected and moved as corrected.
task automatic test_search_ecc();
  int damaged[$];
  ilx_em_entry_t damaged_held[$];
  slot_mode = 1;
  slot_pct  = 50;
  fill_to(0.88, 4, 16);
  for (int i = 0; i < 60; i++) begin
    int w = $urandom_range(EM_WAYS - 1, 0);
    int r = $urandom_range(EM_ROWS - 1, 0);
    if (model.flips[w][r] != '0 || !model.img[w][r].valid) continue;
    if (i % 3 == 0) begin
      damaged.push_back(row_key(w, r));
      damaged_held.push_back(model.img[w][r]);
      make_uncorr(w, r);
    end else flip_bit(w, r, $urandom_range(EM_CODE_W - 1, 0));
  end
  for (int i = 0; i < 300 && !tb_stop_request; i++) begin
    send(insert_cmd(new_key(), 20'($urandom()), 12'($urandom())));
    if (i % 8 == 7) begin
      wait_idle();
      compare_image("inserts over damaged rows");
    end
  end
  wait_idle();
  if (cover_count("read_uncorr") == 0 || cover_count("read_corr") == 0)
    tb_error("search_ecc: no search read a damaged row");
  repair_rows(damaged, damaged_held);
  compare_image("search rows repaired");
endtask
