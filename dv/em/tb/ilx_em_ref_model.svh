// Transaction-level reference model of the exact-match block, from its interface
// specification: the table image (every row of every way, with the bit flips the testbench
// applied), the entry set S at every epoch, and each command's completion.

typedef bit [EM_HKEY_W-1:0] em_hkey_bits_t;

typedef enum int {
  ROW_CLEAN,
  ROW_CORR,
  ROW_UNCORR
} em_row_ecc_e;

typedef struct {
  epoch_t               epoch;
  bit                   present;
  logic [NH_W-1:0]      next_hop;
  logic [EM_DATA_W-1:0] data;
} em_hist_t;

typedef struct {
  bit                   hit;
  logic [NH_W-1:0]      next_hop;
  logic [EM_DATA_W-1:0] data;
} em_answer_t;

// One node of a displacement search (exact-match interface, Search and placement).
typedef struct {
  int way;
  int row;
  int parent;  // node index, -1 at level 1
  int depth;
} em_node_t;

// Expected completion of one command.
typedef struct {
  logic [3:0]        code;       // opcode field as received
  ilx_em_status_e    status;
  logic [TAG_W-1:0]  tag;
  epoch_t            epoch;
  logic [31:0]       data;
  bit                changed;
  bit                row_cmd;    // row fields are compared
  ilx_em_row_state_e row_state;
  ilx_em_entry_t     row_entry;
} em_cpl_exp_t;

// One drained entry's search list and path (`chain`, empty end first, (d, r) last).
typedef struct {
  int       row;
  em_node_t nodes[$];
  em_node_t chain[$];
} em_drain_step_t;

class em_ref_model;
  int unsigned rows_n;
  int unsigned search_max;
  ilx_em_entry_t img[EM_WAYS][];  // corrected contents (what was last written)
  logic [EM_CODE_W-1:0] flips[EM_WAYS][];  // bits flipped since the row's last write
  logic [63:0] seeds[EM_WAYS];
  ilx_em_hash_model_pkg::em_matrix_set_t matrices;
  epoch_t epoch;
  em_hist_t hist[em_hkey_bits_t][$];
  int unsigned size;  // entries in S now
  int entries[EM_NUM_KINDS];  // ENTRIES registers as the specification counts them
  // Rows that become uncorrectable between the search read and the re-read of a move
  // (index way * rows_n + row); set by a test before the command, consumed by it.
  bit reread_uncorr[int];
  int reread_flip_bits[2] = '{40, 41};  // bits flipped at that re-read (default: key value bits)
  // Details of the last insert or drain step, for tests that build cases from them.
  em_node_t last_nodes[$];
  em_node_t last_path[$];  // p (empty end) first, level-1 node last
  int last_reads;
  int total_moves;
  int drain_deep_moves;  // drained entries whose path moved other entries first
  int ecc_stops;
  int search_uncorr_reads;  // uncorrectable rows a search read and skipped
  bit log_drain;  // keep every drained entry's search in drain_steps
  em_drain_step_t drain_steps[$];
  int drain_search_skips;  // uncorrectable rows that a drain's search read and skipped
  int drain_path_len[int];  // by row of the last drain: copies of its entry's path
  int drain_search_reads[$];  // rows (way * rows_n + row) its searches read, in order

  function new(int unsigned rows_n, int unsigned search_max);
    this.rows_n = rows_n;
    this.search_max = search_max;
    foreach (img[w]) begin
      img[w]   = new[rows_n];
      flips[w] = new[rows_n];
    end
    reset();
  endfunction

  // State after reset and init: every row empty, reset seeds, epoch 0.
  function void reset();
    foreach (img[w]) begin
      foreach (img[w][r]) begin
        img[w][r]   = '0;
        flips[w][r] = '0;
      end
      set_seed(w, EM_RESET_SEED[w]);
    end
    epoch = 0;
    size  = 0;
    hist.delete();
    foreach (entries[k]) entries[k] = 0;
    reread_uncorr.delete();
  endfunction

  // An independent copy, for planning a case without changing this model.
  function em_ref_model clone();
    em_ref_model m = new(rows_n, search_max);
    m.img = img;
    m.flips = flips;
    m.seeds = seeds;
    m.matrices = matrices;
    m.epoch = epoch;
    m.hist = hist;
    m.size = size;
    m.entries = entries;
    return m;
  endfunction

  function void set_seed(int way, logic [63:0] seed);
    seeds[way] = seed;
    matrices[way] = ilx_em_hash_model_pkg::em_expand(seed);
  endfunction

  // ---------------------------------------------------------------------------
  // Keys, rows, row state
  // ---------------------------------------------------------------------------
  static function ilx_em_hkey_t make_hkey(ilx_em_kind_e kind, logic [EM_TABLE_W-1:0] table_id,
                                          logic [EM_VALUE_W-1:0] value);
    ilx_em_hkey_t k;
    k.kind = kind;
    k.table_id = table_id;
    k.value = em_mask_value(kind, value);
    return k;
  endfunction

  static function ilx_em_hkey_t entry_hkey(ilx_em_entry_t e);
    return make_hkey(e.kind, e.table_id, e.value);
  endfunction

  static function string key_str(ilx_em_hkey_t k);
    return $sformatf("kind %0d table %0d value %032h", k.kind, k.table_id, k.value);
  endfunction

  // Candidate row of k in every way, with the matrices now in force.
  function void rows_of(ilx_em_hkey_t k, output int rows[EM_WAYS]);
    ilx_em_rows_t hashed = ilx_em_hash_model_pkg::em_rows(matrices, k);
    foreach (rows[w]) rows[w] = int'(hashed[w]) & int'(rows_n - 1);
  endfunction

  function int row_of(ilx_em_hkey_t k, int way);
    int rows[EM_WAYS];
    rows_of(k, rows);
    return rows[way];
  endfunction

  function em_row_ecc_e row_ecc(int way, int row);
    int n = $countones(flips[way][row]);
    if (n == 0) return ROW_CLEAN;
    if (n == 1) return ROW_CORR;
    return ROW_UNCORR;
  endfunction

  function bit uncorr(int way, int row);
    return row_ecc(way, row) == ROW_UNCORR;
  endfunction

  function bit empty(int way, int row);
    return !uncorr(way, row) && !img[way][row].valid;
  endfunction

  function bit holds(int way, int row, ilx_em_hkey_t k);
    return !uncorr(way, row) && img[way][row].valid && entry_hkey(img[way][row]) == k;
  endfunction

  // Data bits as read without correction.
  function ilx_em_entry_t raw_entry(int way, int row);
    return img[way][row] ^ flips[way][row][EM_ENTRY_W-1:0];
  endfunction

  function void write_row(int way, int row, ilx_em_entry_t e);
    img[way][row]   = e;
    flips[way][row] = '0;
  endfunction

  // A bit flip the testbench applied to a way's macro.
  function void apply_flip(int way, int row, int bit_idx);
    flips[way][row][bit_idx] = ~flips[way][row][bit_idx];
  endfunction

  // Way and row of every readable copy of k among its candidates.
  function int find_key(ilx_em_hkey_t k, output int way, output int row);
    int rows  [EM_WAYS];
    int n = 0;
    rows_of(k, rows);
    for (int w = EM_WAYS - 1; w >= 0; w--) begin
      if (holds(w, rows[w], k)) begin
        way = w;
        row = rows[w];
        n++;
      end
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // The set S by epoch
  // ---------------------------------------------------------------------------
  function void note_change(ilx_em_hkey_t k, bit present, logic [NH_W-1:0] next_hop,
                            logic [EM_DATA_W-1:0] data);
    em_hist_t h;
    bit was = hist.exists(em_hkey_bits_t'(k)) && hist[em_hkey_bits_t'(k)][$].present;
    size = size + int'(present) - int'(was);
    h.epoch = epoch;
    h.present = present;
    h.next_hop = present ? next_hop : '0;
    h.data = present ? data : '0;
    hist[em_hkey_bits_t'(k)].push_back(h);
  endfunction

  // Answer of S at epoch e for hash key k.
  function em_answer_t answer(ilx_em_hkey_t k, epoch_t e);
    em_answer_t a = '{hit: 0, next_hop: '0, data: '0};
    em_hkey_bits_t kb = em_hkey_bits_t'(k);
    if (!hist.exists(kb)) return a;
    for (int i = hist[kb].size() - 1; i >= 0; i--) begin
      if (hist[kb][i].epoch <= e) begin
        a.hit = hist[kb][i].present;
        a.next_hop = hist[kb][i].next_hop;
        a.data = hist[kb][i].data;
        return a;
      end
    end
    return a;
  endfunction

  function bit present_now(ilx_em_hkey_t k);
    return answer(k, epoch).hit;
  endfunction

  // Keys of S at the current epoch.
  function void current_keys(ref ilx_em_hkey_t keys[$]);
    keys.delete();
    foreach (hist[kb]) if (hist[kb][$].present) keys.push_back(ilx_em_hkey_t'(kb));
  endfunction

  function int unsigned set_size();
    return size;
  endfunction

  function int unsigned valid_rows(int way = -1);
    int unsigned n = 0;
    foreach (img[w]) begin
      if (way >= 0 && w != way) continue;
      foreach (img[w][r]) if (img[w][r].valid) n++;
    end
    return n;
  endfunction

  // Model self-check: every key of S sits at one of its candidate rows, every valid
  // readable row holds a key of S with its payload.
  function void self_check(string where);
    ilx_em_hkey_t keys[$];
    int way, row;
    current_keys(keys);
    foreach (keys[i]) begin
      int rows[EM_WAYS];
      bit found = 0;
      rows_of(keys[i], rows);
      foreach (rows[w])
      if (img[w][rows[w]].valid && entry_hkey(img[w][rows[w]]) == keys[i]) found = 1;
      if (!found)
        tb_error($sformatf("model (%s): %s of S at no candidate row", where, key_str(keys[i])));
    end
    foreach (img[w])
    foreach (img[w][r]) begin
      em_answer_t a;
      if (!img[w][r].valid || uncorr(w, r)) continue;
      a = answer(entry_hkey(img[w][r]), epoch);
      if (!a.hit || a.next_hop != img[w][r].next_hop || a.data != img[w][r].data)
        tb_error($sformatf(
                 "model (%s): row %0d.%0d holds %s, not in S so",
                 where,
                 w,
                 r,
                 key_str(
                     entry_hkey(img[w][r])
                 )
                 ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  function em_cpl_exp_t base_cpl(logic [3:0] code, logic [TAG_W-1:0] tag);
    em_cpl_exp_t c;
    c.code = code;
    c.status = EM_ST_OK;
    c.tag = tag;
    c.epoch = epoch;
    c.data = '0;
    c.changed = 0;
    c.row_cmd = 0;
    c.row_state = EM_ROW_EMPTY;
    c.row_entry = '0;
    return c;
  endfunction

  static function logic [31:0] place_data(int way, int row, int moves);
    logic [31:0] d = '0;
    d[13:0]  = 14'(row);
    d[16:14] = 3'(way);
    d[23:20] = 4'(moves);
    return d;
  endfunction

  // A packet the framer rejects, or a field error: nothing done.
  function em_cpl_exp_t bad(logic [3:0] code, logic [TAG_W-1:0] tag);
    em_cpl_exp_t c = base_cpl(code, tag);
    c.status = EM_ST_BAD_COMMAND;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Search (reference order) and path execution
  // ---------------------------------------------------------------------------
  // Whether (way, row) equals node n or one of its ancestors.
  function bit in_chain(ref em_node_t nodes[$], int n, int way, int row);
    for (int i = n; i >= 0; i = nodes[i].parent)
    if (nodes[i].way == way && nodes[i].row == row) return 1;
    return 0;
  endfunction

  // Breadth-first search from the level-1 nodes already in `nodes` (read by the probe);
  // never enters way `excluded` (-1: none). Returns the index of the empty node or -1
  // (TABLE_FULL); `reads` is the number of rows the search read.
  function int search(ref em_node_t nodes[$], input int excluded, output int reads);
    int i = 0;
    reads = 0;
    while (i < nodes.size()) begin
      em_node_t n = nodes[i];
      if (n.depth > 1) begin
        reads++;
        if (excluded >= 0) drain_search_reads.push_back(n.way * rows_n + n.row);
        if (empty(n.way, n.row)) return i;
        if (reads == int'(search_max)) return -1;
        if (uncorr(n.way, n.row)) begin
          search_uncorr_reads++;
          if (excluded >= 0) drain_search_skips++;
          i++;
          continue;
        end
      end else if (uncorr(n.way, n.row)) begin
        search_uncorr_reads++;
        i++;  // a drain's uncorrectable level-1 row is kept but not expanded
        continue;
      end
      if (n.depth < EM_MAX_DEPTH) begin
        int rows[EM_WAYS];
        rows_of(entry_hkey(img[n.way][n.row]), rows);
        for (int w2 = 0; w2 < EM_WAYS; w2++) begin
          em_node_t c;
          if (w2 == n.way || w2 == excluded) continue;
          if (in_chain(nodes, i, w2, rows[w2])) continue;
          c.way = w2;
          c.row = rows[w2];
          c.parent = i;
          c.depth = n.depth + 1;
          nodes.push_back(c);
        end
      end
      i++;
    end
    return -1;
  endfunction

  // Node chain from the empty node back to level 1.
  function void path_of(ref em_node_t nodes[$], input int p, ref em_node_t path[$]);
    path.delete();
    for (int i = p; i >= 0; i = nodes[i].parent) path.push_back(nodes[i]);
  endfunction

  // A move's re-read: the entry must be readable, valid and hash to the destination row.
  function bit reread_ok(em_node_t src, em_node_t dst);
    int key = src.way * rows_n + src.row;
    if (reread_uncorr.exists(key)) begin
      // The testbench flips two bits of this row after the search read it.
      apply_flip(src.way, src.row, reread_flip_bits[0]);
      apply_flip(src.way, src.row, reread_flip_bits[1]);
      reread_uncorr.delete(key);
    end
    if (uncorr(src.way, src.row) || !img[src.way][src.row].valid) return 0;
    return row_of(entry_hkey(img[src.way][src.row]), dst.way) == dst.row;
  endfunction

  // Copies along `chain` (chain[0] the empty end): chain[i] into chain[i-1] for i = 1 ..
  // last. A failed re-read clears the source of the copy just made (its copy holds the
  // entry) and stops; returns the index of the failed node or -1. With `scanned_last` (a
  // drain) the last node is copied as the scan read it, with no re-read: only clears write
  // the drained way.
  function int execute(ref em_node_t chain[$], input int last, input bit scanned_last = 0);
    for (int i = 1; i <= last; i++) begin
      if (scanned_last && i == last) begin
        int key = chain[i].way * rows_n + chain[i].row;
        if (reread_uncorr.exists(key)) begin
          // Flipped after the scan read: the scanned entry is copied, then the row cleared.
          apply_flip(chain[i].way, chain[i].row, reread_flip_bits[0]);
          apply_flip(chain[i].way, chain[i].row, reread_flip_bits[1]);
          reread_uncorr.delete(key);
        end
      end else if (!reread_ok(chain[i], chain[i-1])) begin
        if (i >= 2) write_row(chain[i-1].way, chain[i-1].row, '0);
        ecc_stops++;
        return i;
      end
      write_row(chain[i-1].way, chain[i-1].row, img[chain[i].way][chain[i].row]);
    end
    return -1;
  endfunction

  // Where an insert of k would go, without changing anything: -3 present, -2 a probe
  // uncorrectable, -1 TABLE_FULL, else the moves of its path; `path` from the empty end,
  // `nodes` the search list.
  function int plan(ilx_em_hkey_t k, ref em_node_t path[$], ref em_node_t nodes[$]);
    int rows[EM_WAYS];
    int reads, p;
    path.delete();
    nodes.delete();
    rows_of(k, rows);
    foreach (rows[w]) if (holds(w, rows[w], k)) return -3;
    foreach (rows[w]) if (uncorr(w, rows[w])) return -2;
    foreach (rows[w])
    if (empty(w, rows[w])) begin
      path.push_back('{way: w, row: rows[w], parent: -1, depth: 1});
      return 0;
    end
    for (int w = 0; w < EM_WAYS; w++)
    nodes.push_back('{way: w, row: rows[w], parent: -1, depth: 1});
    p = search(nodes, -1, reads);
    if (p < 0) return -1;
    path_of(nodes, p, path);
    return path.size() - 1;
  endfunction

  // How many nodes of a search list sit at (way, row).
  static function int node_count(ref em_node_t nodes[$], input int way, input int row);
    int n = 0;
    foreach (nodes[i]) if (nodes[i].way == way && nodes[i].row == row) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function em_cpl_exp_t insert(logic [TAG_W-1:0] tag, ilx_em_kind_e kind,
                               logic [EM_TABLE_W-1:0] table_id, logic [EM_VALUE_W-1:0] value,
                               logic [NH_W-1:0] next_hop, logic [EM_DATA_W-1:0] data);
    em_cpl_exp_t c = base_cpl(EM_INSERT, tag);
    ilx_em_hkey_t k;
    ilx_em_entry_t e;
    int rows[EM_WAYS];
    int found_way = -1, uncorr_way = -1, empty_way = -1;
    bit same = 1;
    last_nodes.delete();
    last_path.delete();
    last_reads = 0;
    if (kind == EM_KIND_RESERVED) return bad(EM_INSERT, tag);
    k = make_hkey(kind, table_id, value);
    e = '{
        valid: 1'b1,
        kind: kind,
        table_id: table_id,
        value: k.value,
        next_hop: next_hop,
        data: data
    };
    rows_of(k, rows);
    for (int w = EM_WAYS - 1; w >= 0; w--) begin
      if (holds(w, rows[w], k)) begin
        found_way = w;
        if (img[w][rows[w]].next_hop != next_hop || img[w][rows[w]].data != data) same = 0;
      end
      if (uncorr(w, rows[w])) uncorr_way = w;
      if (empty(w, rows[w])) empty_way = w;
    end
    if (found_way >= 0) begin
      c.status = EM_ST_REPLACED;
      c.data   = place_data(found_way, rows[found_way], 0);
      if (!same) begin
        for (int w = 0; w < EM_WAYS; w++) if (holds(w, rows[w], k)) write_row(w, rows[w], e);
        epoch++;
        note_change(k, 1, next_hop, data);
        c.changed = 1;
      end
      c.epoch = epoch;
      return c;
    end
    if (uncorr_way >= 0) begin
      c.status = EM_ST_ECC_ERROR;
      c.data   = place_data(uncorr_way, rows[uncorr_way], 0);
      return c;
    end
    if (empty_way >= 0) begin
      write_row(empty_way, rows[empty_way], e);
      c.data = place_data(empty_way, rows[empty_way], 0);
    end else begin
      int p;
      int failed;
      for (int w = 0; w < EM_WAYS; w++)
      last_nodes.push_back('{way: w, row: rows[w], parent: -1, depth: 1});
      p = search(last_nodes, -1, last_reads);
      if (p < 0) begin
        c.status = EM_ST_TABLE_FULL;
        c.data   = 32'(last_reads);
        return c;
      end
      path_of(last_nodes, p, last_path);
      failed = execute(last_path, last_path.size() - 1);
      if (failed >= 0) begin
        c.status = EM_ST_ECC_ERROR;
        c.data   = place_data(last_path[failed].way, last_path[failed].row, 0);
        return c;
      end
      write_row(last_path[$].way, last_path[$].row, e);
      c.data = place_data(last_path[$].way, last_path[$].row, last_path.size() - 1);
      total_moves += last_path.size() - 1;
    end
    epoch++;
    note_change(k, 1, next_hop, data);
    entries[kind]++;
    c.changed = 1;
    c.epoch   = epoch;
    return c;
  endfunction

  function em_cpl_exp_t delete_key(logic [TAG_W-1:0] tag, ilx_em_kind_e kind,
                                   logic [EM_TABLE_W-1:0] table_id, logic [EM_VALUE_W-1:0] value);
    em_cpl_exp_t c = base_cpl(EM_DELETE, tag);
    ilx_em_hkey_t k;
    int rows[EM_WAYS];
    int found_way = -1, uncorr_way = -1;
    if (kind == EM_KIND_RESERVED) return bad(EM_DELETE, tag);
    k = make_hkey(kind, table_id, value);
    rows_of(k, rows);
    for (int w = EM_WAYS - 1; w >= 0; w--) begin
      if (holds(w, rows[w], k)) found_way = w;
      if (uncorr(w, rows[w])) uncorr_way = w;
    end
    if (found_way >= 0) begin
      c.data = place_data(found_way, rows[found_way], 0);
      for (int w = 0; w < EM_WAYS; w++) if (holds(w, rows[w], k)) write_row(w, rows[w], '0);
      epoch++;
      note_change(k, 0, '0, '0);
      entries[kind]--;
      c.changed = 1;
      c.epoch   = epoch;
    end else if (uncorr_way >= 0) begin
      c.status = EM_ST_ECC_ERROR;
      c.data   = place_data(uncorr_way, rows[uncorr_way], 0);
    end else begin
      c.status = EM_ST_NOT_FOUND;
    end
    return c;
  endfunction

  // Drain of way d, then its new matrix. Each entry goes to its lowest empty candidate in
  // the other ways, else along a search that never enters way d.
  function em_cpl_exp_t rehash(logic [TAG_W-1:0] tag, int way, logic [63:0] seed);
    em_cpl_exp_t c = base_cpl(EM_REHASH, tag);
    int moved = 0;
    if (way >= EM_WAYS || seed == 0) return bad(EM_REHASH, tag);
    drain_path_len.delete();
    drain_search_reads.delete();
    for (int r = 0; r < int'(rows_n); r++) begin
      em_node_t nodes[$];
      em_node_t chain[$];
      int rows[EM_WAYS];
      int p = -1;
      int failed;
      if (uncorr(way, r)) begin
        c.status = EM_ST_ECC_ERROR;
        c.data   = 32'(moved);
        return c;
      end
      if (!img[way][r].valid) continue;
      rows_of(entry_hkey(img[way][r]), rows);
      for (int w = 0; w < EM_WAYS; w++) begin
        if (w == way) continue;
        nodes.push_back('{way: w, row: rows[w], parent: -1, depth: 1});
      end
      foreach (nodes[i]) begin
        if (empty(nodes[i].way, nodes[i].row)) begin
          p = i;
          break;
        end
      end
      last_reads = 0;
      if (p < 0) p = search(nodes, way, last_reads);
      if (p < 0) begin
        last_nodes = nodes;
        c.status = EM_ST_TABLE_FULL;
        c.data = 32'(moved);
        return c;
      end
      path_of(nodes, p, chain);
      chain.push_back('{way: way, row: r, parent: -1, depth: 0});
      if (log_drain) drain_steps.push_back('{row: r, nodes: nodes, chain: chain});
      drain_path_len[r] = chain.size() - 1;
      failed = execute(chain, chain.size() - 1, 1);
      if (failed >= 0) begin
        last_nodes = nodes;
        last_path = chain;
        c.status = EM_ST_ECC_ERROR;
        c.data = 32'(moved);
        return c;
      end
      write_row(way, r, '0);
      total_moves += chain.size() - 2;
      if (chain.size() > 2) drain_deep_moves++;
      moved++;
    end
    set_seed(way, seed);
    c.data = 32'(moved);
    return c;
  endfunction

  function em_cpl_exp_t flush(logic [TAG_W-1:0] tag, ilx_em_kind_e kind,
                              logic [EM_TABLE_W-1:0] table_id);
    em_cpl_exp_t c = base_cpl(EM_FLUSH, tag);
    ilx_em_hkey_t keys[$];
    int unsigned cleared = 0, skipped = 0;
    if (kind == EM_KIND_RESERVED) return bad(EM_FLUSH, tag);
    epoch++;
    current_keys(keys);
    foreach (keys[i])
    if (keys[i].kind == kind && keys[i].table_id == table_id) note_change(keys[i], 0, '0, '0);
    foreach (img[w])
    foreach (img[w][r]) begin
      if (uncorr(w, r)) begin
        skipped++;
      end else if (img[w][r].valid && img[w][r].kind == kind && img[w][r].table_id == table_id)
      begin
        write_row(w, r, '0);
        cleared++;
      end
    end
    entries[kind] -= cleared;
    c.status = skipped != 0 ? EM_ST_ECC_ERROR : EM_ST_OK;
    c.data[16:0] = 17'(cleared);
    c.data[31:17] = skipped > 32767 ? 15'h7FFF : 15'(skipped);
    c.changed = 1;
    c.epoch = epoch;
    return c;
  endfunction

  // EM_CLEAR_ROW (clear = 1) and EM_READ_ROW.
  function em_cpl_exp_t row_cmd(logic [TAG_W-1:0] tag, bit clear, int way, int row);
    em_cpl_exp_t c = base_cpl(clear ? EM_CLEAR_ROW : EM_READ_ROW, tag);
    if (way >= EM_WAYS || row >= int'(rows_n)) return bad(c.code, tag);
    c.row_cmd = 1;
    if (uncorr(way, row)) begin
      c.row_state = EM_ROW_UNCORR;
      c.row_entry = raw_entry(way, row);
    end else if (img[way][row].valid) begin
      c.row_state = EM_ROW_VALID;
      c.row_entry = img[way][row];
    end else begin
      c.row_state = EM_ROW_EMPTY;
    end
    c.data[11:0]  = c.row_entry.data;
    c.data[13:12] = c.row_state;
    c.data[16:14] = 3'(way);
    if (clear && c.row_state != EM_ROW_EMPTY) begin
      ilx_em_entry_t held = img[way][row];
      epoch++;
      if (held.valid && present_now(entry_hkey(held))) note_change(entry_hkey(held), 0, '0, '0);
      if (c.row_state == EM_ROW_VALID) entries[held.kind]--;
      else if (c.row_entry.valid && c.row_entry.kind != EM_KIND_RESERVED)
        entries[c.row_entry.kind]--;
      write_row(way, row, '0);
      c.changed = 1;
      c.epoch   = epoch;
    end
    return c;
  endfunction
endclass
