// Scoreboard, environment (clocked agent loop, reset, init, drain, figures) and test base.

typedef struct {
  ilx_em_key_t     key;
  ilx_em_hkey_t    hkey;
  longint unsigned accept_cycle;
  epoch_t          epoch_floor;   // the block's epoch at accept is at least this
  epoch_t          epoch_ceiling; // and at most this: the last epoch of the commands sent
  longint unsigned ready_run;     // start of the output's ready run at accept
  bit              moving;        // an entry of the path of the insert in progress
} em_inflight_t;

// A watched key's observation cycle (its accept + 2).
typedef struct {
  ilx_em_hkey_t    hkey;
  longint unsigned cycle;
} em_obs_t;

// Checks every result against the model at the epoch it carries, in key order.
class em_scoreboard;
  em_ref_model model;
  em_cmd_host host;
  em_inflight_t inflight[$];
  epoch_t last_epoch;
  longint unsigned n_results, n_hits, n_ecc, n_bad_kind, n_lenient;
  longint unsigned head_valid_since;  // first cycle the head result was seen valid
  bit head_valid_seen;
  longint unsigned lat_max, lat_min = '1, lat_sum, lat_count;
  // Latency with the output ready from the key's accept to its result (after a stall
  // too), and with it ready for 16 cycles before the accept as well (the fixed latency).
  longint unsigned lat_ready_max, lat_ready_count;
  longint unsigned lat_fixed_min = '1, lat_fixed_max, lat_fixed_count;
  longint unsigned ready_run_start;  // set by the env: start of the sink's current ready run
  int unsigned fifo_damaged;  // results damaged in the result FIFO, still to come out
  bit watch_keys[em_hkey_bits_t];  // keys whose observations are logged in obs_log
  em_obs_t obs_log[$];
  // Entries that the insert `move_cmd` moves (set by a test); a key of them accepted while
  // that insert is sent and not completed is looked up during its move.
  em_cmd move_cmd;
  bit move_keys[string];  // by em_ref_model::key_str

  function new(em_ref_model model, em_cmd_host host);
    this.model = model;
    this.host  = host;
  endfunction

  function void on_reset();
    inflight.delete();
    last_epoch = 0;
    head_valid_seen = 0;
  endfunction

  function void on_accept(ilx_em_key_t key);
    em_inflight_t f;
    f.key = key;
    f.hkey = em_mask_hkey(ilx_em_hkey_t'(key[EM_HKEY_W-1:0]));
    f.accept_cycle = tb_cycle;
    f.epoch_floor = host.epoch_floor;
    f.epoch_ceiling = host.epoch_ceiling;
    f.ready_run = ready_run_start;
    f.moving = move_cmd != null && move_cmd.sent && !move_cmd.done &&
        move_keys.exists(em_ref_model::key_str(f.hkey));
    inflight.push_back(f);
    if (watch_keys.size() != 0 && watch_keys.exists(em_hkey_bits_t'(f.hkey)) &&
        key.kind != EM_KIND_RESERVED)
      obs_log.push_back('{hkey: f.hkey, cycle: tb_cycle + 2});
  endfunction

  function void watch_valid(bit valid);
    if (valid && !head_valid_seen) begin
      head_valid_seen  = 1;
      head_valid_since = tb_cycle;
    end
  endfunction

  // Whether a flush filter on the key's table may be active in `cycle`, and whether its
  // end is too close to be sure.
  function bit filtered(ilx_em_hkey_t k, epoch_t e, longint unsigned cycle, output bit unsure);
    unsure = 0;
    foreach (host.flushes[i]) begin
      if (host.flushes[i].kind != k.kind || host.flushes[i].table_id != k.table_id) continue;
      // Commands are serial: only keys observed at the flush's own epoch can meet its filter.
      if (e != host.flushes[i].epoch) continue;
      if (host.flushes[i].done_cycle == 0 || host.flushes[i].done_cycle > cycle) begin
        if (host.flushes[i].done_cycle != 0 && host.flushes[i].done_cycle < cycle + 64) unsure = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  function void on_result(ilx_em_result_t r);
    em_inflight_t f;
    epoch_t e, floor_e;
    em_answer_t a;
    longint unsigned obs, lat;
    bit uncorr_any = 0, unsure = 0, quiet, filt, filt_unsure;
    bit exp_hit, exp_ecc, exp_bad;
    logic [NH_W-1:0] exp_nh;
    logic [EM_DATA_W-1:0] exp_data;
    bit lenient_ok;
    if (inflight.size() == 0) begin
      tb_error($sformatf("result tag %04h with no key in flight", r.tag));
      return;
    end
    f = inflight.pop_front();
    n_results++;
    lat = head_valid_since - f.accept_cycle;
    head_valid_seen = 0;
    if (lat > lat_max) lat_max = lat;
    if (lat < lat_min) lat_min = lat;
    lat_sum += lat;
    lat_count++;
    // Past the fixed latency the result waited in the FIFO behind earlier ones (its RAM,
    // not the bypass).
    if (lat > 7) tb_cover("fifo_ram_path");
    if (ready_run_start == f.ready_run && ready_run_start <= f.accept_cycle) begin
      lat_ready_count++;
      if (lat > lat_ready_max) lat_ready_max = lat;
      if (ready_run_start + 16 <= f.accept_cycle) begin
        lat_fixed_count++;
        if (lat > lat_fixed_max) lat_fixed_max = lat;
        if (lat < lat_fixed_min) lat_fixed_min = lat;
        if (lat == 7) tb_cover($sformatf("lat_7_kind_%0d", f.key.kind));
      end
    end
    if (r.tag != f.key.tag) begin
      tb_error($sformatf(
               "result tag %04h, expected %04h (lost, duplicated or reordered)", r.tag, f.key.tag));
      return;
    end
    // Epoch: results are in observation order, so epochs never go back.
    floor_e = f.epoch_floor > last_epoch ? f.epoch_floor : last_epoch;
    e = floor_e + epoch_t'((r.epoch - floor_e[7:0]) & 8'hFF);
    if (e > model.epoch) begin
      tb_error($sformatf(
               "result tag %04h epoch %0d (low bits %0d) beyond the last change %0d",
               r.tag,
               e,
               r.epoch,
               model.epoch
               ));
      return;
    end
    // The interface: the epoch in force at the key's accept, plus at most 2.
    if (e > f.epoch_ceiling + 2) begin
      tb_error($sformatf(
               "result tag %04h epoch %0d (low bits %0d): past the commands sent at its accept (epoch %0d)",
               r.tag,
               e,
               r.epoch,
               f.epoch_ceiling
               ));
      return;
    end
    last_epoch = e;
    obs = f.accept_cycle + 2;
    if (f.key.kind == EM_KIND_RESERVED) begin
      n_bad_kind++;
      tb_cover("bad_kind");
      if (r.hit !== 1'b0 || r.errors.bad_kind !== 1'b1 || r.errors.ecc !== 1'b0 ||
          r.next_hop != '0 || r.data != '0)
        tb_error($sformatf(
                 "result tag %04h of a kind-3 key: hit %0d bad_kind %0d ecc %0d nh %05h",
                 r.tag,
                 r.hit,
                 r.errors.bad_kind,
                 r.errors.ecc,
                 r.next_hop
                 ));
      return;
    end
    a = model.answer(f.hkey, e);
    exp_hit = a.hit;
    exp_nh = a.next_hop;
    exp_data = a.data;
    exp_ecc = 0;
    filt = filtered(f.hkey, e, obs, filt_unsure);
    // Candidate rows met uncorrectable in the observation cycle.
    if (ram_mon.flip_events.size() != 0) begin
      int rows[EM_WAYS];
      model.rows_of(f.hkey, rows);
      foreach (rows[w]) begin
        bit u;
        int n = ram_mon.flips_at(w, rows[w], obs, u);
        if (n >= 2) uncorr_any = 1;
        if (u) unsure = 1;
      end
    end
    quiet = host.idle() && host.last_cpl_cycle < obs;
    lenient_ok = 0;
    if (filt) begin
      tb_cover("filter_forced_miss");
      if (exp_hit)
        tb_error($sformatf(
                 "model: %s hit at epoch %0d under its flush", em_ref_model::key_str(f.hkey), e));
      // A filtered key misses, ecc 0; close to the filter's end the ecc of an uncorrectable
      // candidate may show.
      if (filt_unsure && (uncorr_any || unsure) && r.hit === 1'b0 && r.next_hop == '0)
        lenient_ok = 1;
    end else if (uncorr_any || unsure) begin
      int way, row;
      if (!exp_hit && !unsure) begin
        exp_ecc = 1;
        tb_cover("lookup_uncorr_miss");
      end else if (exp_hit && quiet && !unsure) begin
        if (model.find_key(f.hkey, way, row) == 0) begin
          exp_ecc  = 1;
          exp_hit  = 0;
          exp_nh   = '0;
          exp_data = '0;
          tb_cover("lookup_uncorr_miss");
        end else tb_cover("lookup_uncorr_hit");
      end else begin
        // Position or flip timing not known exactly: the answer or the ecc miss.
        n_lenient++;
        if (r.hit === 1'b0 && r.errors.ecc === 1'b1 && r.next_hop == '0 && r.data == '0)
          lenient_ok = 1;
      end
    end
    if (exp_ecc) begin
      exp_hit  = 0;
      exp_nh   = '0;
      exp_data = '0;
    end
    if (r.hit) n_hits++;
    // Test-plan points: a checked hit per kind, a checked miss.
    if (!lenient_ok && r.hit === exp_hit && r.next_hop == exp_nh) begin
      tb_cover(exp_hit ? $sformatf("hit_kind_%0d", f.hkey.kind) : "miss");
      if (exp_hit && f.moving) tb_cover("lookup_during_move");
    end
    if (r.errors.ecc) n_ecc++;
    // A result damaged in the result FIFO keeps its place: tag, epoch, bad_kind as read;
    // ecc 1, hit 0, payload 0.
    if (fifo_damaged != 0 && r.errors.ecc === 1'b1 && r.hit === 1'b0 && r.next_hop == '0 &&
        r.data == '0 && !exp_ecc) begin
      fifo_damaged--;
      tb_cover("result_fifo_uncorr");
      lenient_ok = 1;
    end
    if (!lenient_ok && (r.hit !== exp_hit || r.next_hop != exp_nh || r.data != exp_data ||
                        r.errors.ecc !== exp_ecc || r.errors.bad_kind !== 1'b0))
      tb_error($sformatf(
               "result tag %04h %s accepted %0d epoch %0d: got hit %0d nh %05h data %03h ecc %0d bad_kind %0d, expected hit %0d nh %05h data %03h ecc %0d",
               r.tag,
               em_ref_model::key_str(
                   f.hkey
               ),
               f.accept_cycle,
               e,
               r.hit,
               r.next_hop,
               r.data,
               r.errors.ecc,
               r.errors.bad_kind,
               exp_hit,
               exp_nh,
               exp_data,
               exp_ecc
               ));
  endfunction
endclass

class em_env;
  virtual ilx_em_tb_if vif;
  em_ref_model model;
  em_cmd_host host;
  em_key_source keys;
  em_result_sink sink;
  em_apb_master apb;
  em_scoreboard sb;
  em_flip_agent flips;
  longint unsigned watchdog_cycles = 2_000_000;
  bit running;
  bit in_reset;
  bit init_done;
  longint unsigned first_ready;
  // Slot phase input: a pulse every phase_ratio cycles when drive_phase is set.
  bit drive_phase;
  int unsigned phase_ratio = 64;
  int unsigned phase_count;
  // Acceptance: keys accepted in every 64-cycle window with keys offered, the output
  // ready and a command in progress.
  bit accept_hist[64];
  bit window_ok[64];
  int unsigned hist_pos;
  int unsigned window_accepts;
  int unsigned window_bad = 64;  // cycles of the window that do not qualify
  int unsigned accept_min = 64;
  longint unsigned accept_windows;
  longint unsigned n_accepted;
  longint unsigned n_refused;  // cycles with a key offered and not taken
  bit check_phase;  // PHASE_EXT 1: ready low only after a phase pulse
  bit phase_prev;
  int unsigned accept_target = 63;  // keys per 64 cycles
  // CONTROL.SLOT_RATIO in force: the build's reset value, or +SLOT_RATIO=N written after
  // each init, or a test's own write (set_slot_ratio).
  int unsigned slot_ratio = TB_SLOT_RATIO;
  int unsigned ratio_arg;

  function new(virtual ilx_em_tb_if vif);
    this.vif = vif;
    model = new(TB_EM_ROWS, TB_EM_SEARCH);
    host = new(vif, model);
    keys = new(vif, model);
    sink = new(vif);
    apb = new(vif);
    sb = new(model, host);
    flips = new(model);
  endfunction

  // One clock edge: sample every port, update models, then drive.
  function void tick();
    ilx_em_key_t k;
    ilx_em_result_t r;
    bit key_taken, cmd_taken, qualified;
    int unsigned sum;
    tb_cycle++;
    key_taken = 0;
    cmd_taken = vif.cmd_tvalid === 1'b1 && vif.cmd_tready === 1'b1;
    if (vif.rst_ni === 1'b1 && !in_reset) begin
      if (!init_done && (vif.key_ready === 1'b1 || vif.cmd_tready === 1'b1) && first_ready == 0)
        first_ready = tb_cycle;
      host.sample_cpl();
      // A rehash's seed load and its quiet window end just before its completion: keys
      // accepted in most of the 64 cycles before an OK one were hashed across the load.
      if (host.n_cpl != 0 && host.done_cmds[$].t_done == tb_cycle &&
          host.done_cmds[$].op == EM_REHASH && host.done_cmds[$].status() == EM_ST_OK &&
          recent_accepts() >= 48)
        tb_cover("seed_load_under_lookups");
      key_taken = keys.sample(k);
      if (key_taken) begin
        sb.on_accept(k);
        n_accepted++;
      end
      sb.watch_valid(vif.result_valid === 1'b1);
      if (sink.sample(r)) sb.on_result(r);
      if (sb.inflight.size() > TB_OUT_CREDITS)
        tb_error($sformatf("%0d keys in flight, above OUT_CREDITS", sb.inflight.size()));
      // Phase input: a reserved cycle only in the cycle after a slot_phase_i pulse.
      if (check_phase && init_done && vif.key_valid === 1'b1 && vif.key_ready !== 1'b1 &&
          sb.inflight.size() < TB_OUT_CREDITS - 1 && !phase_prev)
        tb_error("key_ready low in a cycle that follows no slot_phase_i pulse");
      if (vif.key_valid === 1'b1 && vif.key_ready !== 1'b1 && init_done) n_refused++;
      phase_prev = vif.slot_phase === 1'b1;
      host.sample_cmd();
      // Acceptance windows
      qualified = init_done && vif.key_valid === 1'b1 && vif.result_ready === 1'b1 &&
          !host.idle() && host.outstanding[0].sent;
      // Running sums over the last 64 cycles.
      window_accepts = window_accepts - accept_hist[hist_pos] + key_taken;
      window_bad = window_bad - !window_ok[hist_pos] + !qualified;
      accept_hist[hist_pos] = key_taken;
      window_ok[hist_pos] = qualified;
      hist_pos = (hist_pos + 1) % 64;
      if (window_bad == 0) begin
        accept_windows++;
        if (window_accepts < accept_min) accept_min = window_accepts;
      end
    end else begin
      reset_window_hist();
    end
    if (vif.result_ready !== 1'b1) sb.ready_run_start = tb_cycle + 1;
    keys.drive(key_taken);
    sink.drive();
    host.drive(cmd_taken);
    if (drive_phase) begin
      phase_count = (phase_count + 1) % phase_ratio;
      vif.slot_phase <= phase_count == 0;
    end else vif.slot_phase <= 1'b0;
    if (tb_cycle > watchdog_cycles && running) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
      tb_stop_request = 1;
    end
  endfunction

  function int unsigned recent_accepts();
    int unsigned n = 0;
    foreach (accept_hist[i]) n += accept_hist[i];
    return n;
  endfunction

  task run_agents();
    forever begin
      @(posedge vif.clk);
      tick();
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Asynchronous reset at a random point inside a cycle, held for `cycles` edges.
  task reset(int unsigned cycles = 8);
    #(tb_rand(1, 2499) * 1ps);
    vif.rst_ni <= 1'b0;
    in_reset  = 1;
    init_done = 0;
    #1ps;
    host.on_reset();
    sb.on_reset();
    model.reset();
    ram_mon.reset();
    vif.key_valid  <= 1'b0;
    vif.cmd_tvalid <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    #(tb_rand(1, 2499) * 1ps);
    vif.rst_ni <= 1'b1;
    in_reset = 0;
  endtask

  // Init: STATUS.init_done within EM_ROWS + 512 cycles; no ready before it.
  task wait_init();
    logic [31:0] st;
    longint unsigned start = tb_cycle;
    longint unsigned t_read;
    first_ready = 0;
    do begin
      t_read = tb_cycle;
      apb.rd(REG_STATUS, st);
      if (st[0] !== 1'b1 && first_ready != 0 && first_ready <= t_read)
        tb_error($sformatf("key or command ready at cycle %0d before STATUS.init_done", first_ready
                 ));
      if (tb_cycle - start > EM_INIT_LIMIT + 64) begin
        tb_error($sformatf("init not done %0d cycles after reset", tb_cycle - start));
        tb_stop_request = 1;
        return;
      end
    end while (st[0] !== 1'b1);
    init_done = 1;
    tb_cover("init_done");
    tb_cover($sformatf("rows_%0dk", TB_EM_ROWS / 1024));
    slot_ratio = TB_SLOT_RATIO;  // CONTROL's reset value
    if (ratio_arg != 0) set_slot_ratio(ratio_arg);
  endtask

  // CONTROL.SLOT_RATIO at run time (PHASE_EXT 0), read back.
  task set_slot_ratio(int unsigned ratio, bit phase_ext = 0);
    logic [31:0] value = 32'(ratio) | (32'(phase_ext) << 16);
    apb.wr(REG_CONTROL, value);
    expect_reg(REG_CONTROL, value, "CONTROL after the SLOT_RATIO write");
    slot_ratio = ratio;
    tb_cover($sformatf("ratio_%0d", ratio));
    if (phase_ext) tb_cover("phase_ext");
  endtask

  task start();
    if ($value$plusargs("SLOT_RATIO=%d", ratio_arg) && (ratio_arg < 16 || ratio_arg > 256))
      tb_error($sformatf("+SLOT_RATIO=%0d is outside 16..256", ratio_arg));
    vif.rst_ni = 1'b1;
    #(1ps);
    vif.rst_ni = 1'b0;
    vif.key_valid = 1'b0;
    vif.result_ready = 1'b0;
    vif.cmd_tvalid = 1'b0;
    vif.cmd_tlast = 1'b0;
    vif.cmd_tdata = '0;
    vif.cpl_tready = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    vif.slot_phase = 1'b0;
    vif.key = '0;
    running = 1;
    in_reset = 1;
    fork
      run_agents();
    join_none
    repeat (4) @(posedge vif.clk);
    #(1ps);
    vif.rst_ni = 1'b1;
    in_reset   = 0;
    wait_init();
  endtask

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task wait_done(em_cmd c, int unsigned limit = 400_000);
    longint unsigned start = tb_cycle;
    while (!c.done && !tb_stop_request) begin
      @(posedge vif.clk);
      if (tb_cycle - start > limit) begin
        tb_error($sformatf("no completion for %s after %0d cycles", c.text, limit));
        tb_stop_request = 1;
        return;
      end
    end
  endtask

  task wait_idle(int unsigned limit = 2_000_000);
    longint unsigned start = tb_cycle;
    while (!host.idle() && !tb_stop_request) begin
      @(posedge vif.clk);
      if (tb_cycle - start > limit) begin
        tb_error($sformatf(
                 "%0d commands still outstanding after %0d cycles", host.outstanding.size(), limit
                 ));
        tb_stop_request = 1;
        return;
      end
    end
  endtask

  task insert(ilx_em_hkey_t k, logic [NH_W-1:0] next_hop, logic [EM_DATA_W-1:0] data,
              output em_cmd c);
    c = host.insert(k.kind, k.table_id, k.value, next_hop, data);
    wait_done(c);
  endtask

  task delete_key(ilx_em_hkey_t k, output em_cmd c);
    c = host.delete_key(k.kind, k.table_id, k.value);
    wait_done(c);
  endtask

  // Random keys into the table until it holds `target` entries (or TABLE_FULL); at most
  // `window` commands outstanding. Returns the TABLE_FULL count.
  task fill(int unsigned target, int kind = -1, int table_id = -1, int unsigned window = 4,
            bit stop_at_full = 1);
    em_cmd pending[$];
    int unsigned fulls = 0;
    while (model.set_size() < target && !tb_stop_request) begin
      ilx_em_hkey_t k = em_key_source::random_hkey(kind, table_id);
      em_cmd c;
      if (model.present_now(k)) continue;
      c = host.insert(k.kind, k.table_id, k.value, 20'(tb_rand(1, 20'hFFFFF)),
                      12'(tb_rand(0, 12'hFFF)));
      pending.push_back(c);
      if (c.exp.status == EM_ST_TABLE_FULL) begin
        fulls++;
        if (stop_at_full) break;
      end
      while (pending.size() >= window && !tb_stop_request) begin
        wait_done(pending[0]);
        void'(pending.pop_front());
      end
      if (model.set_size() % 256 == 0) keys.refresh();
    end
    foreach (pending[i]) wait_done(pending[i]);
    keys.refresh();
  endtask

  // A random absent key whose insert needs at least `min_moves` moves (and at most
  // `max_moves`); 0 if none found in `tries`.
  function bit find_mover(int unsigned min_moves, int unsigned max_moves, int unsigned tries,
                          output ilx_em_hkey_t k, ref em_node_t path[$], ref em_node_t nodes[$],
                          input int kind = -1, input int table_id = -1);
    for (int unsigned t = 0; t < tries; t++) begin
      int moves;
      k = em_key_source::random_hkey(kind, table_id);
      moves = model.plan(k, path, nodes);
      if (moves >= int'(min_moves) && moves <= int'(max_moves)) return 1;
    end
    return 0;
  endfunction

  // Keys held at the nodes of a path (the entries its moves carry) and the new key.
  function void path_keys(ref em_node_t path[$], input ilx_em_hkey_t k, ref ilx_em_hkey_t keys[$]);
    keys.delete();
    keys.push_back(k);
    for (int i = 1; i < path.size(); i++)
    keys.push_back(em_ref_model::entry_hkey(model.img[path[i].way][path[i].row]));
  endfunction

  // Every key of S looked up once, in turn (keys with an avoided row excepted); the
  // scoreboard checks each result as it comes.
  task lookup_all(string where, int unsigned limit = 200_000);
    ilx_em_hkey_t all[$];
    bit was_enabled = keys.enabled;
    longint unsigned start = tb_cycle;
    model.current_keys(all);
    keys.sweep = all;
    keys.enabled = 1;
    while (keys.sweep.size() != 0 && !tb_stop_request) begin
      @(posedge vif.clk);
      if (tb_cycle - start > limit) begin
        tb_error($sformatf("%s: %0d keys not yet looked up", where, keys.sweep.size()));
        break;
      end
    end
    keys.enabled = was_enabled;
    if (all.size() != 0) tb_cover("lookup_all");
    tb_info($sformatf("%s: every key of S looked up (%0d)", where, all.size()));
  endtask

  // Read a register and compare it with an expected value.
  task expect_reg(logic [11:0] addr, logic [31:0] expected, string name,
                  logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] got;
    apb.rd(addr, got);
    if ((got & mask) !== (expected & mask))
      tb_error($sformatf(
               "%s (%03h) reads %08h, expected %08h (mask %08h)", name, addr, got, expected, mask));
  endtask

  task expect_seeds(string where);
    int errors_before = tb_errors;
    bit loaded = 0;
    for (int w = 0; w < EM_WAYS; w++) begin
      expect_reg(REG_SEED_LO0 + 12'(8 * w), model.seeds[w][31:0], $sformatf(
                 "%s: SEED_LO[%0d]", where, w));
      expect_reg(REG_SEED_LO0 + 12'(8 * w + 4), model.seeds[w][63:32], $sformatf(
                 "%s: SEED_HI[%0d]", where, w));
    end
    // A seed that a rehash loaded, read back.
    foreach (model.seeds[w]) if (model.seeds[w] != EM_RESET_SEED[w]) loaded = 1;
    if (tb_errors == errors_before && loaded) tb_cover("seed_readback");
  endtask

  // Repair after an uncorrectable word: clear the row, re-insert the key it held.
  task repair_row(int way, int row);
    ilx_em_entry_t held = model.img[way][row];
    bit was_present = held.valid && model.present_now(em_ref_model::entry_hkey(held));
    em_cmd c = host.row_cmd(1, way, row);
    wait_done(c);
    if (c.exp.row_state == EM_ROW_UNCORR) tb_cover("clear_row_uncorr");
    if (was_present) begin
      insert(em_ref_model::entry_hkey(held), held.next_hop, held.data, c);
      if (c.status() == EM_ST_OK) tb_cover("reinsert_ok");
    end
  endtask

  // Every row of every way, as the macros hold it, equals the model's image.
  function int unsigned compare_rows(string where);
    int unsigned bad = 0;
    foreach (model.img[w])
    foreach (model.img[w][r]) begin
      ilx_em_entry_t got = ram_mon.shadow_entry(w, r);
      ilx_em_entry_t exp = model.img[w][r];
      bit differs = exp.valid ? got !== exp : got.valid !== 1'b0;
      if (differs) begin
        bad++;
        if (bad <= 5)
          tb_error($sformatf(
                   "%s: way %0d row %0d holds valid %0d %s nh %05h, model valid %0d %s nh %05h",
                   where,
                   w,
                   r,
                   got.valid,
                   em_ref_model::key_str(
                       em_ref_model::entry_hkey(got)
                   ),
                   got.next_hop,
                   exp.valid,
                   em_ref_model::key_str(
                       em_ref_model::entry_hkey(exp)
                   ),
                   exp.next_hop
                   ));
      end
    end
    if (bad > 5) tb_error($sformatf("%s: %0d rows differ from the model", where, bad));
    return bad;
  endfunction

  // Wait until every command has completed and every key has its result.
  task drain(int unsigned limit = 2_000_000);
    longint unsigned start = tb_cycle;
    wait_idle(limit);
    keys.enabled   = 0;
    sink.stall_pct = 0;
    sink.hold_low  = 0;
    while (sb.inflight.size() != 0 && !tb_stop_request) begin
      @(posedge vif.clk);
      if (tb_cycle - start > limit) begin
        tb_error($sformatf("%0d keys without a result", sb.inflight.size()));
        return;
      end
    end
    repeat (20) @(posedge vif.clk);
    if (vif.result_valid === 1'b1) tb_error("result valid with no key in flight");
  endtask

  function void report_summary();
    tb_info($sformatf(
            "keys accepted %0d, results %0d (hits %0d, ecc %0d, bad_kind %0d, lenient %0d), completions %0d, epoch %0d, entries %0d",
            n_accepted,
            sb.n_results,
            sb.n_hits,
            sb.n_ecc,
            sb.n_bad_kind,
            sb.n_lenient,
            host.n_cpl,
            model.epoch,
            model.set_size()
            ));
    // Every test: latency with the output ready from accept to result (target <= 12).
    if (sb.lat_ready_count != 0) tb_metric("em_latency_ready_max", sb.lat_ready_max, "<=12");
    foreach (tb_cover_hits[n]) $display("COVER %s %0d", n, tb_cover_hits[n]);
  endfunction

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  function void reset_window_hist();
    foreach (window_ok[i]) window_ok[i] = 0;
    foreach (accept_hist[i]) accept_hist[i] = 0;
    window_bad = 64;
    window_accepts = 0;
  endfunction

  function void reset_accept_window();
    reset_window_hist();
    accept_min = 64;
    accept_windows = 0;
  endfunction

  function void metric_accept(string name);
    if (accept_windows == 0) tb_error($sformatf("%s: no 64-cycle window measured", name));
    tb_metric(name, accept_min, $sformatf(">=%0d", accept_target));
    tb_metric({name, "_windows"}, accept_windows, "info");
  endfunction

  // Test-plan point: the acceptance target met over at least one window.
  function void cover_accept(string name);
    if (accept_windows != 0 && accept_min >= accept_target) tb_cover(name);
  endfunction

  // Insert time, queued-to-completion excluded: from the beat's accept to the completion.
  function void metric_insert_time(string name, ref em_cmd cmds[$], input string mean_target,
                                   input string worst_target);
    longint unsigned sum = 0, worst = 0;
    int unsigned n = 0;
    foreach (cmds[i]) begin
      if (!cmds[i].done) continue;
      sum += cmds[i].duration();
      if (cmds[i].duration() > worst) worst = cmds[i].duration();
      n++;
    end
    if (n == 0) begin
      tb_error($sformatf("%s: no command timed", name));
      return;
    end
    tb_metric({name, "_mean"}, real'(sum) / n, mean_target);
    tb_metric({name, "_worst"}, worst, worst_target);
  endfunction
endclass

typedef class em_test;
em_test em_test_registry[string];

// Test base: configure() before reset, run() after init; the top drains and decides.
virtual class em_test;
  string name;
  em_env env;
  longint unsigned max_cycles = 2_000_000;
  bit needs_dut = 1;  // 0: a model-only test, no reset or init
  string required[$];  // test-plan cover points the test must reach

  function new(string name);
    this.name = name;
    em_test_registry[name] = this;
  endfunction

  virtual function void configure();
  endfunction

  pure virtual task run();
endclass
