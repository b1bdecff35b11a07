// Route-test helpers that need the layout model or the SRAM fault models: words per bank of
// the live route set, live blocks read back from the write monitor's shadow, bit flips in
// route and allocator-map RAMs, the uncorrectable-error log, and ROUTE_RECLAIM with its checks.
package ilx_route_tb_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;

  // One array of a live trie: pool 0..10 node bank, 11 result bank.
  typedef struct {
    int unsigned pool;
    int unsigned base;
    int unsigned words;
    logic [12:0] owner;  // {vrf, af}
  } live_block_t;

  // One record of an ECC log (Ilex-LPM interface, Registers: ECC_*_HEAD0..2).
  typedef struct {
    bit uncorr;
    int unsigned ram_id;
    int unsigned addr;
    int unsigned syndrome;
    bit table_valid;
    logic [VRF_W-1:0] vrf;
    bit af;
  } ecc_record_t;

  // What a lookup meets while a route word is uncorrectable.
  typedef enum {
    DAMAGE_NONE,
    DAMAGE_VRF,   // VRF entry of the table
    DAMAGE_NODE   // node word at `level` on `path`
  } damage_e;

  virtual class ilx_route_ecc_test extends ilx_route_test;
    // Damage in place: keys of that table are checked here, the scoreboard skips lpm_ecc.
    damage_e damage;
    logic [VRF_W-1:0] damage_vrf;
    bit damage_af;
    int unsigned damage_level;
    logic [63:0] damage_path;
    longint unsigned damage_from;
    longint unsigned damage_until;
    longint unsigned n_damage_seen;  // results that read the bad word, flagged as specified
    ilx_key_t key_of[logic [TAG_W-1:0]];
    longint unsigned acc_cycle[logic [TAG_W-1:0]];
    bit monitor_started;
    localparam int unsigned GUARD = 64;  // keys this close to a change may see either side

    function new(string name);
      super.new(name);
    endfunction

    // ---- layout and live blocks ----------------------------------------------------------
    // Words per route pool of the live route set, from the layout model (route tables only).
    function void layout_words(output int unsigned w[NUM_LPM_POOLS], input int tbl = -1,
                               input bit skip = 0);
      ilx_table_layout lay = new();
      foreach (env.model.live[t])
      foreach (env.model.live[t].nh[k]) begin
        if (tbl >= 0 && (skip ? (int'(t) == tbl) : (int'(t) != tbl))) continue;
        lay.add(k[83:72], k[71], int'(k[70:64]), k[63:0]);
      end
      lay.words(w);
    endfunction

    function int unsigned sum_words(int unsigned w[NUM_LPM_POOLS]);
      int unsigned s = 0;
      foreach (w[p]) s += w[p];
      return s;
    endfunction

    // Words left allocated when the node at `level` on `path` of (vrf, af) is unreadable:
    // every array of that node and below (its own word sits in its parent's array, which a
    // walk can still free).
    function void subtree_words(logic [VRF_W-1:0] vrf, bit af, int unsigned level,
                                logic [63:0] path, output int unsigned w[NUM_LPM_POOLS]);
      ilx_table_layout lay = new();
      logic [12:0] t = ilx_ref_route::tkey(vrf, af);
      if (env.model.live.exists(t))
        foreach (env.model.live[t].nh[k])
        if (int'(k[70:64]) > STRIDE * level && prefix_mask(
                k[63:0], STRIDE * level
            ) == prefix_mask(
                path, STRIDE * level
            ))
          lay.add(vrf, af, int'(k[70:64]), k[63:0]);
      lay.words(w);
      for (int unsigned b = 0; b <= level; b++) w[b] = 0;
    endfunction

    function bit vrf_entry(logic [VRF_W-1:0] vrf, bit af, output ilx_vrf_entry_t v);
      logic [NODE_DATA_W-1:0] d;
      v = '0;
      if (!env.mem.get(MEM_VRF, int'({vrf, af}), d)) return 0;
      v = ilx_vrf_entry_t'(d[VRF_DATA_W-1:0]);
      return 1;
    endfunction

    function ilx_node_t node_word(int unsigned level, int unsigned addr);
      logic [NODE_DATA_W-1:0] d;
      void'(env.mem.get(level, addr, d));
      return ilx_node_t'(d);
    endfunction

    // Node addresses on the path of addr, level 0 first, from the shadow.
    function void node_path(logic [VRF_W-1:0] vrf, bit af, logic [63:0] addr,
                            ref int unsigned addrs[$]);
      ilx_vrf_entry_t v;
      ilx_node_t n;
      int unsigned a;
      addrs.delete();
      if (!vrf_entry(vrf, af, v) || !v.root_valid) return;
      a = v.root_ptr;
      for (int level = 0; level < (af ? LEVELS : V4_LEVELS); level++) begin
        logic [5:0] chunk;
        addrs.push_back(a);
        n = node_word(level, a);
        chunk = prefix_chunk(addr, LEVEL_W'(level));
        if (!n.ext_bitmap[chunk] || level + 1 >= (af ? LEVELS : V4_LEVELS)) break;
        a = n.child_base | $countones(n.ext_bitmap & ((64'h1 << chunk) - 1));
      end
    endfunction

    static function int unsigned pow2_ceil(int unsigned n);
      int unsigned p = 1;
      while (p < n) p <<= 1;
      return p;
    endfunction

    function void walk_blocks(logic [12:0] t, int unsigned level, int unsigned addr,
                              ref live_block_t blocks[$]);
      ilx_node_t   n = node_word(level, addr);
      int unsigned m = $countones(n.int_bitmap);
      int unsigned kids = $countones(n.ext_bitmap);
      if (m != 0)
        blocks.push_back('{pool: POOL_RESULT, base: int'(n.result_base),
                         words: pow2_ceil((m + LANES - 1) / LANES), owner: t});
      if (kids != 0 && level + 1 < (t[0] ? LEVELS : V4_LEVELS)) begin
        blocks.push_back('{pool: level + 1, base: int'(n.child_base), words: pow2_ceil(kids),
                         owner: t});
        for (int unsigned j = 0; j < kids; j++)
        walk_blocks(t, level + 1, int'(n.child_base) | j, blocks);
      end
    endfunction

    // Every array the live tries reach, read from the shadow of the table RAMs.
    function void live_blocks(ref live_block_t blocks[$]);
      blocks.delete();
      foreach (env.mem.banks[MEM_VRF].data[a]) begin
        ilx_vrf_entry_t v = ilx_vrf_entry_t'(env.mem.banks[MEM_VRF].data[a][VRF_DATA_W-1:0]);
        if (!v.root_valid) continue;
        blocks.push_back('{pool: 0, base: int'(v.root_ptr), words: 1, owner: 13'(a)});
        walk_blocks(13'(a), 0, int'(v.root_ptr), blocks);
      end
    endfunction

    // ---- RAMs and flips --------------------------------------------------------------------
    // Wrapper path of a route bank (MEM_* ids) as the fault package names it.
    function string route_ram(int unsigned bank);
      string p = env.mem.banks[bank].path;
      if (ilx_sram_fault_pkg::ends_with(p, ".g_macros")) p = p.substr(0, p.len() - 10);
      return p;
    endfunction

    // Allocator map RAM of a pool, found by the suffix of its wrapper path.
    function string map_ram(int unsigned pool);
      ilx_sram_fault_pkg::path_list_t hits;
      string found = "";
      hits = ilx_sram_fault_pkg::find_ram($sformatf("[%0d].u_map", pool));
      foreach (hits[i])
      if (ilx_sram_fault_pkg::find_text(hits[i].tolower(), "alloc", 0) >= 0) found = hits[i];
      if (found == "")
        tb_error($sformatf("no macro-based allocator map RAM for pool %0d in this build", pool));
      return found;
    endfunction

    // Two flipped data bits: uncorrectable. The same call again restores the word.
    function void flip2(string ram, int unsigned word, int unsigned bit_a, int unsigned bit_b);
      if (ram == "") return;
      ilx_sram_fault_pkg::flip(ram, word, bit_a);
      ilx_sram_fault_pkg::flip(ram, word, bit_b);
    endfunction

    // ---- ECC logs ----------------------------------------------------------------------------
    // Pops every record of one log (uncorrectable when ue).
    task read_log(bit ue, ref ecc_record_t recs[$]);
      logic [31:0] h0, h1, h2;
      for (int i = 0; i < 40; i++) begin
        env.apb.rd(ue ? REG_ECC_UE_HEAD0 : REG_ECC_CE_HEAD0, h0);
        if (!h0[31]) break;
        env.apb.rd(ue ? REG_ECC_UE_HEAD1 : REG_ECC_CE_HEAD1, h1);
        env.apb.rd(ue ? REG_ECC_UE_HEAD2 : REG_ECC_CE_HEAD2, h2);
        recs.push_back('{uncorr: h0[30], ram_id: h0[29:24], addr: h1[16:0], syndrome: h0[9:0],
                       table_valid: h2[31], vrf: h2[11:0], af: h2[12]});
        env.apb.wr(ue ? REG_ECC_UE_POP : REG_ECC_CE_POP, 0);
      end
    endtask

    // The uncorrectable log holds records of exactly the given words (RAM id, address), at
    // least one; route-table RAMs name table t, other RAMs no table.
    ecc_record_t last_ue[$];  // records popped by the last expect_ue_records

    task expect_ue_records(int unsigned ram_ids[$], int unsigned addrs[$], int t, string what);
      ecc_record_t recs[$];
      read_log(1, recs);
      last_ue = recs;
      if (recs.size() == 0) tb_error($sformatf("%s: no record in the uncorrectable log", what));
      foreach (recs[i]) begin
        bit known = 0;
        bit route_ram_id = recs[i].ram_id <= RAM_ID_RESULT;
        foreach (ram_ids[k])
        if (recs[i].ram_id == ram_ids[k] && recs[i].addr == addrs[k]) known = 1;
        tb_info($sformatf(
                "%s: UE record RAM %0d address %0d table %0d vrf %0d af %0d",
                what,
                recs[i].ram_id,
                recs[i].addr,
                recs[i].table_valid,
                recs[i].vrf,
                recs[i].af
                ));
        if (!known)
          tb_error($sformatf(
                   "%s: UE record RAM %0d address %0d was not injected",
                   what,
                   recs[i].ram_id,
                   recs[i].addr
                   ));
        if (!recs[i].uncorr)
          tb_error($sformatf("%s: UE log record without the uncorrectable bit", what));
        if (route_ram_id && t >= 0 && !(recs[i].table_valid && {recs[i].vrf, recs[i].af} == 13'(t)))
          tb_error($sformatf(
                   "%s: UE record names table %0d vrf %0d af %0d, expected vrf %0d af %0d",
                   what,
                   recs[i].table_valid,
                   recs[i].vrf,
                   recs[i].af,
                   t >> 1,
                   t & 1
                   ));
        if (!route_ram_id && recs[i].table_valid)
          tb_error($sformatf("%s: UE record of RAM %0d names a route table", what, recs[i].ram_id));
      end
    endtask

    // ---- lookups while a word is bad ---------------------------------------------------------
    // Longest route of the table at epoch e no longer than max_len; 0 hit for none (default
    // counted as len 0).
    function ilx_route_ans_t lookup_upto(logic [VRF_W-1:0] vrf, bit af, logic [63:0] addr,
                                         epoch_t e, int unsigned max_len);
      ilx_route_ans_t ans;
      logic [12:0] t = ilx_ref_route::tkey(vrf, af);
      logic [NH_W-1:0] hop;
      ans = '{hit: 0, nh: '0, len: 0};
      for (int len = int'(max_len); len >= 1; len--) begin
        logic [83:0] k = ilx_ref_route::rkey(vrf, af, len, addr);
        if (env.model.routes.exists(k) && env.model.routes[k].at(e, hop)) begin
          ans = '{hit: 1, nh: hop, len: len};
          return ans;
        end
      end
      if (env.model.defaults.exists(t) && env.model.defaults[t].at(e, hop))
        ans = '{hit: 1, nh: hop, len: 0};
      return ans;
    endfunction

    // Ilex-LPM interface, Errors on lookup: a key that reads the bad word has lpm_ecc and
    // the deepest match above it (VRF entry: no hit); no other key has lpm_ecc.
    function void check_damage(ilx_key_t k, longint unsigned acc, ilx_result_t r, epoch_t e);
      logic [63:0] a = k.af ? k.dst[127:64] : {k.dst[127:96], 32'h0};
      bit reads;
      damage_e kind = damage;
      if (kind != DAMAGE_NONE || damage_until != 0) begin
        if (acc + GUARD >= damage_from && acc <= damage_from + GUARD) return;
        if (damage_until != 0 && acc + GUARD >= damage_until && acc <= damage_until + GUARD) return;
        if (acc < damage_from || (damage_until != 0 && acc > damage_until)) kind = DAMAGE_NONE;
      end
      reads = kind != DAMAGE_NONE && k.vrf == damage_vrf && k.af == damage_af &&
          (kind == DAMAGE_VRF ||
           prefix_mask(a, STRIDE * damage_level) ==
          prefix_mask(damage_path, STRIDE * damage_level));
      if (r.errors.lpm_ecc != reads) begin
        tb_error($sformatf(
                 "tag %0h vrf %0d %s %h: lpm_ecc %0d, the key %s the bad word",
                 r.tag,
                 k.vrf,
                 af_name(
                     k.af
                 ),
                 a,
                 r.errors.lpm_ecc,
                 reads ? "reads" : "does not read"
                 ));
        return;
      end
      if (!reads) return;
      n_damage_seen++;
      if (kind == DAMAGE_VRF) begin
        if (r.route_hit || r.next_hop != 0)
          tb_error($sformatf(
                   "tag %0h: bad VRF entry, got hit %0d nh %0h; expected no hit",
                   r.tag,
                   r.route_hit,
                   r.next_hop
                   ));
      end else begin
        ilx_route_ans_t want = lookup_upto(k.vrf, k.af, a, e, STRIDE * damage_level);
        if (want.hit != r.route_hit || (want.hit && (r.next_hop != want.nh ||
                                                     int'(r.route_len) != want.len)))
          tb_error($sformatf(
                   "tag %0h %h: bad node at level %0d, got hit %0d nh %0h len %0d; expected hit %0d nh %0h len %0d",
                   r.tag,
                   a,
                   damage_level,
                   r.route_hit,
                   r.next_hop,
                   r.route_len,
                   want.hit,
                   want.nh,
                   want.len
                   ));
      end
    endfunction

    task port_monitor();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_ni !== 1'b1) continue;
        if (env.vif.key_valid && env.vif.key_ready) begin
          key_of[env.vif.key.tag] = env.vif.key;
          acc_cycle[env.vif.key.tag] = tb_cycle;
        end
        if (env.vif.result_valid && env.vif.result_ready && key_of.exists(env.vif.result.tag)) begin
          // The table does not change while a word is bad; the latest state answers.
          check_damage(key_of[env.vif.result.tag], acc_cycle[env.vif.result.tag], env.vif.result,
                       64'hFFFF_FFFF_FFFF_FFFF);
          key_of.delete(env.vif.result.tag);
          acc_cycle.delete(env.vif.result.tag);
        end
      end
    endtask

    function void start_monitor();
      if (monitor_started) return;
      monitor_started = 1;
      fork
        port_monitor();
      join_none
    endfunction

    // The bad word is in place from the next clock edge.
    function void begin_damage(damage_e kind, logic [VRF_W-1:0] vrf, bit af, int unsigned level = 0,
                               logic [63:0] path = '0);
      damage = kind;
      damage_vrf = vrf;
      damage_af = af;
      damage_level = level;
      damage_path = path;
      damage_from = tb_cycle + 1;
      damage_until = 0;
      n_damage_seen = 0;
      env.sb.lpm_ecc_ok = 1;  // flagged results are checked by check_damage
    endfunction

    // The bad word can no longer be read (the table was flushed); keys in flight drain first.
    task end_damage();
      damage_until = tb_cycle;
      env.wait_cycles(4 * GUARD);
      damage = DAMAGE_NONE;
      env.sb.lpm_ecc_ok = 0;
    endtask

    // ---- ROUTE_RECLAIM -------------------------------------------------------------------------
    // Route commands queued right behind a ROUTE_RECLAIM (none unless a test adds them).
    virtual function void behind_reclaim(ref ilx_cmd after[$]);
    endfunction

    // Sends ROUTE_RECLAIM under saturating lookups with the output always ready, then the
    // commands of behind_reclaim(); checks completion, data and order, intake (63 in every
    // 64 cycles), and FREE_WORDS against the layout model once all is done. A table whose
    // VRF entry is unreadable (unreadable_table) is not walked: its words count as free.
    task reclaim_checked(string where, int unreadable_table = -1);
      ilx_cmd after[$];
      int unsigned w[NUM_LPM_POOLS];
      int unsigned fw[NUM_POOLS];
      int unsigned stall = env.sink.stall_pct;
      int unsigned gap = env.keys.gap_pct;
      int unsigned want;
      ilx_cmd c;
      logic [31:0] ep;
      env.quiesce();
      layout_words(w, unreadable_table, 1);
      want = sum_words(w);
      env.keys.gap_pct = 0;
      env.sink.stall_pct = 0;
      env.wait_cycles(100);
      env.keys.start_measure();
      c = env.host.reclaim();
      behind_reclaim(after);
      env.host.wait_done(c);
      note_time(c);
      while (env.keys.win_count < 8) env.wait_cycles(64);  // a short reclaim: more windows
      foreach (after[i]) begin
        env.host.wait_done(after[i]);
        if (after[i].t_done < c.t_done)
          tb_error($sformatf(
                   "%s: %s completed before the reclaim in front of it", where, after[i].describe()
                   ));
      end
      env.keys.stop_measure();
      env.apb.rd(REG_EPOCH, ep);
      tb_info($sformatf(
              "%s: ROUTE_RECLAIM %s data %0d (live words %0d) in %0d cycles, epoch %0d",
              where,
              c.status.name(),
              c.data,
              want,
              c.duration(),
              c.epoch
              ));
      if (c.status != ST_OK) tb_error($sformatf("%s: ROUTE_RECLAIM %s", where, c.status.name()));
      if (c.data != want)
        tb_error($sformatf(
                 "%s: ROUTE_RECLAIM data %0d, the live tries hold %0d words", where, c.data, want));
      if (c.epoch > ep)
        tb_error($sformatf(
                 "%s: ROUTE_RECLAIM epoch %0d above the epoch register %0d", where, c.epoch, ep));
      tb_metric("reclaim_keys_per_64_min", env.keys.win_min, ">=63");
      tb_metric("reclaim_cycles", c.duration(), "info");
      if (env.keys.win_count == 0) tb_error($sformatf("%s: no intake window measured", where));
      else if (env.keys.win_min < 63)
        tb_error(
            $sformatf(
            "%s: intake %0d keys in a 64-cycle window during ROUTE_RECLAIM", where, env.keys.win_min
            ));
      env.keys.gap_pct   = gap;
      env.sink.stall_pct = stall;
      if (unreadable_table < 0) env.check_free_words({where, ": after ROUTE_RECLAIM"});
      else begin
        env.quiesce();
        layout_words(w, unreadable_table, 1);
        env.read_free_words(fw);
        for (int p = 0; p < NUM_LPM_POOLS; p++)
        if (fw[p] != init_free_words(p) - w[p])
          tb_error($sformatf(
                   "%s: after ROUTE_RECLAIM FREE_WORDS[%0d] = %0d, expected %0d (table %0h not walked)",
                   where,
                   p,
                   fw[p],
                   init_free_words(
                       p
                   ) - w[p],
                   unreadable_table
                   ));
      end
    endtask

    // FREE_WORDS of the route pools equal init - live words - held[p].
    task expect_route_free(int unsigned held[NUM_LPM_POOLS], string where);
      int unsigned w[NUM_LPM_POOLS];
      int unsigned fw[NUM_POOLS];
      env.quiesce();
      layout_words(w);
      env.read_free_words(fw);
      for (int p = 0; p < NUM_LPM_POOLS; p++)
        if (fw[p] != init_free_words(p) - w[p] - held[p])
          tb_error($sformatf(
                   "%s: FREE_WORDS[%0d] = %0d, expected %0d (%0d live, %0d held)",
                   where,
                   p,
                   fw[p],
                   init_free_words(
                       p
                   ) - w[p] - held[p],
                   w[p],
                   held[p]
                   ));
    endtask
  endclass
endpackage
