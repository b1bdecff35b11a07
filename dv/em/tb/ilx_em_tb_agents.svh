// Agents: APB4 master, key source, result sink, command host, bit-flip agent.

class em_apb_master;
  virtual ilx_em_tb_if vif;
  bit busy;

  function new(virtual ilx_em_tb_if vif);
    this.vif = vif;
  endfunction

  task access (bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
               output logic [31:0] rdata, output bit err);
    while (busy) @(posedge vif.clk);
    busy = 1;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do @(posedge vif.clk); while (vif.pready !== 1'b1);
    rdata = vif.prdata;
    err   = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy = 0;
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output bit err);
    access (1'b0, addr, '0, 4'h0, data, err);
  endtask

  task write(logic [11:0] addr, logic [31:0] data, output bit err, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, err);
  endtask

  task rd(logic [11:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) tb_error($sformatf("APB read of %03h returned pslverr", addr));
  endtask

  task wr(logic [11:0] addr, logic [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) tb_error($sformatf("APB write of %03h returned pslverr", addr));
  endtask
endclass

// Offers keys: saturating (gap_pct 0) or with random gaps; a share of them from `targets`,
// of keys in the table, of kind 3 and with bits below the kind's width set.
class em_key_source;
  virtual ilx_em_tb_if vif;
  em_ref_model model;
  bit enabled;
  int unsigned gap_pct;
  int unsigned target_pct = 30;
  int unsigned present_pct = 50;
  int unsigned bad_kind_pct = 2;
  int unsigned junk_bits_pct = 10;
  ilx_em_hkey_t targets[$];
  bit targets_in_turn;  // targets offered in turn, every key once in targets.size() offers
  int unsigned target_pos;
  ilx_em_hkey_t sweep[$];  // offered first, in order, one each (lookup of every key)
  ilx_em_hkey_t present[$];  // refreshed from the model
  bit avoid[int];  // way * rows + row: no key offered has a candidate there
  em_ref_model avoid_model;  // if set, its rows are avoided as well (a way's old matrix)
  logic [TAG_W-1:0] next_tag;
  longint unsigned offered_cycles;

  function new(virtual ilx_em_tb_if vif, em_ref_model model);
    this.vif   = vif;
    this.model = model;
  endfunction

  function void refresh();
    model.current_keys(present);
  endfunction

  static function ilx_em_hkey_t random_hkey(int kind = -1, int table_id = -1);
    ilx_em_hkey_t k;
    k.kind = ilx_em_kind_e'(kind >= 0 ? kind : tb_rand(0, 2));
    k.table_id = table_id >= 0 ? 12'(table_id) : 12'(tb_rand(0, 7));
    k.value = em_mask_value(k.kind, tb_rand128());
    return k;
  endfunction

  function bit avoided(ilx_em_hkey_t k);
    int rows[EM_WAYS];
    if (avoid.size() == 0 || k.kind == EM_KIND_RESERVED) return 0;  // kind 3 reads no bank
    model.rows_of(em_mask_hkey(k), rows);
    foreach (rows[w]) if (avoid.exists(w * model.rows_n + rows[w])) return 1;
    if (avoid_model != null) begin
      avoid_model.rows_of(em_mask_hkey(k), rows);
      foreach (rows[w]) if (avoid.exists(w * model.rows_n + rows[w])) return 1;
    end
    return 0;
  endfunction

  function ilx_em_key_t choose();
    ilx_em_key_t key;
    ilx_em_hkey_t k;
    int pick = tb_rand(0, 99);
    while (sweep.size() != 0) begin
      k = sweep.pop_front();
      if (avoided(k)) continue;
      key.tag = next_tag++;
      key.kind = k.kind;
      key.table_id = k.table_id;
      key.value = k.value;
      return key;
    end
    for (int tries = 0; tries < 8; tries++) begin
      if (targets.size() != 0 && targets_in_turn) begin
        k = targets[target_pos % targets.size()];
        target_pos++;
      end else if (targets.size() != 0 && pick < int'(target_pct))
        k = targets[tb_rand(0, targets.size()-1)];
      else if (present.size() != 0 && pick < int'(target_pct + present_pct))
        k = present[tb_rand(0, present.size()-1)];
      else k = random_hkey();
      if (!avoided(k)) break;
      pick = 100;  // retry with a random key
    end
    key.tag = next_tag++;
    key.kind = k.kind;
    key.table_id = k.table_id;
    key.value = k.value;
    if (key.kind != EM_KIND_IPV6 && tb_chance(junk_bits_pct))
      key.value = k.value | (tb_rand128() & ~em_mask_value(k.kind, '1));
    if (tb_chance(bad_kind_pct)) begin
      key.kind  = EM_KIND_RESERVED;
      key.value = tb_rand128();
    end
    return key;
  endfunction

  // Accept of this edge: the key offered and taken.
  function bit sample (output ilx_em_key_t key);
    key = vif.key;
    return vif.key_valid === 1'b1 && vif.key_ready === 1'b1;
  endfunction

  function void drive(bit taken);
    if (vif.key_valid === 1'b1 && !taken) return;  // held until accepted
    if (enabled && !tb_chance(gap_pct)) begin
      if (avoid.size() != 0) begin
        ilx_em_key_t key = choose();
        if (avoided(ilx_em_hkey_t'(key[EM_HKEY_W-1:0]))) begin
          vif.key_valid <= 1'b0;
          return;
        end
        vif.key <= key;
      end else begin
        vif.key <= choose();
      end
      vif.key_valid <= 1'b1;
    end else begin
      vif.key_valid <= 1'b0;
    end
  endfunction
endclass

// Result sink: ready with random stalls in bursts.
class em_result_sink;
  virtual ilx_em_tb_if vif;
  int unsigned stall_pct;
  int unsigned burst_max = 8;
  int unsigned hold;  // cycles left in the current burst
  bit hold_low;
  longint unsigned ready_since;  // first cycle of the current run of ready cycles

  function new(virtual ilx_em_tb_if vif);
    this.vif = vif;
  endfunction

  function bit sample (output ilx_em_result_t r);
    r = vif.result;
    return vif.result_valid === 1'b1 && vif.result_ready === 1'b1;
  endfunction

  function void drive();
    bit ready;
    if (hold_low) ready = 0;
    else if (hold != 0) begin
      ready = vif.result_ready;
      hold--;
    end else begin
      ready = !tb_chance(stall_pct);
      hold  = tb_rand(0, burst_max);
    end
    if (ready && vif.result_ready !== 1'b1) ready_since = tb_cycle + 1;
    vif.result_ready <= ready;
  endfunction
endclass

// One command: its beats, the model's expected completion, what came back.
class em_cmd;
  logic [AXIS_W-1:0] beats[$];
  bit lasts[$];
  em_cpl_exp_t exp;
  bit checked = 1;  // compare the completion with exp
  bit cpl_ecc;  // the completion is expected with bit 88 set (fields not compared)
  string cover_name;  // test-plan point counted when the completion matches the model
  ilx_em_opcode_e op;
  string text;
  longint unsigned t_queued, t_sent, t_done;
  bit sent, done;
  logic [AXIS_W-1:0] cpl;

  function ilx_em_status_e status();
    return ilx_em_status_e'(cpl[7:4]);
  endfunction

  function logic [31:0] data();
    return cpl[87:56];
  endfunction

  function epoch_t epoch();
    return epoch_t'(cpl[55:24]);
  endfunction

  function longint unsigned duration();
    return t_done - t_sent;
  endfunction
endclass

// Command host: predicts each command with the model when it is queued (commands run in
// order, so the model applies them in order), sends the beats with random gaps, checks
// every completion in order.
class em_cmd_host;
  virtual ilx_em_tb_if vif;
  em_ref_model model;
  em_cmd queue[$];  // not yet fully sent
  em_cmd outstanding[$];  // sent or queued, completion not yet seen
  int unsigned beat_idx;
  int unsigned gap_pct;
  int unsigned cpl_stall_pct;
  logic [TAG_W-1:0] next_tag = 16'h100;
  epoch_t epoch_floor;  // the block's epoch is at least this (completions seen)
  epoch_t epoch_ceiling;  // and at most this (the expected epoch of the last command sent)
  longint unsigned last_cpl_cycle;
  longint unsigned n_cpl;
  // Flushes whose filter may force misses: kind, table, epoch, completion cycle (0: open).
  typedef struct {
    ilx_em_kind_e kind;
    logic [EM_TABLE_W-1:0] table_id;
    epoch_t epoch;
    longint unsigned done_cycle;
  } flush_rec_t;
  flush_rec_t flushes[$];
  em_cmd done_cmds[$];  // every completed command, in order

  function new(virtual ilx_em_tb_if vif, em_ref_model model);
    this.vif   = vif;
    this.model = model;
  endfunction

  static function logic [AXIS_W-1:0] header(logic [3:0] code, logic [TAG_W-1:0] tag,
                                            int unsigned nbeats = 1);
    logic [AXIS_W-1:0] beat = '0;
    beat[3:0]  = code;
    beat[5:4]  = 2'(nbeats);
    beat[23:8] = tag;
    return beat;
  endfunction

  function logic [TAG_W-1:0] alloc_tag();
    return next_tag++;
  endfunction

  function em_cmd enqueue(em_cmd c);
    c.t_queued = tb_cycle;
    queue.push_back(c);
    outstanding.push_back(c);
    if (tb_verbose) tb_info($sformatf("cmd queued: %s", c.text));
    return c;
  endfunction

  function em_cmd one_beat(ilx_em_opcode_e op, logic [AXIS_W-1:0] beat, string text);
    em_cmd c = new();
    c.op = op;
    c.beats.push_back(beat);
    c.lasts.push_back(1'b1);
    c.text = text;
    return c;
  endfunction

  function em_cmd insert(ilx_em_kind_e kind, logic [EM_TABLE_W-1:0] table_id,
                         logic [EM_VALUE_W-1:0] value, logic [NH_W-1:0] next_hop,
                         logic [EM_DATA_W-1:0] data);
    logic [TAG_W-1:0] tag = alloc_tag();
    logic [AXIS_W-1:0] beat = header(EM_INSERT, tag);
    em_cmd c;
    beat[205:204] = kind;
    beat[203:192] = table_id;
    beat[191:64] = value;
    beat[63:44] = next_hop;
    beat[43:32] = data;
    c = one_beat(
        EM_INSERT,
        beat,
        $sformatf(
            "INSERT tag %04h kind %0d table %0d value %032h nh %05h data %03h",
            tag,
            kind,
            table_id,
            value,
            next_hop,
            data)
    );
    c.exp = model.insert(tag, kind, table_id, value, next_hop, data);
    return enqueue(c);
  endfunction

  function em_cmd delete_key(ilx_em_kind_e kind, logic [EM_TABLE_W-1:0] table_id,
                             logic [EM_VALUE_W-1:0] value);
    logic [TAG_W-1:0] tag = alloc_tag();
    logic [AXIS_W-1:0] beat = header(EM_DELETE, tag);
    em_cmd c;
    beat[205:204] = kind;
    beat[203:192] = table_id;
    beat[191:64] = value;
    c = one_beat(
        EM_DELETE,
        beat,
        $sformatf(
            "DELETE tag %04h kind %0d table %0d value %032h", tag, kind, table_id, value)
    );
    c.exp = model.delete_key(tag, kind, table_id, value);
    return enqueue(c);
  endfunction

  function em_cmd rehash(int way, logic [63:0] seed);
    logic [TAG_W-1:0] tag = alloc_tag();
    logic [AXIS_W-1:0] beat = header(EM_REHASH, tag);
    em_cmd c;
    beat[98:96] = 3'(way);
    beat[95:32] = seed;
    c = one_beat(EM_REHASH, beat, $sformatf("REHASH tag %04h way %0d seed %016h", tag, way, seed));
    c.exp = model.rehash(tag, way, seed);
    return enqueue(c);
  endfunction

  function em_cmd flush(ilx_em_kind_e kind, logic [EM_TABLE_W-1:0] table_id);
    logic [TAG_W-1:0] tag = alloc_tag();
    logic [AXIS_W-1:0] beat = header(EM_FLUSH, tag);
    em_cmd c;
    beat[45:44] = kind;
    beat[43:32] = table_id;
    c = one_beat(EM_FLUSH, beat,
                 $sformatf("FLUSH tag %04h kind %0d table %0d", tag, kind, table_id));
    c.exp = model.flush(tag, kind, table_id);
    if (c.exp.status != EM_ST_BAD_COMMAND)
      flushes.push_back('{kind: kind, table_id: table_id, epoch: c.exp.epoch, done_cycle: 0});
    return enqueue(c);
  endfunction

  function em_cmd row_cmd(bit clear, int way, int row);
    logic [TAG_W-1:0] tag = alloc_tag();
    logic [AXIS_W-1:0] beat = header(clear ? EM_CLEAR_ROW : EM_READ_ROW, tag);
    em_cmd c;
    beat[48:46] = 3'(way);
    beat[45:32] = 14'(row);
    c = one_beat(
        clear ? EM_CLEAR_ROW : EM_READ_ROW,
        beat,
        $sformatf(
            "%s tag %04h way %0d row %0d", clear ? "CLEAR_ROW" : "READ_ROW", tag, way, row)
    );
    c.exp = model.row_cmd(tag, clear, way, row);
    return enqueue(c);
  endfunction

  // A raw packet (framing tests): the host writes a fresh tag into beat 0; the expected
  // completion is BAD_COMMAND with beat 0's code and tag, unless `exp_given`.
  function em_cmd packet(logic [AXIS_W-1:0] beats[$], bit lasts[$], string text);
    em_cmd c = new();
    logic [TAG_W-1:0] tag = alloc_tag();
    c.beats = beats;
    c.lasts = lasts;
    c.beats[0][23:8] = tag;
    c.op = ilx_em_opcode_e'(beats[0][3:0]);
    c.text = $sformatf("packet tag %04h: %s", tag, text);
    c.exp = model.bad(beats[0][3:0], tag);
    return enqueue(c);
  endfunction

  // Completions seen with the status the model predicted as BAD_COMMAND.
  int unsigned n_bad;
  bit prev_bad_ok;  // the last completion was a BAD_COMMAND that matched the model

  function int unsigned n_bad_expected();
    return n_bad;
  endfunction

  // A command whose beat will be made uncorrectable in the command FIFO: ECC_ERROR with
  // its code and tag, not executed (the model does not see it).
  function em_cmd fifo_damaged(ilx_em_opcode_e op, logic [AXIS_W-1:0] beat, string text);
    logic [TAG_W-1:0] tag = alloc_tag();
    em_cmd c;
    beat[23:8] = tag;
    c = one_beat(op, beat, $sformatf("%s (tag %04h, damaged in the command FIFO)", text, tag));
    c.exp = model.base_cpl(beat[3:0], tag);
    c.exp.status = EM_ST_ECC_ERROR;
    return enqueue(c);
  endfunction

  bit cpl_hold;  // completions not taken

  function void on_reset();
    n_bad = 0;
    prev_bad_ok = 0;
    queue.delete();
    outstanding.delete();
    beat_idx = 0;
    flushes.delete();
    epoch_floor = 0;
    epoch_ceiling = 0;
  endfunction

  function bit idle();
    return outstanding.size() == 0;
  endfunction

  // Command beat of this edge.
  function void sample_cmd();
    if (vif.cmd_tvalid === 1'b1 && vif.cmd_tready === 1'b1 && queue.size() != 0) begin
      em_cmd c = queue[0];
      if (beat_idx == 0) begin
        c.t_sent = tb_cycle;
        c.sent   = 1;
      end
      beat_idx++;
      if (beat_idx == c.beats.size()) begin
        if (c.exp.epoch > epoch_ceiling) epoch_ceiling = c.exp.epoch;
        void'(queue.pop_front());
        beat_idx = 0;
      end
    end
  endfunction

  function bit check_cpl(em_cmd c, logic [AXIS_W-1:0] beat);
    em_cpl_exp_t e = c.exp;
    string diffs = "";
    if (beat[3:0] != e.code) diffs = {diffs, $sformatf(" opcode %0h/%0h", beat[3:0], e.code)};
    if (beat[7:4] != e.status) diffs = {diffs, $sformatf(" status %0d/%0d", beat[7:4], e.status)};
    if (beat[23:8] != e.tag) diffs = {diffs, $sformatf(" tag %04h/%04h", beat[23:8], e.tag)};
    if (beat[55:24] != e.epoch[31:0])
      diffs = {diffs, $sformatf(" epoch %0d/%0d", beat[55:24], e.epoch[31:0])};
    if (beat[87:56] != e.data) diffs = {diffs, $sformatf(" data %08h/%08h", beat[87:56], e.data)};
    if (beat[CPL_ECC_BIT] !== 1'b0) diffs = {diffs, " ecc set"};
    if (beat[CPL_CHANGED_BIT] != e.changed)
      diffs = {diffs, $sformatf(" changed %0d/%0d", beat[CPL_CHANGED_BIT], e.changed)};
    if (e.row_cmd && e.row_state != EM_ROW_EMPTY) begin
      if (beat[90:89] != e.row_entry.kind || beat[102:91] != e.row_entry.table_id ||
          beat[230:103] != e.row_entry.value || beat[250:231] != e.row_entry.next_hop)
        diffs = {
          diffs,
          $sformatf(
              " row fields kind %0d table %0d value %032h nh %05h / %0d %0d %032h %05h",
              beat[90:89],
              beat[102:91],
              beat[230:103],
              beat[250:231],
              e.row_entry.kind,
              e.row_entry.table_id,
              e.row_entry.value,
              e.row_entry.next_hop
          )
        };
    end else if (!e.row_cmd && beat[250:89] != '0) diffs = {diffs, " row fields not 0"};
    if (beat[255:252] != '0) diffs = {diffs, " bits 255:252 not 0"};
    if (diffs != "") tb_error($sformatf("completion of %s (got/expected):%s", c.text, diffs));
    return diffs == "";
  endfunction

  // Test-plan points of an insert whose completion matched the model: moves of an OK one,
  // search reads of a TABLE_FULL one (the budget, or fewer when the search list ran out).
  function void cover_insert(em_cmd c);
    if (c.status() == EM_ST_OK && c.data() [23:20] != 0)
      tb_cover($sformatf("move_depth_%0d", c.data() [23:20]));
    if (c.status() == EM_ST_TABLE_FULL) begin
      tb_cover("table_full");
      tb_cover(c.data() == TB_EM_SEARCH ? "search_reads_em_search" : "search_list_exhausted");
    end
  endfunction

  // Completion beat of this edge.
  function void sample_cpl();
    em_cmd c;
    logic [AXIS_W-1:0] beat;
    if (!(vif.cpl_tvalid === 1'b1 && vif.cpl_tready === 1'b1)) return;
    beat = vif.cpl_tdata;
    n_cpl++;
    last_cpl_cycle = tb_cycle;
    if (vif.cpl_tlast !== 1'b1) tb_error("completion beat without tlast");
    if (outstanding.size() == 0) begin
      tb_error($sformatf("completion with no command outstanding: %064h", beat));
      return;
    end
    c = outstanding.pop_front();
    c.cpl = beat;
    c.t_done = tb_cycle;
    c.done = 1;
    if (!c.sent) tb_error($sformatf("completion of %s before it was sent", c.text));
    if (c.cpl_ecc) begin
      if (beat[CPL_ECC_BIT] !== 1'b1)
        tb_error($sformatf("completion of %s without its ecc bit", c.text));
      else tb_cover("cpl_fifo_uncorr");
    end else if (c.checked && check_cpl(c, beat)) begin
      if (c.cover_name != "") tb_cover(c.cover_name);
      if (c.op == EM_INSERT) cover_insert(c);
      // A good command's completion right after a BAD_COMMAND one, both as predicted.
      if (prev_bad_ok && c.exp.status != EM_ST_BAD_COMMAND) tb_cover("cpl_order_after_bad");
      prev_bad_ok = c.exp.status == EM_ST_BAD_COMMAND;
    end else prev_bad_ok = 0;
    if (c.exp.status == EM_ST_BAD_COMMAND) n_bad++;
    if (epoch_t'(beat[55:24]) > epoch_floor) epoch_floor = epoch_t'(beat[55:24]);
    if (c.op == EM_FLUSH)
      foreach (flushes[i])
      if (flushes[i].done_cycle == 0) begin
        flushes[i].done_cycle = tb_cycle;
        break;
      end
    done_cmds.push_back(c);
    if (tb_verbose)
      tb_info($sformatf(
              "cpl: %s status %0d data %08h epoch %0d (%0d cycles)",
              c.text,
              beat[7:4],
              beat[87:56],
              beat[55:24],
              c.duration()
              ));
  endfunction

  function void drive(bit taken);
    if (vif.cmd_tvalid === 1'b1 && !taken) begin
      // held until accepted
    end else if (queue.size() != 0 && !tb_chance(gap_pct)) begin
      vif.cmd_tdata  <= queue[0].beats[beat_idx];
      vif.cmd_tlast  <= queue[0].lasts[beat_idx];
      vif.cmd_tvalid <= 1'b1;
    end else begin
      vif.cmd_tvalid <= 1'b0;
    end
    vif.cpl_tready <= !cpl_hold && !tb_chance(cpl_stall_pct);
  endfunction
endclass

// Bit flips in the way banks through the SRAM fault package; the model and the lookup
// checker learn each one.
class em_flip_agent;
  em_ref_model model;

  function new(em_ref_model model);
    this.model = model;
  endfunction

  static function string way_path(int way);
    ilx_sram_fault_pkg::path_list_t paths = ilx_sram_fault_pkg::find_ram(
        em_ram_mon::way_suffix(way)
    );
    if (paths.size() != 1) begin
      tb_error($sformatf("%0d RAM wrappers end in %s", paths.size(), em_ram_mon::way_suffix(way)));
      return "";
    end
    return paths[0];
  endfunction

  // Flip codeword bit `bit_idx` of (way, row) at the next edge.
  // model_too = 0: the model already holds it (a re-read directive).
  function void flip(int way, int row, int bit_idx, bit model_too = 1);
    string path = way_path(way);
    if (path == "") return;
    ilx_sram_fault_pkg::flip(path, row, bit_idx);
    if (model_too) model.apply_flip(way, row, bit_idx);
    ram_mon.note_flip(way, row);
    if (tb_verbose) tb_info($sformatf("flip way %0d row %0d bit %0d", way, row, bit_idx));
  endfunction

  // Two value bits: uncorrectable.
  function void double_flip(int way, int row, bit model_too = 1, int first_bit = 40,
                            int second_bit = 41);
    flip(way, row, first_bit, model_too);
    flip(way, row, second_bit, model_too);
  endfunction
endclass
