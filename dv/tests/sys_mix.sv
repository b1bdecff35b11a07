// System mix: a line card's load at once. Saturating keys over many VRFs and ACL tables, route
// churn with flushes and a ROUTE_RECLAIM, ACL replacements, output stalls, SLOT_RATIO changes,
// single-bit table errors, register reads, and a reset under traffic followed by a reload.
package sys_mix_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import ilx_table_pkg::*;

  // A word holding one flipped bit: its RAM id, address and the route table {vrf, af} its
  // records must name (-1: a RAM outside the route tables).
  typedef struct {
    int unsigned ram_id;
    int unsigned addr;
    int ctx;
    longint unsigned cycle;
  } mix_site_t;

  typedef class sys_mix_test;

  // Checks ROUTE_RECLAIM data in the cycle its completion arrives: the route model then holds
  // exactly the commands ahead of it, and the commands behind it wait for it.
  class mix_reclaim_listener extends ilx_cpl_listener;
    sys_mix_test test;
    function new(sys_mix_test test);
      this.test = test;
    endfunction
    virtual function void on_cpl(ilx_cmd c);
      if (!c.raw && !c.aborted && c.opcode == OP_ROUTE_RECLAIM) test.check_reclaim(c);
    endfunction
  endclass

  class mix_port_observer extends ilx_cycle_observer;
    sys_mix_test test;
    function new(sys_mix_test test);
      this.test = test;
    endfunction
    virtual function void on_cycle(virtual ilx_tb_if vif);
      test.on_ports(vif);
    endfunction
  endclass

  class sys_mix_test extends ilx_acl_test;
    int unsigned n_load_v4;
    int unsigned n_load_v6;
    int unsigned n_route_a;  // route commands before the reset
    int unsigned n_route_b;  // after the reload
    int unsigned n_acl_a;  // ACL replacements before the reset
    int unsigned n_acl_b;
    logic [VRF_W-1:0] vrfs[$];
    int unsigned tables[$];
    logic [63:0] clusters[2][$];

    // Port monitor, per reset generation.
    longint unsigned acc_n, del_n, cpl_n, cmd_pkts, cmd_first;
    bit live;  // key_ready seen since reset
    longint unsigned last_reserved;  // last refusal with output credit left
    int unsigned ratio_now = 64;
    int unsigned ratio_prev = 64;
    bit ratio_fresh;  // no reserved refusal since the last CTRL write
    longint unsigned ratio_changed;
    longint unsigned n_reserved;
    longint unsigned n_credit_stall;
    int unsigned n_intake_err;  // refusals closer than SLOT_RATIO with credit left
    int unsigned good_run, win_len, win_acc;
    int unsigned win_min = 64;
    longint unsigned win_count;

    // Flipped words, never flipped twice (memory keeps them across a reset).
    mix_site_t sites[longint unsigned];
    string ram_paths_all[$];
    ecc_record_t logged[$];  // corrected records popped since reset, in order
    longint unsigned n_ce_records;
    longint unsigned n_flips;
    longint unsigned n_flips_route;  // since the counter bases were read
    logic [31:0] corr_base, uncorr_base;

    // Register reads in flight: counters against the port counts, first read sets the base.
    bit have_base[4];
    longint unsigned cnt_base[4];
    logic [31:0] last_epoch_read;
    int unsigned n_reg_reads;

    ilx_cmd raw_bad[$];
    ilx_cmd reclaims[$];
    int unsigned n_reclaim_checked;
    int unsigned n_acl_oom;
    int unsigned n_acl_done;
    int unsigned route_issued;
    bit stop_workers;
    bit quiet;  // output always ready, SLOT_RATIO 64: the intake windows count
    mix_reclaim_listener reclaim_listener;

    function new(string name, int unsigned n_route_a, int unsigned n_route_b, int unsigned n_acl_a,
                 int unsigned n_acl_b);
      super.new(name);
      this.n_route_a = n_route_a;
      this.n_route_b = n_route_b;
      this.n_acl_a = n_acl_a;
      this.n_acl_b = n_acl_b;
      n_load_v4 = 160;
      n_load_v6 = 60;
      max_cycles = 1_500_000;
      vrfs = '{0, 1, 2, 3, 5, 8, 13, 21, 34, 47, 62, 63};
      tables = '{1, 2, 3, 7};
    endfunction

    virtual function void configure();
      super.configure();
      env.sink.stall_pct = 15;
      env.sink.burst_max = 8;
      env.host.cpl_stall_pct = 10;
      env.host.cmd_gap_pct = 5;
      acl_keys.acl_pct = 40;
      env.keys.gen.bad_vrf_pct = 2;
      env.keys.gen.random_pct = 15;
      env.keys.gen.vrfs = vrfs;
      reclaim_listener = new(this);
      env.host.listeners.push_back(reclaim_listener);
    endfunction

    // ---- port monitor -------------------------------------------------------------------
    // Every refused key with output credit left (fewer than OUT_CREDITS results between
    // accept and delivery) must be the reserved cycle: at most one per SLOT_RATIO cycles.
    longint unsigned trace_from = 1, trace_to = 0;  // +MIX_TRACE=<from>:<to> prints the ports

    function void parse_trace();
      string tr;
      if ($value$plusargs("MIX_TRACE=%s", tr)) begin
        int colon = -1;
        for (int i = 0; i < tr.len(); i++) if (tr.substr(i, i) == ":") colon = i;
        if (colon > 0) begin
          trace_from = tr.substr(0, colon - 1).atoi();
          trace_to   = tr.substr(colon + 1, tr.len() - 1).atoi();
        end
      end
    endfunction

    function void on_ports(virtual ilx_tb_if vif);
      bit kv, kr, rv, rr;
      if (vif.rst_ni !== 1'b1) begin
        acc_n = 0;
        del_n = 0;
        cpl_n = 0;
        cmd_pkts = 0;
        cmd_first = 0;
        in_packet = 0;
        live = 0;
        last_reserved = 0;
        good_run = 0;
        win_len = 0;
        win_acc = 0;
        return;
      end
      kv = vif.key_valid === 1'b1;
      kr = vif.key_ready === 1'b1;
      rv = vif.result_valid === 1'b1;
      rr = vif.result_ready === 1'b1;
      if (kr) live = 1;
      if (tb_cycle >= trace_from && tb_cycle <= trace_to)
        tb_info($sformatf(
                "port: key %0d/%0d result %0d/%0d outstanding %0d", kv, kr, rv, rr, acc_n - del_n));
      if (live && kv && !kr) begin
        // With credit left only the reserved cycle may refuse a key.
        if (acc_n - del_n < TB_OUT_CREDITS) begin
          int unsigned gap;
          // A new SLOT_RATIO may take effect at the end of the old ratio's period.
          gap = ratio_now;
          if ((ratio_fresh || tb_cycle - ratio_changed < 512) && ratio_prev < gap) gap = ratio_prev;
          if (last_reserved != 0 && tb_cycle - last_reserved < gap) begin
            n_intake_err++;
            if (n_intake_err <= 5)
              tb_error($sformatf(
                       "key refused with %0d results in the block %0d cycles after the previous refusal with credit left; SLOT_RATIO %0d (was %0d until %0d cycles ago)",
                       acc_n - del_n,
                       tb_cycle - last_reserved,
                       ratio_now,
                       ratio_prev,
                       tb_cycle - ratio_changed
                       ));
          end
          last_reserved = tb_cycle;
          ratio_fresh   = 0;
          n_reserved++;
        end else n_credit_stall++;
      end
      // Intake windows at SLOT_RATIO 64 with the output ready for the window and the 64
      // cycles before it.
      if (quiet && kv && rr && ratio_now == 64 && !ratio_fresh && live) begin
        good_run++;
        if (good_run > 64) begin
          win_len++;
          if (kr) win_acc++;
          if (win_len == 64) begin
            if (win_acc < win_min) win_min = win_acc;
            win_count++;
            if (win_acc < 63)
              tb_error($sformatf(
                       "intake %0d keys in the 64 cycles ending here, output ready, SLOT_RATIO 64",
                       win_acc
                       ));
            win_len = 0;
            win_acc = 0;
          end
        end
      end else begin
        good_run = 0;
        win_len  = 0;
        win_acc  = 0;
      end
      if (kv && kr) acc_n++;
      if (rv && rr) del_n++;
      if (vif.cpl_tvalid === 1'b1 && vif.cpl_tready === 1'b1) cpl_n++;
      if (vif.cmd_tvalid === 1'b1 && vif.cmd_tready === 1'b1) begin
        if (vif.cmd_tlast === 1'b1) cmd_pkts++;
        if (!in_packet) cmd_first++;
        in_packet = vif.cmd_tlast !== 1'b1;
      end
    endfunction
    bit in_packet;

    // ---- route churn --------------------------------------------------------------------
    function int unsigned pick_len(bit af);
      int unsigned r = tb_rand(0, 99);
      if (!af) begin
        if (r < 45) return 24;
        if (r < 80) return tb_rand(16, 23);
        if (r < 88) return tb_rand(1, 15);
        return tb_rand(25, 32);
      end
      if (r < 35) return 48;
      if (r < 50) return 32;
      if (r < 75) return tb_rand(20, 47);
      return tb_rand(49, 64);
    endfunction

    function logic [63:0] pick_prefix(bit af, int unsigned len);
      logic [63:0] base;
      int unsigned cl_len = af ? 20 : 10;
      while (clusters[af].size() < 10) clusters[af].push_back(tb_rand64());
      base = clusters[af][tb_rand(0, clusters[af].size()-1)];
      if (len <= cl_len) return prefix_mask(base, len);
      return prefix_mask(prefix_mask(base, cl_len) | (tb_rand64() >> cl_len), len);
    endfunction

    function ilx_cmd new_route(logic [VRF_W-1:0] vrf, bit af);
      int unsigned len = pick_len(af);
      logic [63:0] p = pick_prefix(af, len);
      ilx_cmd c;
      env.keys.gen.add_target(vrf, af, len, p);
      c = env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
      c.allow_oom = 1;
      return c;
    endfunction

    // One command of the mix: new routes, next-hop changes, deletes, defaults, flushes, and
    // commands the block must refuse (bad length, bad VRF, unknown opcode).
    function ilx_cmd route_cmd();
      int unsigned r = tb_rand(0, 999);
      bit af = tb_chance(35);
      logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
      int unsigned lens[$];
      logic [63:0] prefixes[$];
      logic [NH_W-1:0] hops[$];
      ilx_cmd c;
      if (r < 12) begin
        c = env.host.insert(vrf, 0, tb_rand(33, 127), tb_rand64(), 20'h5);  // BAD_LENGTH
        return c;
      end
      if (r < 20) begin
        c = env.host.delete(VRF_W'(tb_rand(TB_VRF_COUNT, (1 << VRF_W) - 1)), af, 8, tb_rand64());
        return c;  // BAD_VRF
      end
      if (r < 26) begin
        logic [AXIS_W-1:0] beats[$];
        bit lasts[$];
        beats.push_back(AXIS_W'(tb_rand(12, 14)));  // unknown opcode
        lasts.push_back(1);
        c = env.host.packet(beats, lasts, 1);
        raw_bad.push_back(c);
        return c;
      end
      if (r < 50) begin
        c = env.host.flush(vrf, af, tb_chance(60), NH_W'(tb_rand(1, 20'hFFFFF)));
        return c;
      end
      if (r < 75) begin
        c = env.host.insert(vrf, af, 0, '0, NH_W'(tb_rand(1, 20'hFFFFF)));  // default
        return c;
      end
      if (r >= 500) env.model.routes_of(vrf, af, lens, prefixes, hops);
      if (r < 500 || lens.size() == 0) return new_route(vrf, af);
      begin
        int unsigned k = tb_rand(0, lens.size() - 1);
        if (r < 640) c = env.host.insert(vrf, af, lens[k], prefixes[k], hops[k] ^ 20'h3);
        else c = env.host.delete(vrf, af, lens[k], prefixes[k]);
        c.allow_oom = 1;
        env.keys.gen.push_under(vrf, af, lens[k], prefixes[k], 2);
      end
      return c;
    endfunction

    task route_thread(int unsigned n, bit with_reclaim);
      ilx_cmd q[$];
      for (int i = 0; i < n; i++) begin
        if (with_reclaim && i == n / 3 && !$test$plusargs("MIX_NO_RECLAIM")) begin
          ilx_cmd c = env.host.reclaim();
          reclaims.push_back(c);
          q.push_back(c);
        end
        q.push_back(route_cmd());
        route_issued++;
        while (q.size() >= 12) env.host.wait_done(q.pop_front());
        if (tb_chance(10)) env.wait_cycles(tb_rand(50, 1500));  // bursts and pauses
      end
      foreach (q[i]) env.host.wait_done(q[i]);
    endtask

    task load_routes(int unsigned n_v4, int unsigned n_v6);
      ilx_cmd q[$];
      for (int unsigned i = 0; i < n_v4 + n_v6; i++) begin
        q.push_back(new_route(vrfs[tb_rand(0, vrfs.size()-1)], i >= n_v4));
        if (q.size() >= 12) env.host.wait_done(q.pop_front());
      end
      foreach (q[i]) env.host.wait_done(q[i]);
    endtask

    // Words of the live route set per the layout model, and those of arrays in a reserved
    // delete block (read from the shadow of the tables).
    function int unsigned layout_sum();
      ilx_table_layout lay = new();
      int unsigned w[NUM_LPM_POOLS];
      int unsigned s = 0;
      foreach (env.model.live[t])
      foreach (env.model.live[t].nh[k]) lay.add(k[83:72], k[71], int'(k[70:64]), k[63:0]);
      lay.words(w);
      foreach (w[p]) s += w[p];
      return s;
    endfunction

    static function int unsigned pow2_ceil(int unsigned n);
      int unsigned p = 1;
      while (p < n) p <<= 1;
      return p;
    endfunction

    function ilx_node_t node_word(int unsigned level, int unsigned addr);
      logic [NODE_DATA_W-1:0] d;
      void'(env.mem.get(level, addr, d));
      return ilx_node_t'(d);
    endfunction

    function void scratch_words(logic [12:0] t, int unsigned level, int unsigned addr,
                                ref int unsigned total, ref int unsigned in_scratch);
      ilx_node_t   n = node_word(level, addr);
      int unsigned m = $countones(n.int_bitmap);
      int unsigned kids = $countones(n.ext_bitmap);
      if (m != 0) begin
        int unsigned w = pow2_ceil((m + LANES - 1) / LANES);
        total += w;
        if (n.result_base >= TB_RESULT_DEPTH - 32) in_scratch += w;
      end
      if (kids != 0 && level + 1 < (t[0] ? LEVELS : V4_LEVELS)) begin
        total += pow2_ceil(kids);
        if (n.child_base >= TB_NODE_DEPTH - 64) in_scratch += pow2_ceil(kids);
        for (int unsigned j = 0; j < kids; j++)
        scratch_words(t, level + 1, int'(n.child_base) | j, total, in_scratch);
      end
    endfunction

    function void check_reclaim(ilx_cmd c);
      int unsigned want = layout_sum();
      int unsigned total = 0;
      int unsigned in_scratch = 0;
      foreach (env.mem.banks[MEM_VRF].data[a]) begin
        ilx_vrf_entry_t v = ilx_vrf_entry_t'(env.mem.banks[MEM_VRF].data[a][VRF_DATA_W-1:0]);
        if (!v.root_valid) continue;
        total += 1;
        if (v.root_ptr >= TB_NODE_DEPTH - 64) in_scratch += 1;
        scratch_words(13'(a), 0, int'(v.root_ptr), total, in_scratch);
      end
      n_reclaim_checked++;
      tb_info($sformatf(
              "ROUTE_RECLAIM %s data %0d: layout model %0d words, tables in memory %0d, %0d in delete blocks",
              c.status.name(),
              c.data,
              want,
              total,
              in_scratch
              ));
      if (total != want)
        tb_error($sformatf(
                 "tables in memory hold %0d words at the reclaim, the layout model %0d", total, want
                 ));
      if (c.status == ST_OK && c.data != want - in_scratch)
        tb_error($sformatf(
                 "ROUTE_RECLAIM data %0d, the live tries hold %0d words outside the delete blocks",
                 c.data,
                 want - in_scratch
                 ));
    endfunction

    // ---- ACL replacements ---------------------------------------------------------------
    bit replaced_last;  // the last replacement flipped and freed the old tree
    bit scribbled_last;  // the last replacement took freed rows back at once

    task acl_replace_one(int unsigned table_id, int unsigned n_rules);
      ilx_rule_t rules[$];
      ilx_status_e st;
      ilx_cmd fc;
      make_rules($urandom(), n_rules, rules);
      acl_keys.aim(table_id, rules);
      scribbled_last = tb_chance(30);
      if (scribbled_last) acl.scribble_rows = 2;
      acl.replace(table_id, rules, ACTION_W'($urandom()), st, fc);
      replaced_last = st == ST_OK;
      if (st == ST_OUT_OF_MEMORY) n_acl_oom++;
      else if (st != ST_OK)
        tb_error($sformatf("ACL replacement of table %0d: %s", table_id, st.name()));
      else n_acl_done++;
    endtask

    // Hostile ACL packets; statuses are checked at the end.
    ilx_cmd raw_acl[$];
    ilx_status_e raw_acl_want[$];
    bit raw_acl_or_ok[$];  // OK also accepted (the allocator counts decide)

    function void raw_acl_packet(logic [AXIS_W-1:0] beat, ilx_status_e want, bit or_ok = 0);
      logic [AXIS_W-1:0] beats[$];
      bit lasts[$];
      beats.push_back(beat);
      lasts.push_back(1);
      raw_acl.push_back(env.host.packet(beats, lasts, 1));
      raw_acl_want.push_back(want);
      raw_acl_or_ok.push_back(or_ok);
    endfunction

    bit route_running;

    // At least n replacements, and more while route commands still run.
    task acl_thread(int unsigned n);
      for (int i = 0; i < n || route_running; i++) begin
        int unsigned t = tables[tb_rand(0, tables.size()-1)];
        acl_held_block_t old[$];
        if (acl.live_blocks.exists(t)) old = acl.live_blocks[t];
        acl_replace_one(t, tb_rand(20, 240));
        // The old tree's frees are queued behind the flip: a second free of one of its
        // blocks must not give it back twice.
        if (old.size() != 0 && replaced_last && !scribbled_last && tb_chance(50)) begin
          acl_held_block_t b = old[tb_rand(0, old.size()-1)];
          raw_acl_packet(free_beat(b.pool, b.base, b.order), ST_BAD_BLOCK, 1);
        end
        if (tb_chance(30)) begin
          case (tb_rand(
              0, 2
          ))
            0: raw_acl_packet(alloc_beat(7, 0), ST_BAD_COMMAND);  // pool out of range
            1: raw_acl_packet(alloc_beat(ACL_POOL_RULE, 7), ST_BAD_COMMAND);  // order 7
            default: begin
              ilx_cut_node_t nd = '0;
              raw_acl_packet(node_beat(6, 0, nd), ST_BAD_COMMAND);  // level 6
            end
          endcase
        end
        if (acl.scribbled.size() > 16) begin
          acl.free_blocks(acl.scribbled);
          acl.scribbled.delete();
        end
        env.wait_cycles(tb_rand(0, 1500));
      end
    endtask

    // ---- single-bit errors --------------------------------------------------------------
    function string route_ram(int unsigned bank);
      string p = env.mem.banks[bank].path;
      if (ilx_sram_fault_pkg::ends_with(p, ".g_macros")) p = p.substr(0, p.len() - 10);
      return p;
    endfunction

    static function int last_index(string p);
      for (int k = p.len() - 1; k >= 0; k--)
      if (p.substr(k, k) == "]")
        for (int j = k - 1; j >= 0; j--)
        if (p.substr(j, j) == "[") return p.substr(j + 1, k - 1).atoi();
      return -1;
    endfunction

    function string find_ram(string must, int index);
      foreach (ram_paths_all[i]) begin
        if (ilx_sram_fault_pkg::find_text(ram_paths_all[i].tolower(), must, 0) < 0) continue;
        if (last_index(ram_paths_all[i]) != index) continue;
        return ram_paths_all[i];
      end
      return "";
    endfunction

    static function longint unsigned site_key(int unsigned ram_id, int unsigned addr);
      return (longint'(ram_id) << 32) | addr;
    endfunction

    function bit flip_site(string ram, int unsigned ram_id, int unsigned addr, int ctx);
      longint unsigned k = site_key(ram_id, addr);
      if (ram == "") begin
        tb_error($sformatf("no RAM found for RAM id %0d", ram_id));
        return 0;
      end
      if (sites.exists(k)) return 0;  // a second flip could make a double-bit error
      ilx_sram_fault_pkg::flip(ram, addr, tb_rand(0, 35));
      sites[k] = '{ram_id: ram_id, addr: addr, ctx: ctx, cycle: tb_cycle};
      n_flips++;
      return 1;
    endfunction

    // One bit in a word that live keys read: the VRF entry, a node on the path or the result
    // word of a live route.
    function void inject_route();
      logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
      bit af = tb_chance(40);
      int unsigned lens[$];
      logic [63:0] prefixes[$];
      logic [NH_W-1:0] hops[$];
      int unsigned k, level, len, addr, pick;
      logic [63:0] p;
      logic [NODE_DATA_W-1:0] d;
      ilx_vrf_entry_t v;
      ilx_node_t n;
      int unsigned path[$];
      env.model.routes_of(vrf, af, lens, prefixes, hops);
      if (lens.size() == 0) return;
      k   = tb_rand(0, lens.size() - 1);
      len = lens[k];
      p   = prefixes[k];
      if (len == 0) return;
      if (!env.mem.get(MEM_VRF, int'({vrf, af}), d)) return;
      v = ilx_vrf_entry_t'(d[VRF_DATA_W-1:0]);
      if (!v.root_valid) return;
      addr = v.root_ptr;
      for (int l = 0; l < (af ? LEVELS : V4_LEVELS); l++) begin
        logic [5:0] chunk;
        path.push_back(addr);
        n = node_word(l, addr);
        chunk = prefix_chunk(p, LEVEL_W'(l));
        if (!n.ext_bitmap[chunk] || l + 1 >= (af ? LEVELS : V4_LEVELS)) break;
        addr = n.child_base | $countones(n.ext_bitmap & ((64'h1 << chunk) - 1));
      end
      level = (len + STRIDE - 1) / STRIDE - 1;
      pick  = tb_rand(0, 99);
      if (pick < 15) begin
        if (flip_site(route_ram(MEM_VRF), RAM_ID_VRF, int'({vrf, af}), int'({vrf, af})))
          n_flips_route++;
      end else if (pick < 70 || level >= path.size()) begin
        int unsigned l = tb_rand(0, path.size() - 1);
        if (flip_site(route_ram(l), RAM_ID_NODE0 + l, path[l], int'({vrf, af}))) n_flips_route++;
      end else begin
        int unsigned j, bitpos, w;
        n = node_word(level, path[level]);
        j = len - STRIDE * level;
        bitpos = int_bit_index(3'(j), prefix_chunk(p, LEVEL_W'(level)));
        if (!n.int_bitmap[bitpos]) return;
        w = n.result_base | ($countones(n.int_bitmap & ((126'h1 << bitpos) - 1)) / LANES);
        if (flip_site(route_ram(MEM_RESULT), RAM_ID_RESULT, w, int'({vrf, af}))) n_flips_route++;
      end
      env.keys.gen.push_under(vrf, af, len, p, 6);
    endfunction

    // One bit in a cut row or a rule of the bucket that a rule's keys reach.
    function void inject_acl();
      int unsigned t;
      ilx_key_t key;
      acl_answer_t ans;
      string why;
      int unsigned rows[$];
      int unsigned levels[$];
      t = tables[tb_rand(0, tables.size()-1)];
      if (!acl.images.exists(t) || !acl_keys.table_rules.exists(t)) return;
      if (acl_keys.table_rules[t].size() == 0) return;
      key = acl_keys.rule_gen.key_for_rule(
          acl_keys.table_rules[t][tb_rand(0, acl_keys.table_rules[t].size()-1)], 1);
      void'(acl.images[t].walk(acl.roots[t], key, ans, why));
      for (int l = 0; l < CUT_LEVELS; l++)
      if (acl.images[t].path_rows[l] >= 0) begin
        rows.push_back(acl.images[t].path_rows[l]);
        levels.push_back(l);
      end
      if (acl.images[t].path_bucket >= 0 && (rows.size() == 0 || tb_chance(50))) begin
        int unsigned b = tb_rand(0, TB_RULES_PER_BUCKET - 1);
        void'(flip_site(find_ram("u_bucket", b), RAM_ID_RULE0 + b, acl.images[t].path_bucket, -1));
      end else if (rows.size() != 0) begin
        int unsigned i = tb_rand(0, rows.size() - 1);
        void'(flip_site(find_ram("g_cut", levels[i]), RAM_ID_CUT0 + levels[i], rows[i], -1));
      end
      key.acl_table = ACL_TABLE_W'(t);
      key.vrf = vrfs[tb_rand(0, vrfs.size()-1)];
      repeat (6) acl_keys.directed.push_back(key);
    endfunction

    // Pops both logs: every corrected record names a flipped word and its table; no word
    // logs twice within the filter's 16 records; nothing is uncorrectable.
    task drain_logs();
      int unsigned held;
      bit overflow;
      logic [31:0] corr, uncorr;
      for (int i = 0; i < 40; i++) begin
        ecc_record_t r;
        longint unsigned k;
        ecc_head(0, r);
        if (!r.valid) break;
        ecc_pop(0);
        n_ce_records++;
        k = site_key(r.ram_id, r.addr);
        if (!sites.exists(k))
          tb_error($sformatf("CE record %s names no flipped word", record_str(r)));
        else begin
          int ctx = sites[k].ctx;
          if (r.uncorr) tb_error($sformatf("CE record %s marked uncorrectable", record_str(r)));
          if (r.syndrome == 0) tb_error($sformatf("CE record %s with syndrome 0", record_str(r)));
          if (ctx < 0 && r.table_valid)
            tb_error($sformatf("CE record %s of an ACL RAM names a route table", record_str(r)));
          if (ctx >= 0 && (!r.table_valid || int'({12'(r.vrf), r.af}) != ctx))
            tb_error($sformatf(
                     "CE record %s, the flipped word belongs to vrf %0d af %0d",
                     record_str(
                         r
                     ),
                     ctx >> 1,
                     ctx & 1
                     ));
        end
        for (int j = logged.size() - 1; j >= 0 && j >= int'(logged.size()) - 16; j--)
        if (logged[j].ram_id == r.ram_id && logged[j].addr == r.addr) begin
          tb_error($sformatf(
                   "CE record %s logged again %0d records after the last one (filter of 16)",
                   record_str(
                       r
                   ),
                   logged.size() - 1 - j
                   ));
          break;
        end
        logged.push_back(r);
      end
      begin
        ecc_record_t r;
        ecc_head(1, r);
        if (r.valid) begin
          tb_error($sformatf("UE record %s with only single-bit errors injected", record_str(r)));
          ecc_pop(1);
        end
      end
      ecc_status(0, held, overflow);
      if (overflow) ecc_clear_overflow(0);
      env.apb.rd(REG_ECC_UNCORR_COUNT, uncorr);
      if (uncorr != uncorr_base)
        tb_error($sformatf("ECC_UNCORR_COUNT %0d with only single-bit errors injected", uncorr));
      env.apb.rd(REG_ECC_CORR_COUNT, corr);
      if (corr < corr_base) tb_error($sformatf("ECC_CORR_COUNT went back: %0d", corr));
    endtask

    task ecc_thread();
      forever begin
        env.wait_cycles(tb_rand(600, 2500));
        if (tb_chance(65)) inject_route();
        else inject_acl();
        env.wait_cycles(tb_rand(100, 600));
        drain_logs();
      end
    endtask

    // ---- registers ----------------------------------------------------------------------
    // A counter read against the port counts over the read, after the first read set the
    // base (the specification does not fix the counters' reset value).
    task check_counter(int unsigned which, logic [11:0] addr, string name);
      longint unsigned cnt_lo, cnt_hi;
      logic [31:0] v;
      cnt_lo = which == 0 ? acc_n : which == 1 ? del_n : which == 2 ? cpl_n : cmd_pkts;
      env.apb.rd(addr, v);
      cnt_hi = which == 0 ? acc_n : which == 1 ? del_n : which == 2 ? cpl_n : cmd_first;
      if (!have_base[which]) begin
        have_base[which] = 1;
        cnt_base[which]  = 32'(longint'(v) - cnt_hi);
        return;
      end
      begin
        logic [31:0] got = 32'(longint'(v) - cnt_base[which]);
        int below = int'(32'(got - 32'(cnt_lo)));
        int above = int'(32'(32'(cnt_hi) - got));
        if (below < -8 || above < -8)
          tb_error($sformatf(
                   "%s reads %0d (from base %0d); the port counted %0d..%0d over the read",
                   name,
                   got,
                   cnt_base[which],
                   cnt_lo,
                   cnt_hi
                   ));
      end
    endtask

    task reg_thread();
      forever begin
        logic [31:0] v;
        bit err;
        int unsigned r;
        env.wait_cycles(tb_rand(10, 250));
        r = tb_rand(0, 12);
        n_reg_reads++;
        case (r)
          0: begin
            env.apb.rd(REG_ID, v);
            if (v != 32'h494C5850) tb_error($sformatf("ID reads %h", v));
          end
          1: begin
            env.apb.rd(REG_PARAM_VRF, v);
            if (v != TB_VRF_COUNT) tb_error($sformatf("PARAM_VRF reads %0d", v));
          end
          2: begin
            epoch_t lo = env.host.epoch_lo;
            int unsigned g = env.host.gen;
            env.apb.rd(REG_EPOCH, v);
            if (g == env.host.gen) begin
              if (v < lo)
                tb_error($sformatf("EPOCH reads %0d below a completed command's epoch %0d", v, lo));
              if (v < last_epoch_read)
                tb_error($sformatf("EPOCH reads %0d after %0d", v, last_epoch_read));
              last_epoch_read = v;
            end
          end
          3: check_counter(0, REG_KEY_COUNT, "KEY_COUNT");
          4: check_counter(1, REG_RESULT_COUNT, "RESULT_COUNT");
          5: check_counter(2, REG_CPL_COUNT, "CPL_COUNT");
          6: check_counter(3, REG_CMD_COUNT, "CMD_COUNT");
          7: begin
            env.apb.rd(REG_STATUS, v);
            if (!v[0]) tb_error("STATUS.init_done clear after init");
          end
          8: begin
            int unsigned p = tb_rand(0, NUM_POOLS - 1);
            env.apb.rd(reg_free_words(p), v);
            if (v > init_free_words(p))
              tb_error($sformatf(
                       "FREE_WORDS[%0d] reads %0d, above its initial %0d", p, v, init_free_words(p)
                       ));
          end
          9: begin
            env.apb.read(12'h02C, v, err);  // unmapped
            if (!err) tb_error("read of unmapped 0x02C without pslverr");
          end
          10: begin
            env.apb.write(REG_ID, 32'h0, err);
            if (!err) tb_error("write to ID without pslverr");
          end
          11: begin
            env.apb.rd(REG_PARAM_ACL, v);
            if (v[7:0] != TB_RULES_PER_BUCKET || v[15:8] != TB_ACL_STAGE_DEPTH ||
                v[23:16] != TB_ACL_TABLES || v[31:24] != TB_OUT_CREDITS)
              tb_error($sformatf("PARAM_ACL reads %h", v));
          end
          default: begin
            env.apb.rd(REG_IRQ_STATUS, v);
            if (v[1]) tb_error("IRQ_STATUS[1] (uncorrectable) set with only single-bit errors");
          end
        endcase
      end
    endtask

    task write_ratio(int unsigned ratio);
      logic [31:0] v;
      // Writes close together: the smallest ratio of the stretch may still be in force.
      if (tb_cycle - ratio_changed >= 512 || ratio_now < ratio_prev) ratio_prev = ratio_now;
      ratio_now = ratio;
      ratio_fresh = 1;
      ratio_changed = tb_cycle;
      env.apb.wr(REG_CTRL, ratio);
      ratio_fresh   = 1;  // the reserved cycle may move until the write has landed
      ratio_changed = tb_cycle;
      tb_info($sformatf("SLOT_RATIO %0d -> %0d", ratio_prev, ratio));
      env.apb.rd(REG_CTRL, v);
      if (v[8:0] != 9'(ratio)) tb_error($sformatf("CTRL reads %0d after writing %0d", v, ratio));
    endtask

    // Noisy stretches (random backpressure, long output stalls, SLOT_RATIO changes, an
    // illegal CTRL write) alternate with quiet ones (output ready, SLOT_RATIO 64) in which
    // the intake target is measured.
    task conductor();
      forever begin
        quiet = 0;
        env.sink.stall_pct = 15;
        repeat (tb_rand(
            2, 4
        )) begin
          int unsigned pick = tb_rand(0, 5);
          env.wait_cycles(tb_rand(500, 2500));
          if (pick == 0) begin
            env.sink.hold = 1;  // long stall: credits run out, old keys cannot drain
            env.wait_cycles(tb_rand(300, 4000));
            env.sink.hold = 0;
          end else if (pick <= 2) begin
            int unsigned ratios[$] = '{16, 17, 32, 100, 255, 256};
            write_ratio(ratios[tb_rand(0, ratios.size()-1)]);
          end else if (pick == 3) begin
            logic [31:0] v;
            bit err;
            env.apb.write(REG_CTRL, tb_chance(50) ? 32'd15 : 32'd257, err);
            if (!err) tb_error("illegal SLOT_RATIO written without pslverr");
            env.apb.rd(REG_CTRL, v);
            if (v[8:0] != 9'(ratio_now))
              tb_error($sformatf("CTRL reads %0d after an illegal write, was %0d", v, ratio_now));
          end
        end
        if (ratio_now != 64) write_ratio(64);
        env.sink.stall_pct = 0;
        env.sink.hold = 0;
        env.wait_cycles(env.sink.burst_max + 600);  // past the reserved cycle's possible move
        ratio_fresh = 0;
        quiet = 1;
        env.sb.start_latency(tb_cycle);
        env.wait_cycles(tb_rand(1500, 3000));
        env.sb.stop_latency();
        quiet = 0;
        for (int af = 0; af < 2; af++)
        if (env.sb.lat_n[af] != 0) begin
          if (env.sb.lat_max[af] > lat_max_quiet) lat_max_quiet = env.sb.lat_max[af];
          if (env.sb.lat_min[af] < lat_min_quiet) lat_min_quiet = env.sb.lat_min[af];
          lat_n_quiet += env.sb.lat_n[af];
        end
      end
    endtask

    // Latency of keys accepted with the output ready since 600 cycles (after a stall).
    int unsigned lat_max_quiet;
    int unsigned lat_min_quiet = 1000;
    longint unsigned lat_n_quiet;

    // ---- phases -------------------------------------------------------------------------
    task mixed_phase(int unsigned n_route, int unsigned n_acl, bit with_reclaim, bit with_reset);
      stop_workers = 0;
      route_issued = 0;
      fork
        begin
          fork
            begin
              route_running = 1;
              fork
                begin
                  route_thread(n_route, with_reclaim);
                  route_running = 0;
                end
                acl_thread(n_acl);
              join
            end
            ecc_thread();
            reg_thread();
            conductor();
            if (with_reset) begin
              // Reset with route commands queued, an ACL replacement staged and keys in
              // flight (a stall may hold the output).
              while (!(route_issued >= n_route * 3 / 4 &&
                       (reclaims.size() != 0 && reclaims[0].done || $test$plusargs(
                  "MIX_NO_RECLAIM"
              ))))
              env.wait_cycles(1);
              for (int i = 0; i < 4000; i++) begin
                bit staged = 0;
                foreach (acl.in_flight[b]) if (acl.in_flight[b].size() != 0) staged = 1;
                if (staged && env.host.outstanding != 0) break;
                env.wait_cycles(1);
              end
              env.wait_cycles(tb_rand(0, 30));
            end else begin
              forever env.wait_cycles(1000);
            end
          join_any
          disable fork;
        end
      join
      // Agents stopped mid-access leave the APB bus and the stall settings behind.
      env.apb.busy = 0;
      env.vif.psel <= 1'b0;
      env.vif.penable <= 1'b0;
      quiet = 0;
      env.sb.stop_latency();
      env.sink.stall_pct = 15;
    endtask

    task read_bases();
      env.apb.rd(REG_ECC_CORR_COUNT, corr_base);
      env.apb.rd(REG_ECC_UNCORR_COUNT, uncorr_base);
      foreach (have_base[i]) have_base[i] = 0;
      n_flips_route   = 0;
      last_epoch_read = 0;
    endtask

    task reset_and_reload();
      logic [31:0] v;
      bit any_held;
      int unsigned fw[NUM_POOLS];
      tb_info($sformatf(
              "reset: %0d commands outstanding, %0d keys in flight, output hold %0d",
              env.host.outstanding,
              env.sb.inflight.size(),
              env.sink.hold
              ));
      env.reset(tb_rand(1, 20));
      env.sink.hold = 0;
      acl.on_reset();
      acl.images.delete();
      acl.roots.delete();
      acl.scribbled.delete();
      acl.flip_table.delete();
      acl.flip_rules.delete();
      acl.flip_default.delete();
      acl.flip_valid.delete();
      acl_model.reset(0);
      logged.delete();
      ratio_prev  = 64;
      ratio_now   = 64;
      ratio_fresh = 1;
      env.wait_init();
      // After reset: epoch 0, SLOT_RATIO 64, every pool free.
      env.apb.rd(REG_EPOCH, v);
      if (v != 0) tb_error($sformatf("EPOCH %0d after reset", v));
      env.apb.rd(REG_CTRL, v);
      if (v[8:0] != 64) tb_error($sformatf("CTRL %0d after reset, reset value 64", v));
      env.read_free_words(fw);
      for (int p = 0; p < NUM_POOLS; p++)
        if (fw[p] != init_free_words(p))
          tb_error($sformatf(
                   "FREE_WORDS[%0d] = %0d after reset, expected %0d", p, fw[p], init_free_words(p)
                   ));
      read_bases();
      env.wait_cycles(600);
      ratio_fresh = 0;
      // Reload.
      load_routes(n_load_v4 / 2, n_load_v6 / 2);
      foreach (tables[i]) acl_replace_one(tables[i], tb_rand(40, 200));
    endtask

    // Counters and statuses at the end, against the port counts of this generation.
    task final_checks();
      logic [31:0] v;
      int unsigned want[NUM_POOLS];
      int unsigned fw[NUM_POOLS];
      int unsigned st_count[16];
      bit cmd_error;
      env.keys.enabled = 0;
      env.sink.stall_pct = 0;
      env.sink.hold = 0;
      env.host.wait_idle();
      while (!env.sb.idle()) env.wait_cycles(1);
      env.quiesce();
      drain_logs();
      // FREE_WORDS: route pools from the layout model, ACL pools from the rows the host holds.
      acl_free_prediction(want);
      env.read_free_words(fw);
      for (int p = 0; p < NUM_POOLS; p++) begin
        int unsigned w = p < NUM_LPM_POOLS ? env.layout.free_words(p, env.model) : want[p];
        if (fw[p] != w)
          tb_error($sformatf("end: FREE_WORDS[%0d] = %0d, expected %0d", p, fw[p], w));
      end
      env.apb.rd(REG_STATUS, v);
      if (v[3:0] != 4'b1001)
        tb_error($sformatf("STATUS %b at rest, expected init done, idle, empty", v[3:0]));
      // Completion counts by status since the reset (the base was read with none sent).
      for (int i = base_idx; i < env.host.accepted.size(); i++) begin
        ilx_cmd c = env.host.accepted[i];
        if (c.aborted || !c.done) continue;
        st_count[c.status]++;
        if (c.status >= ST_OUT_OF_MEMORY) cmd_error = 1;
      end
      for (int s = 0; s <= 8; s++) begin
        env.apb.rd(REG_STATUS_COUNT0 + 12'(4 * s), v);
        if (v != st_count[s] + status_base[s])
          tb_error($sformatf(
                   "STATUS_COUNT[%0d] = %0d, %0d such completions since reset",
                   s,
                   v - status_base[s],
                   st_count[s]
                   ));
      end
      begin
        logic [31:0] k, r, cp, cm;
        env.apb.rd(REG_KEY_COUNT, k);
        env.apb.rd(REG_RESULT_COUNT, r);
        env.apb.rd(REG_CPL_COUNT, cp);
        env.apb.rd(REG_CMD_COUNT, cm);
        if (32'(k - cnt_exact[0]) != 32'(acc_n))
          tb_error($sformatf(
                   "KEY_COUNT moved by %0d, %0d keys accepted", 32'(k - cnt_exact[0]), acc_n));
        if (32'(r - cnt_exact[1]) != 32'(del_n))
          tb_error($sformatf(
                   "RESULT_COUNT moved by %0d, %0d results delivered", 32'(r - cnt_exact[1]), del_n
                   ));
        if (32'(cp - cnt_exact[2]) != 32'(cpl_n))
          tb_error($sformatf(
                   "CPL_COUNT moved by %0d, %0d completions", 32'(cp - cnt_exact[2]), cpl_n));
        if (32'(cm - cnt_exact[3]) != 32'(cmd_pkts))
          tb_error($sformatf("CMD_COUNT moved by %0d, %0d packets", 32'(cm - cnt_exact[3]), cmd_pkts
                   ));
        if (acc_n != del_n)
          tb_error($sformatf("%0d keys accepted, %0d results delivered", acc_n, del_n));
      end
      // Command errors set IRQ_STATUS[2]; with it enabled irq_o follows one cycle later.
      env.apb.rd(REG_IRQ_STATUS, v);
      if (v[2] != cmd_error)
        tb_error($sformatf(
                 "IRQ_STATUS[2] = %0d, command errors since the clear %0d", v[2], cmd_error));
      if (v[1]) tb_error("IRQ_STATUS[1] set with only single-bit errors");
      env.apb.wr(REG_IRQ_ENABLE, 32'h4);
      env.wait_cycles(3);
      if (env.vif.irq !== v[2])
        tb_error($sformatf("irq_o %b with IRQ_STATUS[2] %0d enabled", env.vif.irq, v[2]));
      env.apb.wr(REG_IRQ_STATUS, 32'h4);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b0) tb_error("irq_o still high after IRQ_STATUS[2] was cleared");
      env.apb.wr(REG_IRQ_ENABLE, 32'h0);
      env.apb.rd(REG_ECC_CORR_COUNT, v);
      if (n_flips_route != 0 && v == corr_base)
        tb_error("ECC_CORR_COUNT did not move after single-bit flips in route words");
      foreach (raw_acl[i])
        if (!raw_acl[i].aborted && raw_acl[i].status != raw_acl_want[i] &&
          !(raw_acl_or_ok[i] && raw_acl[i].status == ST_OK))
          tb_error($sformatf(
                   "ACL packet opcode %0d completed %s, expected %s",
                   raw_acl[i].opcode,
                   raw_acl[i].status.name(),
                   raw_acl_want[i].name()
                   ));
      foreach (raw_bad[i])
        if (!raw_bad[i].aborted && raw_bad[i].status != ST_BAD_COMMAND)
          tb_error($sformatf(
                   "unknown opcode %0d completed %s", raw_bad[i].opcode, raw_bad[i].status.name()));
    endtask

    logic [31:0] status_base[9];
    int unsigned base_idx;  // first command after the exact bases
    logic [31:0] cnt_exact[4];

    // Exact counter bases with nothing moving: keys paused, nothing in flight.
    task exact_bases();
      env.keys.enabled = 0;
      while (!env.sb.idle() || env.host.outstanding != 0) env.wait_cycles(1);
      env.wait_cycles(4);
      for (int s = 0; s <= 8; s++) env.apb.rd(REG_STATUS_COUNT0 + 12'(4 * s), status_base[s]);
      env.apb.rd(REG_KEY_COUNT, cnt_exact[0]);
      env.apb.rd(REG_RESULT_COUNT, cnt_exact[1]);
      env.apb.rd(REG_CPL_COUNT, cnt_exact[2]);
      env.apb.rd(REG_CMD_COUNT, cnt_exact[3]);
      cnt_exact[0] -= 32'(acc_n);
      cnt_exact[1] -= 32'(del_n);
      cnt_exact[2] -= 32'(cpl_n);
      cnt_exact[3] -= 32'(cmd_pkts);
      base_idx = env.host.accepted.size();
      env.apb.wr(REG_IRQ_STATUS, 32'h6);  // sticky bits count from here
      env.keys.enabled = 1;
    endtask

    virtual task run();
      ram_paths_all = ilx_sram_fault_pkg::ram_paths();
      parse_trace();
      // Keys taken between init and here count as outstanding.
      begin
        mix_port_observer obs = new(this);
        acc_n = env.sb.inflight.size();
        live  = 1;
        env.observers.push_back(obs);
      end
      read_bases();
      // Load under traffic.
      load_routes(n_load_v4, n_load_v6);
      foreach (tables[i]) acl_replace_one(tables[i], tb_rand(40, 240));
      tb_info($sformatf("loaded: %0d routes, %0d ACL tables", env.model.live_count, n_acl_done));
      mixed_phase(n_route_a, n_acl_a, 1, 1);
      if ($test$plusargs("MIX_NO_RECLAIM"))
        tb_error("run without its ROUTE_RECLAIM (+MIX_NO_RECLAIM)");
      else if (reclaims.size() == 0 || n_reclaim_checked == 0)
        tb_error("the ROUTE_RECLAIM did not complete before the reset");
      reset_and_reload();
      exact_bases();
      mixed_phase(n_route_b, n_acl_b, 0, 0);
      final_checks();
      tb_metric("mix_keys_per_64_min", win_count ? win_min : 0, ">=63");
      tb_metric("mix_intake_windows", win_count, "info");
      tb_metric("mix_reserved_refusals", n_reserved, "info");
      tb_metric("mix_credit_refusals", n_credit_stall, "info");
      tb_metric("mix_refusals_too_close", n_intake_err, "0");
      if (n_intake_err > 5)
        tb_error($sformatf(
                 "%0d keys refused closer than SLOT_RATIO to another with credit left", n_intake_err
                 ));
      tb_metric("mix_flipped_words", n_flips, "info");
      tb_metric("mix_ce_records", n_ce_records, "info");
      tb_metric("mix_acl_replacements", n_acl_done, "info");
      tb_metric("mix_acl_oom", n_acl_oom, "info");
      tb_metric("mix_register_reads", n_reg_reads, "info");
      tb_metric("mix_latency_ready_max", lat_max_quiet, "<=46");
      tb_metric("mix_latency_ready_min", lat_n_quiet ? lat_min_quiet : 0, ">=40");
      if (lat_n_quiet == 0) tb_error("no latency measured with the output ready");
      else if (lat_max_quiet > 46 || lat_min_quiet < 40)
        tb_error($sformatf(
                 "latency with the output ready %0d..%0d cycles, specified 40 (FIFO empty) to 46",
                 lat_min_quiet,
                 lat_max_quiet
                 ));
      if (win_count == 0) tb_error("no intake window measured");
      if (n_ce_records == 0) tb_error("no corrected-error record logged");
    endtask
  endclass

  sys_mix_test sys_mix_inst = new("sys_mix", 700, 350, 8, 4);
endpackage
