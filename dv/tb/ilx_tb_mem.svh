// Write-invariant monitor: no VRF, node or result word is written while a key in flight can
// reach it, except the granted visible write (followed by the epoch increment). Writes are
// seen at the SRAM macro ports (taps bound into the macro models), reassembled into
// codewords by the tiling of the Ilex-LPM interface, and kept in a shadow copy from
// which every table is walked again after each visible write.

localparam int unsigned MEM_VRF = LEVELS;  // shadow bank ids: 0..10 node, 11 VRF, 12 result
localparam int unsigned MEM_RESULT = LEVELS + 1;
localparam int unsigned MEM_BANKS = LEVELS + 2;
localparam int unsigned KEY_READ_WINDOW = KEY_TO_RESULT_LAT - 1;  // accept .. last table read

class ilx_mem_bank;
  string path;  // wrapper instance
  int unsigned macro_depth;
  int unsigned macro_width;
  logic [NODE_DATA_W-1:0] data[int unsigned];  // data bits of every word written
  bit reach_now[int unsigned];
  epoch_t reach_until[int unsigned];  // last epoch in which the word was reachable
  logic [12:0] owner[int unsigned];  // table {vrf, af} that reaches the word
endclass

// Words one table reaches, as found by the last walk.
class ilx_trie_words;
  int unsigned bank[$];
  int unsigned addr[$];
endclass

// One macro write, collected by a tap.
typedef struct {
  int unsigned macro_id;
  int unsigned addr;
  logic [255:0] wdata;
  time t;
} ilx_mem_wr_t;

typedef struct {
  string path;
  string ram_path;
  int unsigned tile_row;
  int unsigned tile_col;
  int unsigned depth;
  int unsigned width;
} ilx_macro_t;

typedef struct {
  int unsigned bank;
  int unsigned addr;
  longint unsigned cycle;
  epoch_t epoch;
} ilx_vis_wr_t;

class ilx_mem_mon;
  ilx_macro_t macros[$];
  int macro_bank[$];  // shadow bank of each macro, -1 when not a route RAM
  ilx_mem_wr_t writes[$];
  ilx_mem_bank banks[MEM_BANKS];
  bit mapped;
  bit enabled;  // set after init; cleared by tests that corrupt memory on purpose
  longint unsigned n_writes;
  longint unsigned n_visible;
  longint unsigned n_walks;
  // keys accepted in the last KEY_READ_WINDOW cycles with their entry epochs
  longint unsigned key_cycle[$];
  epoch_t key_epoch[$];
  ilx_vis_wr_t candidates[$];  // writes to reachable words awaiting the epoch increment
  epoch_t epoch_seen;
  ilx_trie_words tries[logic [12:0]];
  bit reported_unwritten;
  // Writes into one address range of one bank, with the oldest entry epoch of a key then in
  // flight ('1 when none): tests that time the reuse of a block read them.
  int watch_bank = -1;
  int unsigned watch_lo;
  int unsigned watch_hi;
  longint unsigned watch_cycle[$];
  int unsigned watch_addr[$];
  epoch_t watch_oldest[$];

  static function int find_text(string text, string pattern, int from);
    for (int i = from; i + pattern.len() <= text.len(); i++)
    if (text.substr(i, i + pattern.len() - 1) == pattern) return i;
    return -1;
  endfunction

  function int unsigned register_macro(string tap_path, int unsigned depth, int unsigned width);
    ilx_macro_t m;
    int row_at;
    int col_at;
    int close_at;
    m.path = tap_path;
    m.depth = depth;
    m.width = width;
    m.ram_path = "";
    row_at = find_text(tap_path, ".g_tile_row[", 0);
    col_at = find_text(tap_path, ".g_tile_col[", 0);
    if (row_at >= 0 && col_at > row_at) begin
      m.ram_path = tap_path.substr(0, row_at - 1);
      close_at   = find_text(tap_path, "]", row_at);
      m.tile_row = tap_path.substr(row_at + 12, close_at - 1).atoi();
      close_at   = find_text(tap_path, "]", col_at);
      m.tile_col = tap_path.substr(col_at + 12, close_at - 1).atoi();
    end
    macros.push_back(m);
    return macros.size() - 1;
  endfunction

  function void record(int unsigned id, int unsigned addr, logic [255:0] wdata);
    ilx_mem_wr_t w;
    if (!enabled) return;
    w.macro_id = id;
    w.addr = addr;
    w.wdata = wdata;
    w.t = $time;
    writes.push_back(w);
  endfunction

  // Route RAMs are told apart by wrapper name: a VRF table, eleven node banks (level = last
  // index in the path) and a result bank, all inside the lookup pipe.
  function void map_banks();
    int level;
    int open_at;
    int close_at;
    string p;
    string lp;
    foreach (macros[i]) begin
      macro_bank.push_back(-1);
      p  = macros[i].ram_path;
      lp = p.tolower();
      if (find_text(lp, "u_lpm_pipe", 0) < 0 || find_text(lp, "fifo", 0) >= 0) continue;
      if (find_text(lp, "vrf", 0) >= 0) macro_bank[i] = MEM_VRF;
      else if (find_text(lp, "result", 0) >= 0) macro_bank[i] = MEM_RESULT;
      else if (find_text(lp, "node", 0) >= 0) begin
        level = -1;
        for (int k = p.len() - 1; k >= 0; k--)
        if (p.substr(k, k) == "]") begin
          close_at = k;
          open_at  = find_text(p, "[", 0);
          for (int j = k; j >= 0; j--)
          if (p.substr(j, j) == "[") begin
            open_at = j;
            break;
          end
          level = p.substr(open_at + 1, close_at - 1).atoi();
          break;
        end
        if (level >= 0 && level < LEVELS) macro_bank[i] = level;
      end
      if (macro_bank[i] >= 0) begin
        int b = macro_bank[i];
        if (banks[b] == null) begin
          banks[b] = new();
          banks[b].path = p;
          banks[b].macro_depth = macros[i].depth;
          banks[b].macro_width = macros[i].width;
        end else if (banks[b].path != p) begin
          tb_error($sformatf(
                   "write monitor: RAMs %s and %s both map to bank %0d", banks[b].path, p, b));
        end
      end
    end
    mapped = 1;
    for (int b = 0; b < MEM_BANKS; b++)
    if (banks[b] == null) begin
      mapped = 0;
      tb_error($sformatf("write monitor: no macro-based RAM found for route bank %0d", b));
    end
    if (!mapped) foreach (macros[i]) tb_info($sformatf("  macro %s", macros[i].path));
  endfunction

  function void reset();
    writes.delete();
    key_cycle.delete();
    key_epoch.delete();
    candidates.delete();
    tries.delete();
    epoch_seen = 0;
    for (int b = 0; b < MEM_BANKS; b++)
    if (banks[b] != null) begin
      banks[b].data.delete();
      banks[b].reach_now.delete();
      banks[b].reach_until.delete();
      banks[b].owner.delete();
    end
  endfunction

  function void on_accept(epoch_t e);
    key_cycle.push_back(tb_cycle);
    key_epoch.push_back(e);
  endfunction

  function epoch_t min_inflight_epoch(output bit any);
    epoch_t m = '1;
    any = 0;
    while (key_cycle.size() != 0 && key_cycle[0] + KEY_READ_WINDOW < tb_cycle) begin
      void'(key_cycle.pop_front());
      void'(key_epoch.pop_front());
    end
    foreach (key_epoch[i])
    if (key_epoch[i] < m) begin
      m   = key_epoch[i];
      any = 1;
    end
    return m;
  endfunction

  // Data bits of the table word in `bank` at `addr` from the shadow (0 if never written).
  function bit get(int unsigned bank, int unsigned addr, output logic [NODE_DATA_W-1:0] d);
    d = '0;
    if (!banks[bank].data.exists(addr)) return 0;
    d = banks[bank].data[addr];
    return 1;
  endfunction

  function void mark(logic [12:0] t, int unsigned bank, int unsigned addr);
    banks[bank].reach_now[addr] = 1;
    banks[bank].owner[addr] = t;
    tries[t].bank.push_back(bank);
    tries[t].addr.push_back(addr);
    if (!banks[bank].data.exists(addr) && !reported_unwritten) begin
      reported_unwritten = 1;
      tb_error($sformatf(
               "table {vrf,af} %0h reaches bank %0d word %0d, never written", t, bank, addr));
    end
  endfunction

  function int unsigned popcount(logic [127:0] v);
    int unsigned n = 0;
    for (int i = 0; i < 128; i++) n += v[i];
    return n;
  endfunction

  function void walk_node(logic [12:0] t, int unsigned level, int unsigned addr);
    logic [NODE_DATA_W-1:0] d;
    ilx_node_t n;
    int unsigned m;
    int unsigned kids;
    mark(t, level, addr);
    void'(get(level, addr, d));
    n = ilx_node_t'(d);
    m = popcount(128'(n.int_bitmap));
    for (int unsigned i = 0; i < (m + 3) / 4; i++) mark(t, MEM_RESULT, int'(n.result_base) | i);
    kids = popcount(128'(n.ext_bitmap));
    if (kids != 0 && level + 1 < (t[0] ? LEVELS : V4_LEVELS))
      for (int unsigned j = 0; j < kids; j++) walk_node(t, level + 1, int'(n.child_base) | j);
  endfunction

  // Walk table t again after a visible write that became epoch e.
  function void rewalk(logic [12:0] t, epoch_t e);
    logic [NODE_DATA_W-1:0] d;
    ilx_vrf_entry_t v;
    ilx_trie_words old;
    n_walks++;
    if (tries.exists(t)) begin
      old = tries[t];
      foreach (old.bank[i]) begin
        banks[old.bank[i]].reach_now[old.addr[i]]   = 0;
        banks[old.bank[i]].reach_until[old.addr[i]] = e - 1;
      end
    end
    tries[t] = new();
    if (!get(MEM_VRF, int'(t), d)) return;
    v = ilx_vrf_entry_t'(d[VRF_DATA_W-1:0]);
    if (v.root_valid) walk_node(t, 0, int'(v.root_ptr));
  endfunction

  // Table t can no longer be walked by any key (its VRF entry was made unreadable long
  // enough ago): its words are no longer reachable.
  function void forget(logic [12:0] t);
    if (!tries.exists(t)) return;
    foreach (tries[t].bank[i]) begin
      banks[tries[t].bank[i]].reach_now[tries[t].addr[i]] = 0;
      banks[tries[t].bank[i]].reach_until.delete(tries[t].addr[i]);
    end
    tries.delete(t);
  endfunction

  // Codeword of one logical write: columns of one tile row written at the same time.
  function void flush_writes();
    time now = $time;
    while (writes.size() != 0 && writes[0].t < now) begin
      ilx_mem_wr_t w0 = writes.pop_front();
      int b = macro_bank[w0.macro_id];
      logic [511:0] code = '0;
      int unsigned word;
      if (b < 0) continue;
      word = macros[w0.macro_id].tile_row * macros[w0.macro_id].depth + w0.addr;
      code |= 512'(w0.wdata) << (macros[w0.macro_id].tile_col * macros[w0.macro_id].width);
      while (writes.size() != 0 && writes[0].t == w0.t && macro_bank[writes[0].macro_id] == b &&
             macros[writes[0].macro_id].tile_row == macros[w0.macro_id].tile_row) begin
        ilx_mem_wr_t w = writes.pop_front();
        code |= 512'(w.wdata) << (macros[w.macro_id].tile_col * macros[w.macro_id].width);
      end
      check_write(b, word, code[NODE_DATA_W-1:0]);
    end
  endfunction

  function void check_write(int unsigned b, int unsigned addr, logic [NODE_DATA_W-1:0] d);
    bit any;
    epoch_t m;
    ilx_vis_wr_t vw;
    n_writes++;
    if (int'(b) == watch_bank && addr >= watch_lo && addr <= watch_hi) begin
      m = min_inflight_epoch(any);
      watch_cycle.push_back(tb_cycle);
      watch_addr.push_back(addr);
      watch_oldest.push_back(any ? m : '1);
    end
    if (b == MEM_VRF) d = NODE_DATA_W'(d[VRF_DATA_W-1:0]);
    else if (b == MEM_RESULT) d = NODE_DATA_W'(d[RESULT_DATA_W-1:0]);
    banks[b].data[addr] = d;
    if (b == MEM_VRF || (banks[b].reach_now.exists(addr) && banks[b].reach_now[addr])) begin
      if (b == MEM_RESULT) begin
        tb_error($sformatf("result word %0d rewritten while reachable", addr));
        return;
      end
      // In-place rewrite: must be the visible write, the epoch increments right after.
      vw.bank  = b;
      vw.addr  = addr;
      vw.cycle = tb_cycle;
      vw.epoch = epoch_seen;
      candidates.push_back(vw);
      if (candidates.size() > 1)
        tb_error($sformatf(
                 "bank %0d word %0d rewritten in place while another visible write (bank %0d word %0d) awaits its epoch",
                 b,
                 addr,
                 candidates[0].bank,
                 candidates[0].addr
                 ));
      return;
    end
    if (!banks[b].reach_until.exists(addr)) return;  // never reachable
    m = min_inflight_epoch(any);
    if (any && banks[b].reach_until[addr] >= m)
      tb_error($sformatf(
               "bank %0d word %0d written while a key of epoch %0d can still reach it (reachable until epoch %0d)",
               b,
               addr,
               m,
               banks[b].reach_until[addr]
               ));
  endfunction

  // Called every cycle with the epoch the top shows.
  function void tick(epoch_t e);
    if (!enabled || !mapped) begin
      epoch_seen = e;
      return;
    end
    flush_writes();
    if (e != epoch_seen) begin
      if (e != epoch_seen + 1)
        tb_error($sformatf("epoch went from %0d to %0d in one cycle", epoch_seen, e));
      n_visible++;
      if (candidates.size() != 0) begin
        ilx_vis_wr_t vw = candidates.pop_front();
        logic [12:0] t;
        if (vw.bank == MEM_VRF) t = 13'(vw.addr);
        else t = banks[vw.bank].owner[vw.addr];
        rewalk(t, e);
      end
      // Visible write of an ACL root or an unreachable word: nothing to walk.
      epoch_seen = e;
    end
    foreach (candidates[i])
    if (tb_cycle > candidates[i].cycle + 4) begin
      tb_error($sformatf(
               "bank %0d word %0d rewritten while reachable, no epoch increment followed",
               candidates[i].bank,
               candidates[i].addr
               ));
      candidates.delete(i);
      break;
    end
  endfunction
endclass

ilx_mem_mon mem_mon = new();

// RAM access log: reads and writes at the macro ports of the RAMs a test watches (by wrapper
// path as ilx_sram_fault_pkg names it), put together into codewords of the wrapper's words
// by the tiling of the Ilex-LPM interface (SRAM macros).
typedef struct {
  time t;
  longint unsigned cycle;
  bit write;
  int unsigned word;
  logic [511:0] code;  // writes: codeword {check, data}
} ilx_ram_access_t;

bit ram_log_any;  // some RAM is watched: the taps test it first, a plain bit, every edge

class ilx_ram_log;
  ilx_macro_t macros[$];
  bit watched[$];  // per macro
  ilx_ram_access_t raw[$];
  int unsigned raw_macro[$];

  function int unsigned register_macro(string tap_path, int unsigned depth, int unsigned width);
    ilx_macro_t m;
    int row_at;
    int col_at;
    int close_at;
    m.path = tap_path;
    m.depth = depth;
    m.width = width;
    m.ram_path = "";
    m.tile_row = 0;
    m.tile_col = 0;
    row_at = ilx_mem_mon::find_text(tap_path, ".g_tile_row[", 0);
    col_at = ilx_mem_mon::find_text(tap_path, ".g_tile_col[", 0);
    if (row_at >= 0 && col_at > row_at) begin
      m.ram_path = tap_path.substr(0, row_at - 1);
      if (m.ram_path.len() > 9 && m.ram_path.substr(
              m.ram_path.len() - 9, m.ram_path.len() - 1
          ) == ".g_macros")
        m.ram_path = m.ram_path.substr(0, m.ram_path.len() - 10);
      close_at   = ilx_mem_mon::find_text(tap_path, "]", row_at);
      m.tile_row = tap_path.substr(row_at + 12, close_at - 1).atoi();
      close_at   = ilx_mem_mon::find_text(tap_path, "]", col_at);
      m.tile_col = tap_path.substr(col_at + 12, close_at - 1).atoi();
    end
    macros.push_back(m);
    watched.push_back(0);
    return macros.size() - 1;
  endfunction

  // A flop array (one tile), registered by its hook with the wrapper's path.
  function int unsigned register_flops(string ram_path, int unsigned depth, int unsigned width);
    ilx_macro_t m;
    m.path = ram_path;
    m.ram_path = ram_path;
    m.depth = depth;
    m.width = width;
    m.tile_row = 0;
    m.tile_col = 0;
    macros.push_back(m);
    watched.push_back(0);
    return macros.size() - 1;
  endfunction

  // Start logging the RAM whose wrapper path is `ram_path`; returns the number of macros.
  function int unsigned watch(string ram_path);
    int unsigned n;
    n = 0;
    foreach (macros[i])
    if (macros[i].ram_path == ram_path) begin
      watched[i] = 1;
      n++;
    end
    if (n != 0) ram_log_any = 1;
    return n;
  endfunction

  function void clear();
    raw.delete();
    raw_macro.delete();
  endfunction

  function void unwatch_all();
    foreach (watched[i]) watched[i] = 0;
    ram_log_any = 0;
    clear();
  endfunction

  function void record(int unsigned id, bit write, int unsigned addr, logic [255:0] wdata);
    ilx_ram_access_t a;
    a.t = $time;
    a.cycle = tb_cycle;
    a.write = write;
    a.word = macros[id].tile_row * macros[id].depth + addr;
    a.code = 512'(wdata) << (macros[id].tile_col * macros[id].width);
    raw.push_back(a);
    raw_macro.push_back(id);
  endfunction

  // Accesses of one RAM in order, the columns of one word at one edge merged.
  function void accesses(string ram_path, ref ilx_ram_access_t out[$]);
    out.delete();
    foreach (raw[i]) begin
      bit merged;
      if (macros[raw_macro[i]].ram_path != ram_path) continue;
      merged = 0;
      for (int j = out.size() - 1; j >= 0 && out[j].t == raw[i].t; j--)
      if (out[j].write == raw[i].write && out[j].word == raw[i].word) begin
        out[j].code |= raw[i].code;
        merged = 1;
        break;
      end
      if (!merged) out.push_back(raw[i]);
    end
  endfunction
endclass

ilx_ram_log ram_log = new();
