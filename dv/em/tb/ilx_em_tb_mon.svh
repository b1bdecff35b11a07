// Way bank monitor: a tap in every SRAM macro model reports its accesses; the monitor keeps a
// shadow of each way's codewords (backdoor reads), the write times of every row, the live
// bit-flip state the lookups see, and the reads of watched rows.

typedef struct {
  int          way;       // -1: not a way bank
  int unsigned tile_row;
  int unsigned tile_col;
  int unsigned depth;
  int unsigned width;
} em_tap_info_t;

typedef struct {
  longint unsigned cycle;
  int              flips;  // bits flipped since the row's last write, from that cycle on
} em_flip_event_t;

typedef struct {
  int              way;
  int              row;
  bit              write;
  longint unsigned cycle;
} em_access_t;

class em_ram_mon;
  em_tap_info_t taps[$];
  logic [EM_CODE_W-1:0] shadow[EM_WAYS][];
  longint unsigned way_writes[EM_WAYS];
  em_flip_event_t flip_events[int][$];  // by way * rows + row
  bit watched[int];  // rows whose accesses are logged
  em_access_t accesses[$];
  int unsigned rows_n;

  function new(int unsigned rows_n);
    this.rows_n = rows_n;
    foreach (shadow[w]) shadow[w] = new[rows_n];
  endfunction

  static function bit ends_with(string text, string suffix);
    if (suffix.len() > text.len()) return 1'b0;
    return text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
  endfunction

  // Wrapper path of way w's RAM (exact-match interface, SRAM).
  static function string way_suffix(int way);
    return $sformatf("u_pipe.g_way[%0d].u_ram", way);
  endfunction

  // Called by a tap with its own path (<model>.u_em_tap, model = <macro>.u_array).
  function int attach(string tap_path);
    em_tap_info_t info;
    string macro_path;
    info.way = -1;
    info.tile_row = 0;
    info.tile_col = 0;
    info.depth = 0;
    info.width = 0;
    macro_path = tap_path.substr(0, tap_path.len() - 18);  // drop ".u_array.u_em_tap"
    foreach (ilx_sram_fault_pkg::macros[i]) begin
      if (ilx_sram_fault_pkg::macros[i].macro_path != macro_path) continue;
      info.tile_row = ilx_sram_fault_pkg::macros[i].tile_row;
      info.tile_col = ilx_sram_fault_pkg::macros[i].tile_col;
      info.depth = ilx_sram_fault_pkg::macros[i].depth;
      info.width = ilx_sram_fault_pkg::macros[i].width;
      for (int w = 0; w < EM_WAYS; w++)
      if (ends_with(ilx_sram_fault_pkg::macros[i].ram_path, way_suffix(w))) info.way = w;
    end
    taps.push_back(info);
    return taps.size() - 1;
  endfunction

  function int unsigned way_macros(int way);
    int unsigned n = 0;
    foreach (taps[i]) if (taps[i].way == way) n++;
    return n;
  endfunction

  function void record(int id, bit write, int unsigned addr, logic [255:0] wdata);
    em_tap_info_t t = taps[id];
    int row;
    int key;
    if (t.way < 0) return;
    row = int'(t.tile_row * t.depth + addr);
    if (row >= int'(rows_n)) return;
    key = t.way * rows_n + row;
    if (write) begin
      for (int b = 0; b < int'(t.width); b++) begin
        int code_bit = int'(t.tile_col * t.width) + b;
        if (code_bit < EM_CODE_W) shadow[t.way][row][code_bit] = wdata[b];
      end
      if (t.tile_col == 0) begin
        way_writes[t.way]++;
        if (flip_events.exists(key)) flip_events[key].push_back('{cycle: tb_cycle, flips: 0});
      end
    end
    if (watched.exists(key) && t.tile_col == 0)
      accesses.push_back('{way: t.way, row: row, write: write, cycle: tb_cycle});
  endfunction

  // A flip scheduled now acts at the next edge.
  function void note_flip(int way, int row);
    int key = way * rows_n + row;
    int n = 0;
    if (flip_events.exists(key) && flip_events[key].size() > 0) n = flip_events[key][$].flips;
    flip_events[key].push_back('{cycle: tb_cycle + 1, flips: n + 1});
  endfunction

  // Flipped bits of a row as a key observed in `cycle` saw them; `unsure` when a flip or
  // write falls within `margin` cycles of it.
  function int flips_at(int way, int row, longint unsigned cycle, output bit unsure,
                        input int margin = 3);
    int key = way * rows_n + row;
    int n = 0;
    unsure = 0;
    if (!flip_events.exists(key)) return 0;
    foreach (flip_events[key][i]) begin
      em_flip_event_t ev = flip_events[key][i];
      if (ev.cycle <= cycle) n = ev.flips;
      if (ev.cycle + margin >= cycle && ev.cycle <= cycle + margin) unsure = 1;
    end
    return n;
  endfunction

  function ilx_em_entry_t shadow_entry(int way, int row);
    return ilx_em_entry_t'(shadow[way][row][EM_ENTRY_W-1:0]);
  endfunction

  function void reset();
    flip_events.delete();
    accesses.delete();
  endfunction
endclass

em_ram_mon ram_mon = new(TB_EM_ROWS);

// FIFO access log: writes and reads of the command and completion FIFO RAMs (word of the
// wrapper, from tile row 0, column 0 of its macros), while `watching`.
typedef struct {
  string           ram_path;
  bit              write;
  int              word;
  longint unsigned cycle;
} em_fifo_access_t;

class em_fifo_mon;
  string paths[$];
  int unsigned depths[$];
  bit col0[$];
  int unsigned tile_rows[$];
  bit watching;
  em_fifo_access_t accesses[$];

  function int attach(string tap_path);
    string macro_path = tap_path.substr(0, tap_path.len() - 18);  // drop ".u_array.u_em_tap"
    foreach (ilx_sram_fault_pkg::macros[i]) begin
      if (ilx_sram_fault_pkg::macros[i].macro_path != macro_path) continue;
      paths.push_back(ilx_sram_fault_pkg::macros[i].ram_path);
      depths.push_back(ilx_sram_fault_pkg::macros[i].depth);
      col0.push_back(ilx_sram_fault_pkg::macros[i].tile_col == 0);
      tile_rows.push_back(ilx_sram_fault_pkg::macros[i].tile_row);
      return paths.size() - 1;
    end
    return -1;
  endfunction

  function void record(int id, bit write, int addr);
    if (!col0[id]) return;
    accesses.push_back('{ram_path: paths[id], write: write,
                       word: int'(tile_rows[id] * depths[id]) + addr, cycle: tb_cycle});
  endfunction
endclass

em_fifo_mon fifo_mon = new();
