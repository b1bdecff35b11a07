// ECC at the top level under full-rate lookups: single-bit flips in every macro-based RAM
// kind (corrected, logged, answers unchanged), double-bit flips in VRF, node, result, cut
// and rule words (results flagged per the Ilex-LPM interface, commands that meet a
// bad node word abort ECC_ERROR, ROUTE_FLUSH repairs, what it could not reach stays
// allocated until ROUTE_RECLAIM), the two ECC logs with their records' route tables,
// counters and interrupt bits. Also here: ecc_log (the logs' filters and overflow) and
// ecc_acl_map (ACL allocator map words that cannot be read).
package ecc_inject_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_sram_fault_pkg::*;

  typedef struct {
    logic [VRF_W-1:0] vrf;
    bit af;
    int unsigned len;
    logic [63:0] prefix;
    logic [NH_W-1:0] nh;
  } ecc_route_t;

  // A word a record may name: RAM id, address, and the route table {vrf, af} it must name
  // (-1: a RAM that names none, table valid 0).
  typedef struct {
    int unsigned ram_id;
    int unsigned addr;
    int ctx;
  } ecc_site_t;

  function automatic int route_ctx(logic [VRF_W-1:0] vrf, bit af);
    return int'({vrf, af});
  endfunction

  function automatic ecc_site_t site(int unsigned ram_id, int unsigned addr, int ctx = -1);
    return '{ram_id: ram_id, addr: addr, ctx: ctx};
  endfunction

  // What the lookups should show while an uncorrectable word sits in a table.
  typedef enum {
    DUE_NONE,
    DUE_VRF,  // VRF entry of (vrf, af)
    DUE_NODE,  // node at `level` on the path `path`
    DUE_RESULT,  // result word of the route `len`/`path`
    DUE_ACL,  // cut row or bucket of table `acl_table`
    DUE_SKIP  // a change in progress: flags not checked
  } due_kind_e;

  class ecc_inject_test extends ilx_acl_test;
    ecc_route_t routes[$];
    ilx_key_t key_of[logic [TAG_W-1:0]];
    due_kind_e due;
    logic [VRF_W-1:0] due_vrf;
    bit due_af;
    int unsigned due_level;
    logic [63:0] due_path;
    int unsigned due_len;
    int unsigned acl_table;
    int due_cut_level;
    int unsigned due_cut_row;
    int due_bucket;
    bit overflow_seen[2];  // per log: 0 corrected, 1 uncorrectable
    int unsigned lost_total[NUM_LPM_POOLS];  // words per bank left allocated by flushes
    bit bad_entry[int unsigned];  // DUE_VRF over several tables: {vrf, af} of each bad entry
    longint unsigned n_keys_table[int unsigned];  // keys accepted per {vrf, af}
    longint unsigned due_from;  // cycle the bad word was put in place
    longint unsigned due_until;  // cycle it was repaired or undone (0 while in place)
    longint unsigned acc_cycle[logic [TAG_W-1:0]];
    longint unsigned n_due_seen;
    longint unsigned n_due_checked;
    int unsigned ram_ids_logged[int unsigned];
    string ram_paths_all[$];

    function new(string name = "ecc_inject");
      super.new(name);
      max_cycles = 3_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      env.sink.stall_pct = 10;
    endfunction

    // ---- routes and the expected answers ------------------------------------------
    task add_route(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                   logic [NH_W-1:0] nh);
      ilx_cmd c;
      env.insert(vrf, af, len, prefix, nh, c);
      if (c.status != ST_OK) tb_error($sformatf("%s: %s", c.describe(), c.status.name()));
      routes.push_back('{vrf: vrf, af: af, len: len, prefix: prefix_mask(prefix, len), nh: nh
                       });
    endtask

    static function logic [63:0] route_addr(ilx_key_t k);
      return k.af ? k.dst[127:64] : {k.dst[127:96], 32'h0};
    endfunction

    // Longest route of (vrf, af) covering addr with len <= max_len; -1 for none.
    function int best_route(logic [VRF_W-1:0] vrf, bit af, logic [63:0] addr, int unsigned max_len);
      int best;
      best = -1;
      foreach (routes[i])
      if (routes[i].vrf == vrf && routes[i].af == af && routes[i].len <= max_len && prefix_mask(
              addr, routes[i].len
          ) == routes[i].prefix && (best < 0 || routes[i].len > routes[best].len))
        best = i;
      return best;
    endfunction

    // Checks a result against the uncorrectable word now in place (interface: Errors on
    // lookup); the scoreboard checks everything not flagged.
    // Keys accepted within GUARD cycles of a change may or may not see it.
    localparam int unsigned GUARD = 64;

    function void check_due(ilx_key_t k, longint unsigned acc, ilx_result_t r);
      bit hit_due;
      int b;
      logic [63:0] a;
      string what;
      due_kind_e kind;
      a = route_addr(k);
      hit_due = 0;
      kind = due;
      if (kind == DUE_SKIP) return;
      if (kind != DUE_NONE) begin
        if (acc + GUARD >= due_from && acc <= due_from + GUARD) return;
        if (due_until != 0 && acc + GUARD >= due_until && acc <= due_until + GUARD) return;
        if (acc < due_from || (due_until != 0 && acc > due_until)) kind = DUE_NONE;
      end
      case (kind)
        DUE_VRF:
        hit_due = (bad_entry.size() != 0) ?
            bad_entry.exists(int'({k.vrf, k.af})) : (k.vrf == due_vrf && k.af == due_af);
        DUE_NODE:
        hit_due = k.vrf == due_vrf && k.af == due_af &&
            prefix_mask(a, STRIDE * due_level) == prefix_mask(due_path, STRIDE * due_level);
        DUE_RESULT: begin
          b = best_route(k.vrf, k.af, a, 64);
          hit_due = k.vrf == due_vrf && k.af == due_af && b >= 0 && routes[b].len == due_len &&
              routes[b].prefix == due_path;
        end
        default: hit_due = 0;
      endcase
      if (kind == DUE_ACL) begin
        acl_answer_t ans;
        string why;
        bit reads;
        reads = 0;
        if (k.acl_table == acl_table && acl.images.exists(acl_table)) begin
          void'(acl.images[acl_table].walk(acl.roots[acl_table], k, ans, why));
          if (due_cut_level >= 0)
            reads = acl.images[acl_table].path_rows[due_cut_level] == int'(due_cut_row);
          else reads = acl.images[acl_table].path_bucket == due_bucket;
        end
        if (reads) n_due_seen++;
        if (r.errors.acl_ecc != reads)
          tb_error($sformatf(
                   "tag %0h table %0d: acl_ecc %0d, the key %s the bad word",
                   r.tag,
                   k.acl_table,
                   r.errors.acl_ecc,
                   reads ? "reads" : "does not read"
                   ));
        else if (reads) n_due_checked++;
        return;
      end
      if (r.errors.acl_ecc) tb_error($sformatf("tag %0h: acl_ecc with no ACL word bad", r.tag));
      if (!hit_due) begin
        if (r.errors.lpm_ecc)
          tb_error($sformatf(
                   "tag %0h vrf %0d %s %h: lpm_ecc, but the key reads no bad word",
                   r.tag,
                   k.vrf,
                   af_name(
                       k.af
                   ),
                   a
                   ));
        return;
      end
      n_due_seen++;
      if (!r.errors.lpm_ecc) begin
        tb_error($sformatf(
                 "tag %0h vrf %0d %s %h: reads the bad word, lpm_ecc clear",
                 r.tag,
                 k.vrf,
                 af_name(
                     k.af
                 ),
                 a
                 ));
        return;
      end
      case (kind)
        DUE_VRF: begin
          what = "route_hit 0, next_hop 0";
          if (r.route_hit || r.next_hop != 0) begin
            tb_error($sformatf(
                     "tag %0h: bad VRF entry, got hit %0d nh %0h; expected %s",
                     r.tag,
                     r.route_hit,
                     r.next_hop,
                     what
                     ));
            return;
          end
        end
        DUE_NODE: begin
          b = best_route(k.vrf, k.af, a, STRIDE * due_level);
          if (b >= 0 ? !(r.route_hit && r.next_hop == routes[b].nh && r.route_len == routes[b].len)
                     : (r.route_hit && r.route_len != 0)) begin
            tb_error($sformatf(
                     "tag %0h %h: bad node at level %0d, got hit %0d nh %0h len %0d; expected %s",
                     r.tag,
                     a,
                     due_level,
                     r.route_hit,
                     r.next_hop,
                     r.route_len,
                     b >= 0 ? $sformatf(
                         "nh %0h len %0d", routes[b].nh, routes[b].len
                     ) : "the default"
                     ));
            return;
          end
        end
        DUE_RESULT: begin
          if (r.route_hit || r.next_hop != 0 || r.route_len != due_len) begin
            tb_error($sformatf(
                     "tag %0h: bad result word, got hit %0d nh %0h len %0d; expected hit 0 nh 0 len %0d",
                     r.tag,
                     r.route_hit,
                     r.next_hop,
                     r.route_len,
                     due_len
                     ));
            return;
          end
        end
        default: ;
      endcase
      n_due_checked++;
    endfunction

    // Keys by tag and results straight off the ports.
    task port_monitor();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_ni !== 1'b1) continue;
        if (env.vif.key_valid && env.vif.key_ready) begin
          key_of[env.vif.key.tag] = env.vif.key;
          acc_cycle[env.vif.key.tag] = tb_cycle;
          n_keys_table[int'({env.vif.key.vrf, env.vif.key.af})]++;
        end
        if (env.vif.result_valid && env.vif.result_ready && key_of.exists(env.vif.result.tag)) begin
          check_due(key_of[env.vif.result.tag], acc_cycle[env.vif.result.tag], env.vif.result);
          key_of.delete(env.vif.result.tag);
        end
      end
    endtask

    // A bad word is in place from now on (the fault applies at the next clock edge).
    function void begin_due(due_kind_e kind);
      due = kind;
      due_from = tb_cycle + 1;
      due_until = 0;
      n_due_seen = 0;
      env.sb.lpm_ecc_ok = kind != DUE_ACL;  // flagged results are checked by check_due
      acl_check.acl_ecc_ok = kind == DUE_ACL;
    endfunction

    // The bad word is gone (repaired, undone or unreachable); keys in flight drain first.
    task end_due();
      due_until = tb_cycle;
      env.wait_cycles(4 * GUARD);
      due = DUE_NONE;
      env.sb.lpm_ecc_ok = 0;  // nothing may be flagged from here on
      acl_check.acl_ecc_ok = 0;
    endtask

    // ---- RAMs and words -------------------------------------------------------------
    function string find_one(string must1, string must2, int index);
      foreach (ram_paths_all[i]) begin
        string lp;
        lp = ram_paths_all[i].tolower();
        if (ilx_sram_fault_pkg::find_text(lp, must1, 0) < 0) continue;
        if (must2 != "" && ilx_sram_fault_pkg::find_text(lp, must2, 0) < 0) continue;
        if (index >= 0 && last_index(ram_paths_all[i]) != index) continue;
        return ram_paths_all[i];
      end
      return "";
    endfunction

    // The last [n] in a path, -1 when none.
    static function int last_index(string p);
      for (int k = p.len() - 1; k >= 0; k--)
      if (p.substr(k, k) == "]")
        for (int j = k - 1; j >= 0; j--)
        if (p.substr(j, j) == "[") return p.substr(j + 1, k - 1).atoi();
      return -1;
    endfunction

    // Wrapper path of a route bank as the fault package names it (no ".g_macros").
    function string route_ram(int unsigned bank);
      string p;
      p = env.mem.banks[bank].path;
      if (ilx_sram_fault_pkg::ends_with(p, ".g_macros")) p = p.substr(0, p.len() - 10);
      return p;
    endfunction

    // Node words on the path of addr in (vrf, af), from the write monitor's shadow copy.
    function void node_path(logic [VRF_W-1:0] vrf, bit af, logic [63:0] addr,
                            ref int unsigned addrs[$], output int unsigned vrf_word);
      logic [NODE_DATA_W-1:0] d;
      ilx_vrf_entry_t v;
      ilx_node_t n;
      int unsigned a;
      addrs.delete();
      vrf_word = {vrf, af};
      if (!env.mem.get(MEM_VRF, vrf_word, d)) return;
      v = ilx_vrf_entry_t'(d[VRF_DATA_W-1:0]);
      if (!v.root_valid) return;
      a = v.root_ptr;
      for (int level = 0; level < (af ? LEVELS : V4_LEVELS); level++) begin
        logic [5:0] chunk;
        addrs.push_back(a);
        void'(env.mem.get(level, a, d));
        n = ilx_node_t'(d);
        chunk = prefix_chunk(addr, LEVEL_W'(level));
        if (!n.ext_bitmap[chunk] || level + 1 >= (af ? LEVELS : V4_LEVELS)) break;
        a = n.child_base | $countones(n.ext_bitmap & ((64'h1 << chunk) - 1));
      end
    endfunction

    // Result word that holds the route's next hop.
    function int unsigned result_word(logic [VRF_W-1:0] vrf, bit af, int unsigned len,
                                      logic [63:0] prefix);
      int unsigned addrs[$];
      int unsigned vw, level, j, bitpos;
      logic [NODE_DATA_W-1:0] d;
      ilx_node_t n;
      node_path(vrf, af, prefix, addrs, vw);
      level = (len + STRIDE - 1) / STRIDE - 1;
      void'(env.mem.get(level, addrs[level], d));
      n = ilx_node_t'(d);
      j = len - STRIDE * level;
      bitpos = int_bit_index(3'(j), prefix_chunk(prefix, LEVEL_W'(level)));
      return n.result_base | ($countones(n.int_bitmap & ((126'h1 << bitpos) - 1)) / LANES);
    endfunction

    // ---- ECC log ----------------------------------------------------------------------
    // Index of the site a record names (-1 for none), checking its kind and route table
    // (table valid 0 for RAMs outside the route tables).
    function int match_record(ecc_record_t r, ref ecc_site_t sites[$], input bit uncorr_log,
                              input string what);
      int found;
      string log_name;
      log_name = uncorr_log ? "UE" : "CE";
      found = -1;
      ram_ids_logged[r.ram_id] = 1;
      foreach (sites[k]) if (r.ram_id == sites[k].ram_id && r.addr == sites[k].addr) found = k;
      if (found < 0) begin
        tb_error($sformatf("%s: %s log record %s was not injected", what, log_name, record_str(r)));
        return -1;
      end
      if (r.uncorr != uncorr_log)
        tb_error(
            $sformatf(
            "%s: %s log record %s has uncorrectable %0d", what, log_name, record_str(r), r.uncorr));
      if (r.syndrome == 0) tb_error($sformatf("%s: log record with syndrome 0", what));
      if (sites[found].ctx < 0) begin
        if (r.table_valid)
          tb_error(
              $sformatf(
              "%s: record %s of a RAM outside the route tables names a table", what, record_str(r)
              ));
      end else if (!r.table_valid || int'({12'(r.vrf), r.af}) != sites[found].ctx)
        tb_error($sformatf(
                 "%s: record %s, expected table valid, vrf %0d af %0d",
                 what,
                 record_str(
                     r
                 ),
                 sites[found].ctx >> 1,
                 sites[found].ctx & 1
                 ));
      return found;
    endfunction

    // Records popped from each log since its filter was last emptied, in log order. A word
    // may log again only after 16 other records have entered the filter behind it.
    ecc_record_t logged[2][$];

    task clear_filters();
      ecc_filter_clear(1, 1);
      logged[0].delete();
      logged[1].delete();
    endtask

    function void check_filter(ecc_record_t r, bit uncorr_log, string what);
      for (int i = logged[uncorr_log].size() - 1; i >= 0; i--) begin
        if (logged[uncorr_log][i].ram_id == r.ram_id && logged[uncorr_log][i].addr == r.addr) begin
          if (logged[uncorr_log].size() - i <= 16)
            tb_error($sformatf(
                     "%s: %s logged again %0d records after its last record (filter of 16)",
                     what,
                     record_str(
                         r
                     ),
                     logged[uncorr_log].size() - i - 1
                     ));
          break;
        end
      end
      logged[uncorr_log].push_back(r);
    endfunction

    // Pops every record of one log; each must name one of `sites`.
    task drain_log(ecc_site_t sites[$], bit uncorr_log, string what, bit need_one = 1);
      ecc_record_t recs[$];
      int unsigned held;
      bit overflow;
      ecc_drain(uncorr_log, recs);
      foreach (recs[i]) begin
        void'(match_record(recs[i], sites, uncorr_log, what));
        check_filter(recs[i], uncorr_log, what);
      end
      if (recs.size() == 0 && need_one)
        tb_error($sformatf("%s: no record in the %s log", what, uncorr_log ? "UE" : "CE"));
      ecc_status(uncorr_log, held, overflow);
      if (overflow) begin
        overflow_seen[uncorr_log] = 1;
        ecc_clear_overflow(uncorr_log);
      end
    endtask

    task read_counts(output logic [31:0] corr, output logic [31:0] uncorr);
      env.apb.rd(REG_ECC_CORR_COUNT, corr);
      env.apb.rd(REG_ECC_UNCORR_COUNT, uncorr);
    endtask

    // Flip bits of a word; the same call again flips them back.
    function void flip_bits(string ram, int unsigned word, int unsigned bits[$]);
      if (ram == "") begin
        tb_error("flip: RAM not found");
        return;
      end
      foreach (bits[i]) ilx_sram_fault_pkg::flip(ram, word, bits[i]);
    endfunction

    // ---- phases -----------------------------------------------------------------------
    // Correctable errors everywhere on one route path and one ACL path: answers unchanged.
    task phase_single(ref ilx_rule_t rules[$]);
      int unsigned addrs[$];
      int unsigned vw;
      ecc_site_t sites[$];
      string rams[$];
      logic [31:0] c0, u0, c1, u1, irq;
      int unsigned held;
      bit overflow;
      ilx_key_t k;
      acl_answer_t ans;
      string why;
      clear_filters();
      node_path(0, 0, 64'h0A01_0280_0000_0000, addrs, vw);
      rams.push_back(route_ram(MEM_VRF));
      sites.push_back(site(RAM_ID_VRF, vw, route_ctx(0, 0)));
      foreach (addrs[l]) begin
        rams.push_back(route_ram(l));
        sites.push_back(site(RAM_ID_NODE0 + l, addrs[l], route_ctx(0, 0)));
      end
      rams.push_back(route_ram(MEM_RESULT));
      sites.push_back(
          site(RAM_ID_RESULT, result_word(0, 0, 25, 64'h0A01_0280_0000_0000), route_ctx(0, 0)));
      // ACL: the cut rows and the bucket of one rule's key (records name no route table).
      k = acl_keys.rule_gen.key_for_rule(rules[rules.size()/2], 1);
      void'(acl.images[acl_table].walk(acl.roots[acl_table], k, ans, why));
      for (int l = 0; l < CUT_LEVELS; l++)
        if (acl.images[acl_table].path_rows[l] >= 0) begin
          rams.push_back(find_one("g_cut", "", l));
          sites.push_back(site(RAM_ID_CUT0 + l, acl.images[acl_table].path_rows[l]));
        end
      for (int b = 0; b < TB_RULES_PER_BUCKET && acl.images[acl_table].path_bucket >= 0; b++) begin
        rams.push_back(find_one("u_bucket", "", b));
        sites.push_back(site(RAM_ID_RULE0 + b, acl.images[acl_table].path_bucket));
      end
      read_counts(c0, u0);
      foreach (rams[i]) flip_bits(rams[i], sites[i].addr, '{(i * 7) % 36});
      // Keys aimed at the flipped words.
      for (int i = 0; i < 200; i++) begin
        ilx_key_t kk;
        kk = ilx_key_gen::make_key(0, 0, ilx_key_gen::addr_under(64'h0A01_0280_0000_0000, 25));
        acl_keys.fill_acl(kk);
        if (i % 2 == 0) begin
          kk.acl_table = ACL_TABLE_W'(acl_table);
          kk.src = k.src;
          kk.sport = k.sport;
          kk.dport = k.dport;
          kk.proto = k.proto;
          kk.dscp = k.dscp;
          kk.tcp_flags = k.tcp_flags;
          kk.dst = k.dst;
          kk.af = k.af;
        end
        acl_keys.directed.push_back(kk);
      end
      // More words than the log holds: empty it a few times so every site gets in.
      for (int i = 0; i < 8; i++) begin
        env.wait_cycles(400);
        if (i == 0) begin
          // The words keep erring and the log is full: an ECC log is not empty.
          env.apb.rd(REG_IRQ_STATUS, irq);
          if (!irq[0]) tb_error("IRQ_STATUS[0] clear with records in the ECC log");
          if (irq[1]) tb_error("IRQ_STATUS[1] set by correctable errors");
        end
        drain_log(sites, 0, "single-bit flips", i == 0);
      end
      read_counts(c1, u1);
      tb_metric("ecc_single_flipped_words", rams.size(), "info");
      if (c1 <= c0) tb_error("ECC_CORR_COUNT did not move after single-bit flips");
      if (u1 != u0)
        tb_error($sformatf("ECC_UNCORR_COUNT moved (%0d -> %0d) after single-bit flips", u0, u1));
      ecc_status(1, held, overflow);
      if (held != 0 || overflow)
        tb_error($sformatf("UE log holds %0d (overflow %0d) after single-bit flips", held, overflow
                 ));
      // Flip back, let the log drain of new events, then empty it.
      foreach (rams[i]) flip_bits(rams[i], sites[i].addr, '{(i * 7) % 36});
      env.wait_cycles(200);
      drain_log(sites, 0, "single-bit flips", 0);
      read_counts(c0, u0);
      env.wait_cycles(2000);
      read_counts(c1, u1);
      if (c1 != c0)
        tb_error($sformatf(
                 "ECC_CORR_COUNT still moving after the flips were undone (%0d -> %0d)", c0, c1));
      foreach (sites[i])
        if (!ram_ids_logged.exists(sites[i].ram_id))
          tb_error(
              $sformatf(
              "no log record for RAM id %0d (%s word %0d)", sites[i].ram_id, rams[i], sites[i].addr
              ));
      env.apb.rd(REG_IRQ_STATUS, irq);
      if (irq[0]) tb_error("IRQ_STATUS[0] set with the ECC logs empty");
      // More distinct words than the log holds, read on every lookup: the log overflows (the
      // filter stops only repeats); the sticky bit clears by W1C.
      if (sites.size() > 16 && !overflow_seen[0])
        tb_error("ECC_CE_STATUS overflow never set with more erring words than records");
      ecc_status(0, held, overflow);
      if (overflow || held != 0)
        tb_error(
            $sformatf(
            "ECC_CE_STATUS holds %0d, overflow %0d with no new events after the W1C", held, overflow
            ));
      clear_filters();
    endtask

    // Lost words per bank for the subtree under (vrf, af, level, path): every array of the
    // nodes at `level` and below on that path.
    function void subtree_words(logic [VRF_W-1:0] vrf, bit af, int unsigned level,
                                logic [63:0] path, output int unsigned lost[NUM_LPM_POOLS]);
      ilx_table_layout lay;
      lay = new();
      foreach (routes[i])
      if (routes[i].vrf == vrf && routes[i].af == af && routes[i].len > STRIDE * level &&
          prefix_mask(
              routes[i].prefix, STRIDE * level
          ) == prefix_mask(
              path, STRIDE * level
          ))
        lay.add(vrf, af, routes[i].len, routes[i].prefix);
      lay.words(lost);
      for (int b = 0; b <= level; b++) lost[b] = 0;  // the path above: arrays the walk frees
    endfunction

    task expect_free_words_lpm(int unsigned lost[NUM_LPM_POOLS], string where);
      ilx_table_layout lay;
      int unsigned words[NUM_LPM_POOLS];
      int unsigned fw[NUM_POOLS];
      lay = new();
      foreach (env.model.live[t])
        foreach (env.model.live[t].nh[k]) lay.add(k[83:72], k[71], int'(k[70:64]), k[63:0]);
      lay.words(words);
      wait_for_quiet(400);
      env.read_free_words(fw);
      for (int p = 0; p < NUM_LPM_POOLS; p++)
        if (fw[p] != init_free_words(p) - words[p] - lost[p])
          tb_error($sformatf(
                   "%s: FREE_WORDS[%0d] = %0d, expected %0d (%0d live words, %0d lost)",
                   where,
                   p,
                   fw[p],
                   init_free_words(
                       p
                   ) - words[p] - lost[p],
                   words[p],
                   lost[p]
                   ));
    endtask

    // Double-bit error in the level-2 node on the 10.0/12 path.
    task phase_node();
      int unsigned addrs[$];
      int unsigned vw;
      int unsigned lost[NUM_LPM_POOLS];
      int unsigned total_lost;
      logic [31:0] u0, u1, c0, irq;
      ilx_cmd c;
      clear_filters();
      node_path(0, 0, 64'h0A01_0280_0000_0000, addrs, vw);
      subtree_words(0, 0, 2, 64'h0A01_0280_0000_0000, lost);
      total_lost = 0;
      foreach (lost[p]) total_lost += lost[p];
      read_counts(c0, u0);
      due_vrf = 0;
      due_af = 0;
      due_level = 2;
      due_path = 64'h0A01_0280_0000_0000;
      begin_due(DUE_NODE);
      flip_bits(route_ram(2), addrs[2], '{3, 100});
      for (int i = 0; i < 300; i++)
        acl_keys.directed.push_back(
            ilx_key_gen::make_key(
            0, 0, ilx_key_gen::addr_under(64'h0A00_0000_0000_0000, (i % 3 == 0) ? 8 : 12)));
      env.wait_cycles(3000);
      read_counts(c0, u1);
      if (u1 <= u0) tb_error("ECC_UNCORR_COUNT did not move after a double-bit flip");
      env.apb.rd(REG_IRQ_STATUS, irq);
      if (!irq[1]) tb_error("IRQ_STATUS[1] clear after an uncorrectable error");
      env.apb.wr(REG_IRQ_ENABLE, 32'h2);
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with the uncorrectable bit enabled");
      env.apb.wr(REG_IRQ_ENABLE, 32'h0);
      if (n_due_seen == 0) tb_error("no key read the bad node word");
      // Commands whose path meets the bad word abort; others run.
      c = env.host.insert(0, 0, 24, 64'h0A01_0500_0000_0000, 20'h555);
      c.allow_ecc = 1;
      env.host.wait_done(c);
      if (c.status != ST_ECC_ERROR)
        tb_error($sformatf("insert under the bad node: %s, expected ECC_ERROR", c.status.name()));
      c = env.host.delete(0, 0, 24, 64'h0A01_0200_0000_0000);
      c.allow_ecc = 1;
      env.host.wait_done(c);
      if (c.status != ST_ECC_ERROR)
        tb_error($sformatf("delete under the bad node: %s, expected ECC_ERROR", c.status.name()));
      add_route(1, 0, 24, 64'h0A01_0500_0000_0000, 20'h556);
      // Keys and commands of (0, IPv4) read it; the filter keeps it to one record.
      drain_log('{site(RAM_ID_NODE0 + 2, addrs[2], route_ctx(0, 0))}, 1, "double-bit node word");
      // Repair: flush the table; what lay under the bad word stays allocated.
      env.flush(0, 0, 1, 20'h00FF, c);
      if (c.status != ST_OK) tb_error($sformatf("flush of the damaged table: %s", c.status.name()));
      end_due();
      routes = routes.find() with (!(item.vrf == 0 && item.af == 0));
      tb_metric("ecc_words_under_bad_node", total_lost, "info");
      foreach (lost[p]) lost_total[p] += lost[p];
      expect_free_words_lpm(lost_total, "after the flush repair");
      // Reload; lookups normal again.
      add_route(0, 0, 8, 64'h0A00_0000_0000_0000, 20'hA);
      add_route(0, 0, 16, 64'h0A01_0000_0000_0000, 20'hB);
      add_route(0, 0, 24, 64'h0A01_0200_0000_0000, 20'hC);
      drain_log('{site(RAM_ID_NODE0 + 2, addrs[2], route_ctx(0, 0))}, 1, "after the repair", 0);
      env.apb.wr(REG_IRQ_STATUS, 32'h2);
    endtask

    // Double-bit errors in IPv6 tables: a result word of (0, IPv6), then the VRF entry of
    // (1, IPv6); a flush repairs each.
    task phase_vrf_result();
      int unsigned addrs[$];
      int unsigned vw, rw;
      ilx_cmd c;
      int unsigned lost[NUM_LPM_POOLS];
      int unsigned total;
      clear_filters();
      // Result word of the /64.
      rw = result_word(0, 1, 64, 64'h2001_0DB8_0001_0001);
      tb_info($sformatf("result word of 2001:db8:1:1::/64 at %0d", rw));
      due_vrf  = 0;
      due_af   = 1;
      due_len  = 64;
      due_path = 64'h2001_0DB8_0001_0001;
      begin_due(DUE_RESULT);
      flip_bits(route_ram(MEM_RESULT), rw, '{0, 1});
      for (int i = 0; i < 100; i++)
        acl_keys.directed.push_back(ilx_key_gen::make_key(
                                    0, 1, ilx_key_gen::addr_under(64'h2001_0DB8_0001_0001, 64)));
      env.wait_cycles(2000);
      if (n_due_seen == 0) tb_error("no key read the bad result word");
      drain_log('{site(RAM_ID_RESULT, rw, route_ctx(0, 1))}, 1, "double-bit result word");
      // The flush frees the whole trie: a bad result word hides no block.
      env.flush(0, 1, 0, 20'h0, c);
      end_due();
      routes = routes.find() with (!(item.af == 1 && item.vrf == 0));
      expect_free_words_lpm(lost_total, "after flushing a table with a bad result word");
      // VRF entry of (1, IPv6): every key of the table is flagged; the flush loses its trie.
      node_path(1, 1, 64'h2001_0DB8_0000_0000, addrs, vw);
      tb_info($sformatf("VRF entry {1, IPv6} at %0d", vw));
      subtree_words(1, 1, 0, '0, lost);
      lost[0] = 1;  // the root too: the entry that points at it is unreadable
      total   = 0;
      foreach (lost[p]) total += lost[p];
      due_vrf = 1;
      due_af  = 1;
      begin_due(DUE_VRF);
      flip_bits(route_ram(MEM_VRF), vw, '{5, 30});
      for (int i = 0; i < 100; i++)
        acl_keys.directed.push_back(ilx_key_gen::make_key(
                                    1, 1, ilx_key_gen::addr_under(64'h2001_0DB8_0000_0000, 32)));
      env.wait_cycles(2000);
      if (n_due_seen == 0) tb_error("no key read the bad VRF entry");
      c = env.host.insert(1, 1, 40, 64'h2001_0DB8_0100_0000, 20'h44);
      c.allow_ecc = 1;
      acl.wait_cmd(c);
      if (c.status != ST_ECC_ERROR)
        tb_error($sformatf("insert into a table with a bad VRF entry: %s", c.status.name()));
      // Keys that read the result word between its drain and the flush may have left
      // records too.
      drain_log('{site(RAM_ID_VRF, vw, route_ctx(1, 1)), site(RAM_ID_RESULT, rw, route_ctx(0, 1))},
                1, "double-bit VRF entry");
      // The flush cannot read the old entry: the whole old trie stays allocated.
      env.flush(1, 1, 0, 20'h0, c);
      end_due();
      routes = routes.find() with (!(item.af == 1 && item.vrf == 1));
      tb_metric("ecc_words_under_bad_vrf_entry", total, "info");
      foreach (lost[p]) lost_total[p] += lost[p];
      expect_free_words_lpm(lost_total, "after the VRF-entry flush");
      drain_log('{site(RAM_ID_VRF, vw, route_ctx(1, 1)), site(RAM_ID_RESULT, rw, route_ctx(0, 1))},
                1, "after the VRF-entry flush", 0);
      env.apb.wr(REG_IRQ_STATUS, 32'h2);
    endtask

    // Double-bit errors in a cut row, then in a rule word; a replacement repairs.
    task phase_acl(ref ilx_rule_t rules[$]);
      ilx_key_t k;
      acl_answer_t ans;
      string why;
      ilx_status_e st;
      ilx_cmd fc;
      k = acl_keys.rule_gen.key_for_rule(rules[3], 1);
      void'(acl.images[acl_table].walk(acl.roots[acl_table], k, ans, why));
      due_cut_level = 1;
      while (due_cut_level > 0 && acl.images[acl_table].path_rows[due_cut_level] < 0)
        due_cut_level--;
      due_cut_row = acl.images[acl_table].path_rows[due_cut_level];
      begin_due(DUE_ACL);
      flip_bits(find_one("g_cut", "", due_cut_level), due_cut_row, '{2, 9});
      env.wait_cycles(3000);
      if (n_due_seen == 0) tb_error("no key read the bad cut row");
      drain_log('{site(RAM_ID_CUT0 + due_cut_level, due_cut_row)}, 1, "double-bit cut row");
      flip_bits(find_one("g_cut", "", due_cut_level), due_cut_row, '{2, 9});  // undone
      end_due();
      drain_log('{site(RAM_ID_CUT0 + due_cut_level, due_cut_row)}, 1, "double-bit cut row", 0);
      due_cut_level = -1;
      due_bucket = acl.images[acl_table].path_bucket;
      begin_due(DUE_ACL);
      flip_bits(find_one("u_bucket", "", 1), due_bucket, '{20, 200});
      env.wait_cycles(3000);
      if (n_due_seen == 0) tb_error("no key read the bad rule word");
      drain_log('{site(RAM_ID_RULE0 + 1, due_bucket)}, 1, "double-bit rule word");
      // A replacement writes a fresh tree; the bad word is no longer read.
      due = DUE_SKIP;
      acl.replace(acl_table, rules, 16'hACE0, st, fc);
      end_due();
      drain_log('{site(RAM_ID_RULE0 + 1, due_bucket)}, 1, "after the replacement", 0);
      env.wait_cycles(2000);
      env.apb.wr(REG_IRQ_STATUS, 32'h2);
    endtask

    // Allocator maps and FIFOs held in macros: single-bit flips, corrected and logged.
    task phase_maps_fifos();
      string ram;
      logic [31:0] c0, u0, c1, u1;
      ecc_site_t sites[$];
      clear_filters();
      // Command FIFO: a burst of inserts queues behind the route engine; a bit of every
      // entry is flipped while they wait, and each command still does what it was sent for.
      ram = find_one("u_cmd_fifo", "", -1);
      if (ram == "") tb_info("command FIFO is not a macro in this build");
      else begin
        ilx_cmd q[$];
        sites.delete();
        for (int i = 0; i < 24; i++)
        q.push_back(env.host.insert(2, 0, 24, {8'd30, 8'(i), 8'd0, 40'h0}, NH_W'(20'h300 + i)));
        env.wait_cycles(40);
        for (int w = 0; w < 16; w++) begin
          flip_bits(ram, w, '{48 + w});  // inside the route command body
          sites.push_back(site(RAM_ID_CMD_FIFO, w));
        end
        foreach (q[i]) acl.wait_cmd(q[i]);
        for (int i = 0; i < 24; i++)
        env.keys.gen.push_under(2, 0, 24, {8'd30, 8'(i), 8'd0, 40'h0}, 2);
        env.wait_cycles(300);
        drain_log(sites, 0, "command FIFO single-bit flips");
      end
      // Result-pool map, every superblock.
      ram = find_one("u_alloc", "", POOL_RESULT);
      if (ram == "") tb_info("result-pool allocator map is not a macro in this build");
      else begin
        for (int w = 0; w < TB_RESULT_DEPTH / SUPERBLOCK; w++) begin
          flip_bits(ram, w, '{w % 128});
          sites.push_back(site(RAM_ID_MAP0 + POOL_RESULT, w));
        end
        for (int i = 0; i < 20; i++)
        add_route(2, 0, 24, {8'd20, 8'(i), 8'(i * 7), 40'h0}, NH_W'(i + 1));
        env.wait_cycles(300);
        drain_log(sites, 0, "allocator map single-bit flips");
      end
      // Result FIFO: hold the output until it is full, flip a bit in every entry.
      ram = find_one("result_fifo", "", -1);
      if (ram == "") tb_info("result FIFO is not a macro in this build");
      else begin
        sites.delete();
        env.sink.hold = 1;
        env.wait_cycles(400);
        for (int w = 0; w < RESULT_FIFO_DEPTH; w++) begin
          flip_bits(ram, w, '{(w * 5) % RESULT_W});
          sites.push_back(site(RAM_ID_RESULT_FIFO, w));
        end
        env.wait_cycles(2);
        env.sink.hold = 0;
        env.wait_cycles(300);
        drain_log(sites, 0, "result FIFO single-bit flips");
      end
    endtask

    // Double-bit errors in every map word of the level-5 cut pool: an allocation that reads
    // one takes that superblock out of use and goes elsewhere, so with every word bad it
    // finds no room. FREE_WORDS counts no superblock out of use: it reads 0.
    task phase_map_double();
      string ram;
      ecc_site_t sites[$];
      logic [31:0] c0, u0, c1, u1;
      logic [31:0] fw0, fw1;
      ilx_status_e st;
      int unsigned base;
      clear_filters();
      ram = find_one("u_alloc", "", POOL_CUT0 + 5);
      if (ram == "") begin
        tb_error("level-5 cut-pool map is not a macro in this build");
        return;
      end
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + 5), fw0);
      for (int w = 0; w < TB_CUT_DEPTH / SUPERBLOCK; w++) begin
        flip_bits(ram, w, '{w % 64, 64 + (w % 64)});
        sites.push_back(site(RAM_ID_MAP0 + POOL_CUT0 + 5, w));
      end
      read_counts(c0, u0);
      for (int i = 0; i < 3; i++) begin
        acl.alloc(5, i, st, base);
        if (st != ST_OUT_OF_MEMORY)
          tb_error($sformatf(
                   "ACL_ALLOC order %0d with every map word of the pool bad: %s (base %0d)",
                   i,
                   st.name(),
                   base
                   ));
      end
      env.wait_cycles(100);
      read_counts(c1, u1);
      if (u1 <= u0)
        tb_error("ECC_UNCORR_COUNT did not move after an allocation read a bad map word");
      drain_log(sites, 1, "double-bit allocator map words");
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + 5), fw1);
      if (fw1 != 0)
        tb_error($sformatf(
                 "FREE_WORDS[%0d] %0d -> %0d with every superblock out of use, expected 0",
                 POOL_CUT0 + 5,
                 fw0,
                 fw1
                 ));
    endtask

    // ROUTE_RECLAIM rebuilds the route maps from the live tries: the blocks left under the
    // bad node and VRF entry come back, and its data is the words the live tries hold.
    task phase_reclaim();
      ilx_cmd c;
      ilx_table_layout lay;
      int unsigned words[NUM_LPM_POOLS];
      int unsigned none[NUM_LPM_POOLS];
      int unsigned live, lost;
      env.quiesce();
      lay = new();
      foreach (env.model.live[t])
        foreach (env.model.live[t].nh[k]) lay.add(k[83:72], k[71], int'(k[70:64]), k[63:0]);
      lay.words(words);
      live = 0;
      lost = 0;
      foreach (words[p]) live += words[p];
      foreach (lost_total[p]) lost += lost_total[p];
      expect_free_words_lpm(lost_total, "before ROUTE_RECLAIM");
      c = env.host.packet('{ilx_cmd_host::header(OP_ROUTE_RECLAIM, 1, '0)}, '{1}, 1);
      acl.wait_cmd(c);
      if (c.status != ST_OK) tb_error($sformatf("ROUTE_RECLAIM: %s", c.status.name()));
      if (c.data != live)
        tb_error($sformatf("ROUTE_RECLAIM data %0d, the live tries hold %0d words", c.data, live));
      tb_metric("ecc_reclaimed_words", lost, "info");
      foreach (none[p]) none[p] = 0;
      expect_free_words_lpm(none, "after ROUTE_RECLAIM");
      foreach (lost_total[p]) lost_total[p] = 0;
    endtask

    virtual task run();
      ilx_rule_t rules[$];
      ilx_status_e st;
      ilx_cmd fc;
      ram_paths_all = ilx_sram_fault_pkg::ram_paths();
      foreach (ram_paths_all[i]) tb_info($sformatf("macro RAM %s", ram_paths_all[i]));
      fork
        port_monitor();
      join_none
      env.keys.gen.vrfs = '{0, 1, 2};
      add_route(0, 0, 0, '0, 20'hD0);
      add_route(0, 0, 8, 64'h0A00_0000_0000_0000, 20'hA);
      add_route(0, 0, 16, 64'h0A01_0000_0000_0000, 20'hB);
      add_route(0, 0, 24, 64'h0A01_0200_0000_0000, 20'hC);
      add_route(0, 0, 25, 64'h0A01_0280_0000_0000, 20'hD);
      add_route(0, 0, 28, 64'h0A01_0290_0000_0000, 20'hE);
      add_route(0, 0, 20, 64'h0A02_0000_0000_0000, 20'hF);
      add_route(0, 0, 16, 64'h0B01_0000_0000_0000, 20'h10);
      add_route(0, 1, 32, 64'h2001_0DB8_0000_0000, 20'h61);
      add_route(0, 1, 48, 64'h2001_0DB8_0001_0000, 20'h62);
      add_route(0, 1, 64, 64'h2001_0DB8_0001_0001, 20'h63);
      add_route(1, 1, 32, 64'h2001_0DB8_0000_0000, 20'h71);
      add_route(1, 1, 56, 64'h2001_0DB8_0000_4400, 20'h72);
      add_route(1, 0, 16, 64'hC0A8_0000_0000_0000, 20'h81);
      acl_table = 4;
      make_rules(44, 160, rules);
      acl.replace(acl_table, rules, 16'h4444, st, fc);
      acl_keys.aim(acl_table, rules);
      env.wait_cycles(500);
      phase_single(rules);
      phase_node();
      phase_vrf_result();
      phase_acl(rules);
      phase_maps_fifos();
      phase_map_double();
      phase_reclaim();
      tb_metric("ecc_due_results_checked", n_due_checked, "info");
    endtask
  endclass

  ecc_inject_test ecc_inject_inst = new();

  // The two logs (Ilex-LPM interface, ECC log): a corrected error in VRF 0's IPv4 root
  // node, read by every key of that table, logs once until the corrected filter is cleared;
  // a double-bit error in a bank-5 node of VRF 3 IPv6 while the corrected one repeats logs
  // once in the uncorrectable log with that table; each log overflows on its own; records
  // of route-command, flush-walk and ROUTE_RECLAIM reads name the table they work on.
  class ecc_log_test extends ecc_inject_test;
    localparam int unsigned FIRST_VPN = 10;
    localparam int unsigned NUM_VPN = 20;  // more distinct words than a log holds

    function new();
      super.new("ecc_log");
      max_cycles = 1_000_000;
    endfunction

    // The log holds exactly the records of `want` (any order, each once); they are popped.
    task expect_records(bit uncorr_log, ecc_site_t want[$], string what, bit want_overflow = 0);
      ecc_record_t recs[$];
      int unsigned held;
      bit overflow;
      int seen[int];
      ecc_status(uncorr_log, held, overflow);
      if (held != want.size() || overflow != want_overflow)
        tb_error($sformatf(
                 "%s: %s log holds %0d records, overflow %0d; expected %0d, overflow %0d",
                 what,
                 uncorr_log ? "UE" : "CE",
                 held,
                 overflow,
                 want.size(),
                 want_overflow
                 ));
      ecc_drain(uncorr_log, recs);
      foreach (recs[i]) begin
        int k;
        k = match_record(recs[i], want, uncorr_log, what);
        if (k < 0) continue;
        if (seen.exists(k))
          tb_error($sformatf("%s: %s logged twice while in the filter", what, record_str(recs[i])));
        seen[k] = 1;
      end
      if (recs.size() != held)
        tb_error($sformatf("%s: status said %0d records, %0d popped", what, held, recs.size()));
      if (want_overflow) ecc_clear_overflow(uncorr_log);
      ecc_status(uncorr_log, held, overflow);
      if (held != 0 || overflow)
        tb_error($sformatf(
                 "%s: %s log holds %0d, overflow %0d after the pops and W1C",
                 what,
                 uncorr_log ? "UE" : "CE",
                 held,
                 overflow
                 ));
    endtask

    function void push_keys(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                            int unsigned n);
      for (int i = 0; i < n; i++) begin
        ilx_key_t k;
        k = ilx_key_gen::make_key(vrf, af, ilx_key_gen::addr_under(prefix, len));
        acl_keys.fill_acl(k);
        acl_keys.directed.push_back(k);
      end
    endfunction

    static function logic [63:0] vpn_prefix(int unsigned v);
      return {8'(v), 8'h01, 48'h0};
    endfunction

    // Records of update reads name the command's table (a probe) or the walked one (a flush
    // walk, ROUTE_RECLAIM). No key reads these tables (their routes go in through the host
    // only, and keys use other VRFs), so each record comes from the update.
    task phase_update_reads();
      int unsigned path5[$], path6[$];
      int unsigned vw;
      ilx_cmd c;
      ecc_site_t probe_site, walk_site, reclaim_site;
      clear_filters();
      c = env.host.insert(5, 1, 20, 64'h2001_0000_0000_0000, 20'h51);
      env.expect_status(c, ST_OK);
      c = env.host.insert(5, 1, 32, 64'h2001_0DB8_0000_0000, 20'h52);
      env.expect_status(c, ST_OK);
      c = env.host.insert(6, 0, 8, 64'h0B00_0000_0000_0000, 20'h61);
      env.expect_status(c, ST_OK);
      c = env.host.insert(6, 0, 16, 64'h0B0B_0000_0000_0000, 20'h62);
      env.expect_status(c, ST_OK);
      env.quiesce();
      expect_records(0, '{}, "before the update reads");
      node_path(5, 1, 64'h2001_0DB8_0000_0000, path5, vw);
      node_path(6, 0, 64'h0B0B_0000_0000_0000, path6, vw);
      if (path5.size() < 2 || path6.size() < 2) begin
        tb_error($sformatf(
                 "update-read tables too shallow: %0d and %0d nodes", path5.size(), path6.size()));
        return;
      end
      // A route command's probe reads the root of (5, IPv6).
      probe_site = site(RAM_ID_NODE0, path5[0], route_ctx(5, 1));
      flip_bits(route_ram(0), path5[0], '{40});
      c = env.host.insert(5, 1, 40, 64'h2001_0DB8_0100_0000, 20'h53);
      env.expect_status(c, ST_OK);
      env.wait_cycles(100);
      flip_bits(route_ram(0), path5[0], '{40});
      expect_records(0, '{probe_site}, "route command read of the (5, IPv6) root");
      // The flush walk of (5, IPv6) reads its level-1 node.
      node_path(5, 1, 64'h2001_0DB8_0000_0000, path5, vw);
      walk_site = site(RAM_ID_NODE0 + 1, path5[1], route_ctx(5, 1));
      flip_bits(route_ram(1), path5[1], '{41});
      c = env.host.flush(5, 1, 0, 20'h0);
      env.expect_status(c, ST_OK);
      env.quiesce();  // the walk has freed the old trie
      flip_bits(route_ram(1), path5[1], '{41});  // before the freed block is written again
      expect_records(0, '{walk_site}, "flush walk of (5, IPv6)");
      // ROUTE_RECLAIM walks (6, IPv4) and reads its level-1 node.
      reclaim_site = site(RAM_ID_NODE0 + 1, path6[1], route_ctx(6, 0));
      flip_bits(route_ram(1), path6[1], '{42});
      c = env.host.packet('{ilx_cmd_host::header(OP_ROUTE_RECLAIM, 1, '0)}, '{1}, 1);
      acl.wait_cmd(c);
      if (c.status != ST_OK) tb_error($sformatf("ROUTE_RECLAIM: %s", c.status.name()));
      env.wait_cycles(100);
      flip_bits(route_ram(1), path6[1], '{42});
      expect_records(0, '{reclaim_site}, "ROUTE_RECLAIM walk of (6, IPv4)");
      expect_records(1, '{}, "update reads, corrected only");
    endtask

    virtual task run();
      int unsigned path0[$], path3[$];
      int unsigned vw, root, deep, held;
      bit overflow;
      logic [31:0] c0, u0, c1, u1, irq;
      longint unsigned n0, n1;
      ecc_site_t root_site, deep_site, vpn_sites[$], ce_sites[$];
      bit err;
      ram_paths_all = ilx_sram_fault_pkg::ram_paths();
      fork
        port_monitor();
      join_none
      env.keys.gen.vrfs = '{0, 3};
      for (int v = FIRST_VPN; v < FIRST_VPN + NUM_VPN; v++) env.keys.gen.vrfs.push_back(VRF_W'(v));
      add_route(0, 0, 0, '0, 20'hD0);
      add_route(0, 0, 8, 64'h0A00_0000_0000_0000, 20'hA);
      add_route(0, 0, 16, 64'h0A01_0000_0000_0000, 20'hB);
      add_route(0, 0, 24, 64'h0A01_0200_0000_0000, 20'hC);
      add_route(3, 1, 32, 64'h2001_0DB8_0000_0000, 20'h31);
      add_route(3, 1, 40, 64'h2001_0DB8_AB00_0000, 20'h32);
      add_route(3, 1, 48, 64'h2001_0DB8_ABCD_0000, 20'h33);
      for (int v = FIRST_VPN; v < FIRST_VPN + NUM_VPN; v++) begin
        add_route(VRF_W'(v), 0, 0, '0, NH_W'(20'h1000 + v));
        add_route(VRF_W'(v), 0, 16, vpn_prefix(v), NH_W'(20'h2000 + v));
      end
      env.wait_cycles(500);
      node_path(0, 0, 64'h0A01_0200_0000_0000, path0, vw);
      node_path(3, 1, 64'h2001_0DB8_AB00_0000, path3, vw);
      if (path0.size() == 0 || path3.size() < 7) begin
        tb_error($sformatf("trie paths too short: %0d and %0d nodes", path0.size(), path3.size()));
        return;
      end
      root = path0[0];
      deep = path3[5];
      root_site = site(RAM_ID_NODE0, root, route_ctx(0, 0));
      deep_site = site(RAM_ID_NODE0 + 5, deep, route_ctx(3, 1));
      clear_filters();
      expect_records(0, '{}, "before any flip");
      expect_records(1, '{}, "before any flip");

      // A corrected error read by every key of (0, IPv4): one record.
      read_counts(c0, u0);
      flip_bits(route_ram(0), root, '{17});
      env.wait_cycles(4);
      n0 = n_keys_table[route_ctx(0, 0)];
      push_keys(0, 0, 8, 64'h0A00_0000_0000_0000, 400);
      env.wait_cycles(2000);
      read_counts(c1, u1);
      n1 = n_keys_table[route_ctx(0, 0)];
      tb_metric("ecc_root_corrected_events", c1 - c0, "info");
      if (c1 - c0 + 16 < n1 - n0 || n1 - n0 < 300)  // keys of the last cycles read later
        tb_error(
            $sformatf(
            "ECC_CORR_COUNT moved by %0d; %0d keys of the table read the root", c1 - c0, n1 - n0));
      if (u1 != u0) tb_error("ECC_UNCORR_COUNT moved after a single-bit flip");
      // A pop with a partial strobe is refused and pops nothing.
      env.apb.write(ADDR_ECC_CE_POP, 0, err, 4'h1);
      if (!err) tb_error("ECC_CE_POP with pstrb 0x1 gave no pslverr");
      expect_records(0, '{root_site}, "root node read by every key");
      env.wait_cycles(1500);
      expect_records(0, '{}, "root node repeating, in the filter");
      ecc_filter_clear(0, 1);  // the uncorrectable filter only
      env.wait_cycles(500);
      expect_records(0, '{}, "after clearing the uncorrectable filter");
      ecc_filter_clear(1, 0);
      env.wait_cycles(500);
      expect_records(0, '{root_site}, "after clearing the corrected filter");
      expect_records(1, '{}, "corrected errors only");

      // Meanwhile a double-bit error in a bank-5 node of (3, IPv6).
      read_counts(c0, u0);
      n0 = n_keys_table[route_ctx(3, 1)];
      due_vrf = 3;
      due_af = 1;
      due_level = 5;
      due_path = 64'h2001_0DB8_AB00_0000;
      begin_due(DUE_NODE);
      flip_bits(route_ram(5), deep, '{10, 200});
      push_keys(3, 1, 40, 64'h2001_0DB8_AB00_0000, 300);
      env.wait_cycles(3000);
      read_counts(c1, u1);
      n1 = n_keys_table[route_ctx(3, 1)];
      if (n_due_seen < 100)
        tb_error($sformatf("only %0d keys read the bad bank-5 node", n_due_seen));
      if (u1 - u0 < n_due_seen)
        tb_error($sformatf(
                 "ECC_UNCORR_COUNT moved by %0d; %0d keys read the bad word", u1 - u0, n_due_seen));
      if (c1 == c0) tb_error("ECC_CORR_COUNT stopped while the root's error repeats");
      expect_records(1, '{deep_site}, "bank-5 node of VRF 3 IPv6");
      expect_records(0, '{}, "root node still in the corrected filter");
      env.apb.rd(REG_IRQ_STATUS, irq);
      if (!irq[1]) tb_error("IRQ_STATUS[1] clear after an uncorrectable error");
      flip_bits(route_ram(5), deep, '{10, 200});
      end_due();
      flip_bits(route_ram(0), root, '{17});
      env.wait_cycles(200);
      expect_records(1, '{}, "after the bank-5 word was restored");
      env.apb.wr(REG_IRQ_STATUS, 32'h2);

      // Corrected log overflow: 20 VRF entries with a single-bit error.
      clear_filters();
      for (int v = FIRST_VPN; v < FIRST_VPN + NUM_VPN; v++) begin
        vw = {VRF_W'(v), 1'b0};
        flip_bits(route_ram(MEM_VRF), vw, '{v % 36});
        vpn_sites.push_back(site(RAM_ID_VRF, vw, route_ctx(v, 0)));
        push_keys(VRF_W'(v), 0, 16, vpn_prefix(v), 20);
      end
      env.wait_cycles(2000);
      foreach (vpn_sites[i])
        flip_bits(route_ram(MEM_VRF), vpn_sites[i].addr, '{vpn_sites[i].addr / 2 % 36});
      env.wait_cycles(300);
      expect_records(1, '{}, "corrected overflow: the uncorrectable log");
      ecc_status(0, held, overflow);
      if (held != 16 || !overflow)
        tb_error($sformatf(
                 "corrected log holds %0d, overflow %0d after 20 erring words", held, overflow));
      begin
        ecc_record_t recs[$];
        int seen[int];
        ecc_drain(0, recs);
        foreach (recs[i]) begin
          int k;
          k = match_record(recs[i], vpn_sites, 0, "corrected overflow");
          if (k >= 0 && seen.exists(k))
            tb_error($sformatf("corrected overflow: %s twice", record_str(recs[i])));
          seen[k] = 1;
        end
        if (recs.size() != 16)
          tb_error($sformatf("corrected overflow: %0d records popped, expected 16", recs.size()));
      end
      ecc_clear_overflow(0);
      expect_records(0, '{}, "corrected log after the W1C");
      env.apb.rd(REG_IRQ_STATUS, irq);
      if (irq[1]) tb_error("IRQ_STATUS[1] set by corrected errors");

      // Uncorrectable log overflow: the same 20 entries with double-bit errors. A corrected
      // error in one word of another source (the (0, IPv4) root) logs once meanwhile: its
      // log neither fills nor overflows (an event meeting its source's waiting record sets
      // the overflow bit only for another word).
      clear_filters();
      bad_entry.delete();
      foreach (vpn_sites[i]) bad_entry[vpn_sites[i].addr] = 1;
      due = DUE_NONE;
      begin_due(DUE_VRF);
      foreach (vpn_sites[i]) begin
        flip_bits(route_ram(MEM_VRF), vpn_sites[i].addr, '{3, 20});
        push_keys(VRF_W'(vpn_sites[i].addr >> 1), 0, 16, vpn_prefix(vpn_sites[i].addr >> 1), 20);
      end
      ce_sites.push_back(root_site);
      flip_bits(route_ram(0), root, '{17});
      push_keys(0, 0, 8, 64'h0A00_0000_0000_0000, 100);
      env.wait_cycles(2000);
      foreach (vpn_sites[i]) flip_bits(route_ram(MEM_VRF), vpn_sites[i].addr, '{3, 20});
      flip_bits(route_ram(0), root, '{17});
      end_due();
      bad_entry.delete();
      env.wait_cycles(300);
      expect_records(0, ce_sites, "uncorrectable overflow: the corrected log");
      ecc_status(1, held, overflow);
      if (held != 16 || !overflow)
        tb_error($sformatf(
                 "uncorrectable log holds %0d, overflow %0d after 20 erring words", held, overflow
                 ));
      begin
        ecc_record_t recs[$];
        int seen[int];
        ecc_drain(1, recs);
        foreach (recs[i]) begin
          int k;
          k = match_record(recs[i], vpn_sites, 1, "uncorrectable overflow");
          if (k >= 0 && seen.exists(k))
            tb_error($sformatf("uncorrectable overflow: %s twice", record_str(recs[i])));
          seen[k] = 1;
        end
        if (recs.size() != 16)
          tb_error($sformatf("uncorrectable overflow: %0d records popped, expected 16", recs.size()
                   ));
      end
      ecc_clear_overflow(1);
      expect_records(1, '{}, "uncorrectable log after the W1C");
      env.apb.rd(REG_IRQ_STATUS, irq);
      if (!irq[1]) tb_error("IRQ_STATUS[1] clear after uncorrectable errors");
      if (irq[0]) tb_error("IRQ_STATUS[0] set with both logs empty");
      env.apb.wr(REG_IRQ_STATUS, 32'h2);
      phase_update_reads();
      tb_metric("ecc_due_results_checked", n_due_checked, "info");
    endtask
  endclass

  // ACL allocator map words that cannot be read (Ilex-LPM interface, Route commands:
  // allocator map errors): ACL_FREE into such a superblock completes ECC_ERROR and changes
  // nothing; ACL_ALLOC keeps succeeding from other superblocks; FREE_WORDS no longer counts
  // a superblock out of use.
  class ecc_acl_map_test extends ecc_inject_test;
    localparam int unsigned POOL = 5;  // level-5 cut bank: its map is a macro
    acl_held_block_t held[$];
    bit out_of_use[int unsigned];  // superblocks named by a UE record of the pool's map

    function new();
      super.new("ecc_acl_map");
      max_cycles = 1_000_000;
    endfunction

    function int unsigned held_words();
      int unsigned n;
      n = 0;
      foreach (held[i]) n += 1 << held[i].order;
      return n;
    endfunction

    // Free words of the superblocks in use.
    function int unsigned want_free(int unsigned fw0);
      int unsigned n;
      n = fw0 - held_words();
      foreach (out_of_use[s]) begin
        n -= SUPERBLOCK;
        foreach (held[i]) if (held[i].base / SUPERBLOCK == s) n += 1 << held[i].order;
      end
      return n;
    endfunction

    task expect_free_words(int unsigned fw0, string what);
      logic [31:0] fw;
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + POOL), fw);
      if (fw != want_free(fw0))
        tb_error($sformatf(
                 "%s: FREE_WORDS[%0d] = %0d, expected %0d (%0d superblocks out of use)",
                 what,
                 POOL_CUT0 + POOL,
                 fw,
                 want_free(
                     fw0
                 ),
                 out_of_use.num()
                 ));
    endtask

    // UE records of the pool's map: each must name one of `bad`; the superblocks they name
    // are out of use.
    task drain_map_log(int unsigned bad[$], string what, bit need_one);
      ecc_record_t recs [$];
      ecc_site_t   sites[$];
      foreach (bad[i]) sites.push_back(site(RAM_ID_MAP0 + POOL_CUT0 + POOL, bad[i]));
      ecc_drain(1, recs);
      foreach (recs[i]) begin
        void'(match_record(recs[i], sites, 1, what));
        check_filter(recs[i], 1, what);
        if (recs[i].ram_id == RAM_ID_MAP0 + POOL_CUT0 + POOL) out_of_use[recs[i].addr] = 1;
      end
      if (recs.size() == 0 && need_one) tb_error($sformatf("%s: no record in the UE log", what));
    endtask

    // Allocation that must succeed outside the superblocks in `bad`.
    task alloc_ok(int unsigned order, int unsigned bad[$], output int unsigned base);
      ilx_status_e st;
      acl.alloc(POOL, order, st, base);
      if (st != ST_OK) begin
        tb_error($sformatf("ACL_ALLOC order %0d: %s", order, st.name()));
        return;
      end
      foreach (bad[i])
        if (base / SUPERBLOCK == bad[i])
          tb_error($sformatf(
                   "ACL_ALLOC order %0d returned base %0d in superblock %0d, out of use",
                   order,
                   base,
                   bad[i]
                   ));
      held.push_back('{pool: POOL, base: base, order: order});
    endtask

    task free_expect(int unsigned index, ilx_status_e want, string what);
      ilx_cmd c;
      acl.free(POOL, held[index].base, held[index].order, c);
      acl.wait_cmd(c);
      if (c.status != want)
        tb_error($sformatf(
                 "%s: ACL_FREE base %0d order %0d: %s, expected %s",
                 what,
                 held[index].base,
                 held[index].order,
                 c.status.name(),
                 want.name()
                 ));
      if (c.status == ST_OK) held.delete(index);
    endtask

    virtual task run();
      string ram;
      logic [31:0] fw0, c0, u0, c1, u1;
      int unsigned base, b0, s0, s1;
      int unsigned bad[$];
      int unsigned orders[$];
      ram_paths_all = ilx_sram_fault_pkg::ram_paths();
      ram = find_one("u_alloc", "", POOL_CUT0 + POOL);
      if (ram == "") begin
        tb_error("the level-5 cut-pool map is not a macro in this build");
        return;
      end
      wait_for_quiet();
      env.apb.rd(reg_free_words(POOL_CUT0 + POOL), fw0);
      alloc_ok(0, bad, b0);
      alloc_ok(0, bad, base);
      s0 = b0 / SUPERBLOCK;
      clear_filters();
      read_counts(c0, u0);
      flip_bits(ram, s0, '{3, 70});
      free_expect(0, ST_ECC_ERROR, "free into a superblock with a bad map word");
      read_counts(c1, u1);
      if (u1 <= u0) tb_error("ECC_UNCORR_COUNT did not move after a free read a bad map word");
      drain_map_log('{s0}, "bad map word read by a free", 1);
      if (!out_of_use.exists(s0)) tb_error("no UE record for the map word the free read");
      expect_free_words(fw0, "after the refused free");
      bad.push_back(s0);
      // Allocations go elsewhere.
      orders = '{0, 0, 0, 1, 2, 3, 6, 6, 0, 0};
      foreach (orders[i]) alloc_ok(orders[i], bad, base);
      expect_free_words(fw0, "after allocations around the bad superblock");
      // The superblock the next small allocation would come from goes bad too.
      s1 = held[$].base / SUPERBLOCK;
      flip_bits(ram, s1, '{5, 90});
      bad.push_back(s1);
      for (int i = 0; i < 4; i++) alloc_ok(0, bad, base);
      for (int i = 0; i < 2; i++) alloc_ok(6, bad, base);
      // s1 is out of use once an allocation has read its word (its record says so).
      drain_map_log('{s0, s1}, "second bad map word", 0);
      expect_free_words(fw0, "after the second bad superblock");
      // Frees: refused in either bad superblock, accepted elsewhere.
      for (int i = held.size() - 1; i >= 0; i--) begin
        bit in_bad;
        in_bad = 0;
        foreach (bad[k]) if (held[i].base / SUPERBLOCK == bad[k]) in_bad = 1;
        free_expect(i, in_bad ? ST_ECC_ERROR : ST_OK, $sformatf(
                    "free into superblock %0d (bad %0d)", held[i].base / SUPERBLOCK, in_bad));
      end
      drain_map_log('{s0, s1}, "frees into bad superblocks", 0);
      expect_free_words(fw0, "after the frees");
      for (int i = 0; i < 4; i++) alloc_ok(6, bad, base);
      for (int i = 0; i < 8; i++) alloc_ok(0, bad, base);
      drain_map_log('{s0, s1}, "end", 0);
      expect_free_words(fw0, "after allocating again");
      tb_metric("ecc_acl_map_words_stuck", held_words(), "info");
    endtask
  endclass

  ecc_log_test ecc_log_inst = new();
  ecc_acl_map_test ecc_acl_map_inst = new();
endpackage
