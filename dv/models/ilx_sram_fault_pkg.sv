// Bit-flip injection into the SRAM macro models. Each model registers itself
// at time 0; flip() maps (RAM wrapper path, word, code bit) to (macro, row, bit)
// and the macro model applies it at its next clock edge, before that edge's
// write. Flop arrays of ilx_ram_1r1w (<= 4096 bits, not ALWAYS_MACRO) have no
// model: the top-level testbench binds a hook into the wrapper that registers
// them (find_flop_ram) and applies their flips at the next falling clock edge.
//
//   ilx_sram_fault_pkg::flip("TOP.tb.dut.u_lpm_pipe.g_node[3].u_ram", word, bit);
//   paths = ilx_sram_fault_pkg::find_ram("g_node[3].u_ram");
package ilx_sram_fault_pkg;

  typedef string path_list_t[$];

  typedef struct {
    string       macro_path;
    string       ram_path;    // wrapper instance
    int unsigned tile_row;
    int unsigned tile_col;
    int unsigned depth;
    int unsigned width;
  } macro_info_t;

  typedef struct {
    int unsigned macro_id;
    int unsigned row;
    int unsigned bit_idx;
  } flip_t;

  macro_info_t macros[$];
  flip_t pending[$];
  int unsigned pending_count = 0;  // models look only when nonzero
  macro_info_t flop_rams[$];  // one entry per flop array, registered by its hook
  flip_t flop_pending[$];  // macro_id indexes flop_rams
  int unsigned flop_pending_count = 0;

  // Index of `pattern` in `text` at or after `from`, or -1.
  function automatic int find_text(string text, string pattern, int from);
    /*verilator no_inline_task*/  // pure; one C++ function, not a copy in each model
    for (int i = from; i + pattern.len() <= text.len(); i++) begin
      if (text.substr(i, i + pattern.len() - 1) == pattern) return i;
    end
    return -1;
  endfunction

  function automatic bit ends_with(string text, string suffix);
    /*verilator no_inline_task*/
    if (suffix.len() > text.len()) return 1'b0;
    return text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
  endfunction

  // A model's entry from its own %m (path ends in ".u_array").
  function automatic macro_info_t macro_info_of(string model_path, int unsigned depth,
                                                int unsigned width);
    /*verilator no_inline_task*/  // pure: compiled once, not in each model's initial block
    macro_info_t info;
    int          row_at;
    int          col_at;
    int          close_at;
    info.macro_path = ends_with(model_path, ".u_array") ?
        model_path.substr(0, model_path.len() - 9) : model_path;
    info.depth = depth;
    info.width = width;
    info.tile_row = 0;
    info.tile_col = 0;
    info.ram_path = info.macro_path;
    row_at = find_text(info.macro_path, ".g_tile_row[", 0);
    col_at = find_text(info.macro_path, ".g_tile_col[", 0);
    if (row_at >= 0 && col_at > row_at) begin
      info.ram_path = info.macro_path.substr(0, row_at - 1);
      if (ends_with(info.ram_path, ".g_macros")) begin
        info.ram_path = info.ram_path.substr(0, info.ram_path.len() - 10);
      end
      close_at = find_text(info.macro_path, "]", row_at);
      info.tile_row = info.macro_path.substr(row_at + 12, close_at - 1).atoi();
      close_at = find_text(info.macro_path, "]", col_at);
      info.tile_col = info.macro_path.substr(col_at + 12, close_at - 1).atoi();
    end
    return info;
  endfunction

  // Called by each model with its own %m.
  function automatic int unsigned register_macro(string model_path, int unsigned depth,
                                                 int unsigned width);
    macros.push_back(macro_info_of(model_path, depth, width));
    return macros.size() - 1;
  endfunction

  function automatic int unsigned macro_count();
    return macros.size();
  endfunction

  // Wrapper paths of every macro-based RAM, each once.
  function automatic path_list_t ram_paths();
    path_list_t paths;
    bit         seen  [string];
    foreach (macros[i]) begin
      if (!seen.exists(macros[i].ram_path)) begin
        seen[macros[i].ram_path] = 1'b1;
        paths.push_back(macros[i].ram_path);
      end
    end
    return paths;
  endfunction

  // Wrapper paths that end with `suffix` (e.g. "u_result_fifo.u_ram").
  function automatic path_list_t find_ram(string suffix);
    path_list_t all_paths;
    path_list_t hits;
    all_paths = ram_paths();
    foreach (all_paths[i]) if (ends_with(all_paths[i], suffix)) hits.push_back(all_paths[i]);
    return hits;
  endfunction

  // Called by the flop-array hook with its wrapper's path.
  function automatic int unsigned register_flops(string ram_path, int unsigned depth,
                                                 int unsigned width);
    macro_info_t info;
    info.macro_path = ram_path;
    info.ram_path = ram_path;
    info.tile_row = 0;
    info.tile_col = 0;
    info.depth = depth;
    info.width = width;
    flop_rams.push_back(info);
    return flop_rams.size() - 1;
  endfunction

  // Wrapper paths of registered flop arrays that end with `suffix`.
  function automatic path_list_t find_flop_ram(string suffix);
    path_list_t hits;
    foreach (flop_rams[i]) begin
      if (ends_with(flop_rams[i].ram_path, suffix)) hits.push_back(flop_rams[i].ram_path);
    end
    return hits;
  endfunction

  // Schedule a persistent flip of codeword bit `bit_idx` of word `word_addr`.
  function automatic void flip(string ram_path, int unsigned word_addr, int unsigned bit_idx);
    int unsigned macro_depth;
    int unsigned macro_width;
    bit          found;
    found = 1'b0;
    foreach (macros[i]) begin
      if (macros[i].ram_path == ram_path) begin
        macro_depth = macros[i].depth;
        macro_width = macros[i].width;
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      foreach (flop_rams[i]) begin
        if (flop_rams[i].ram_path != ram_path) continue;
        if (word_addr >= flop_rams[i].depth || bit_idx >= flop_rams[i].width) begin
          $error("flip: word %0d bit %0d is outside %s", word_addr, bit_idx, ram_path);
          return;
        end
        flop_pending.push_back('{macro_id: i, row: word_addr, bit_idx: bit_idx});
        flop_pending_count++;
        return;
      end
      $error("flip: no macro-based or registered flop RAM at %s", ram_path);
      return;
    end
    foreach (macros[i]) begin
      if (macros[i].ram_path == ram_path && macros[i].tile_row == word_addr / macro_depth &&
          macros[i].tile_col == bit_idx / macro_width) begin
        pending.push_back('{macro_id: i, row: word_addr % macro_depth,
                          bit_idx: bit_idx % macro_width});
        pending_count++;
        return;
      end
    end
    $error("flip: word %0d bit %0d is outside %s", word_addr, bit_idx, ram_path);
  endfunction

  // Model side: next pending flip for this macro, if any.
  function automatic bit take_flip(int unsigned macro_id, output int unsigned row,
                                   output int unsigned bit_idx);
    foreach (pending[i]) begin
      if (pending[i].macro_id == macro_id) begin
        row = pending[i].row;
        bit_idx = pending[i].bit_idx;
        pending.delete(i);
        pending_count--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Flop-array hook side: next pending flip for this array, if any.
  function automatic bit take_flop_flip(int unsigned ram_id, output int unsigned row,
                                        output int unsigned bit_idx);
    foreach (flop_pending[i]) begin
      if (flop_pending[i].macro_id == ram_id) begin
        row = flop_pending[i].row;
        bit_idx = flop_pending[i].bit_idx;
        flop_pending.delete(i);
        flop_pending_count--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endpackage
