// ECC at the top level under full-rate lookups: single-bit flips in every macro-based RAM
// kind (corrected, logged, answers unchanged), double-bit flips in VRF, node, result, cut
// and rule words (results flagged per the interface specification, commands that meet a
// bad node word abort ECC_ERROR, ROUTE_FLUSH repairs and LOST_WORDS counts what it could
// not reach), the ECC log records, counters and interrupt bits.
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
    bit overflow_seen;
    int unsigned lost_total[NUM_LPM_POOLS];  // words per bank left allocated by flushes
    longint unsigned due_from;  // cycle the bad word was put in place
    longint unsigned due_until;  // cycle it was repaired or undone (0 while in place)
    longint unsigned acc_cycle[logic [TAG_W-1:0]];
    longint unsigned n_due_seen;
    longint unsigned n_due_checked;
    int unsigned ram_ids_logged[int unsigned];
    string ram_paths_all[$];

    function new();
      super.new("ecc_inject");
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
        DUE_VRF: hit_due = k.vrf == due_vrf && k.af == due_af;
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
    // Pops every record; each must name one of `ids` at its address.
    task drain_log(int unsigned ids[$], int unsigned addrs[$], bit want_uncorr, string what,
                   bit need_one = 1);
      logic [31:0] h0, h1, st;
      int unsigned n;
      n = 0;
      for (int i = 0; i < 40; i++) begin
        env.apb.rd(REG_ECC_LOG_HEAD0, h0);
        if (!h0[31]) break;
        env.apb.rd(REG_ECC_LOG_HEAD1, h1);
        n++;
        ram_ids_logged[h0[29:24]] = 1;
        begin
          bit known;
          known = 0;
          foreach (ids[k]) if (h0[29:24] == ids[k] && h1[16:0] == addrs[k]) known = 1;
          if (!known)
            tb_error(
                $sformatf(
                "%s: log record RAM %0d address %0d was not injected", what, h0[29:24], h1[16:0]));
          if (h0[30] != want_uncorr && known)
            tb_error($sformatf("%s: log record RAM %0d uncorrectable %0d", what, h0[29:24], h0[30]
                     ));
          if (h0[9:0] == 0) tb_error($sformatf("%s: log record with syndrome 0", what));
        end
        env.apb.wr(REG_ECC_LOG_POP, 0);
      end
      if (n == 0 && need_one) tb_error($sformatf("%s: no ECC log record", what));
      env.apb.rd(REG_ECC_LOG_STATUS, st);
      if (st[8]) begin
        overflow_seen = 1;
        env.apb.wr(REG_ECC_LOG_STATUS, 32'h100);  // overflow: W1C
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
      int unsigned ids[$], words[$];
      string rams[$];
      logic [31:0] c0, u0, c1, u1, irq;
      ilx_key_t k;
      acl_answer_t ans;
      string why;
      node_path(0, 0, 64'h0A01_0280_0000_0000, addrs, vw);
      rams.push_back(route_ram(MEM_VRF));
      ids.push_back(RAM_ID_VRF);
      words.push_back(vw);
      foreach (addrs[l]) begin
        rams.push_back(route_ram(l));
        ids.push_back(RAM_ID_NODE0 + l);
        words.push_back(addrs[l]);
      end
      rams.push_back(route_ram(MEM_RESULT));
      ids.push_back(RAM_ID_RESULT);
      words.push_back(result_word(0, 0, 25, 64'h0A01_0280_0000_0000));
      // ACL: the cut rows and the bucket of one rule's key.
      k = acl_keys.rule_gen.key_for_rule(rules[rules.size()/2], 1);
      void'(acl.images[acl_table].walk(acl.roots[acl_table], k, ans, why));
      for (int l = 0; l < CUT_LEVELS; l++)
        if (acl.images[acl_table].path_rows[l] >= 0) begin
          rams.push_back(find_one("g_cut", "", l));
          ids.push_back(RAM_ID_CUT0 + l);
          words.push_back(acl.images[acl_table].path_rows[l]);
        end
      for (int b = 0; b < TB_RULES_PER_BUCKET && acl.images[acl_table].path_bucket >= 0; b++) begin
        rams.push_back(find_one("u_bucket", "", b));
        ids.push_back(RAM_ID_RULE0 + b);
        words.push_back(acl.images[acl_table].path_bucket);
      end
      read_counts(c0, u0);
      foreach (rams[i]) flip_bits(rams[i], words[i], '{(i * 7) % 36});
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
      // The log holds 16 records: empty it a few times so every source gets in.
      for (int i = 0; i < 8; i++) begin
        env.wait_cycles(400);
        drain_log(ids, words, 0, "single-bit flips");
      end
      read_counts(c1, u1);
      tb_metric("ecc_single_flipped_words", rams.size(), "info");
      if (c1 <= c0) tb_error("ECC_CORR_COUNT did not move after single-bit flips");
      if (u1 != u0)
        tb_error($sformatf("ECC_UNCORR_COUNT moved (%0d -> %0d) after single-bit flips", u0, u1));
      env.apb.rd(REG_IRQ_STATUS, irq);
      if (!irq[0]) tb_error("IRQ_STATUS[0] clear with records in the ECC log");
      if (irq[1]) tb_error("IRQ_STATUS[1] set by correctable errors");
      // Flip back, let the log drain of new events, then empty it.
      foreach (rams[i]) flip_bits(rams[i], words[i], '{(i * 7) % 36});
      env.wait_cycles(200);
      drain_log(ids, words, 0, "single-bit flips", 0);
      read_counts(c0, u0);
      env.wait_cycles(2000);
      read_counts(c1, u1);
      if (c1 != c0)
        tb_error($sformatf(
                 "ECC_CORR_COUNT still moving after the flips were undone (%0d -> %0d)", c0, c1));
      foreach (ids[i])
        if (!ram_ids_logged.exists(ids[i]))
          tb_error($sformatf("no log record for RAM id %0d (%s word %0d)", ids[i], rams[i], words[i]
                   ));
      env.apb.rd(REG_IRQ_STATUS, irq);
      if (irq[0]) tb_error("IRQ_STATUS[0] set with the ECC log empty");
      // Words read on every lookup overflow the 16-record log; the sticky bit clears by W1C.
      if (!overflow_seen) tb_error("ECC_LOG_STATUS overflow never set under continuous errors");
      env.apb.rd(REG_ECC_LOG_STATUS, irq);
      if (irq[8] || irq[4:0] != 0)
        tb_error($sformatf("ECC_LOG_STATUS %03h with no new events after the W1C", irq));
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
      logic [31:0] u0, u1, c0, irq, lw;
      ilx_cmd c;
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
      drain_log('{RAM_ID_NODE0 + 2}, '{addrs[2]}, 1, "double-bit node word");
      // Repair: flush the table; what lay under the bad word is lost.
      env.apb.rd(REG_LOST_WORDS, lw);
      env.flush(0, 0, 1, 20'h00FF, c);
      if (c.status != ST_OK) tb_error($sformatf("flush of the damaged table: %s", c.status.name()));
      end_due();
      routes = routes.find() with (!(item.vrf == 0 && item.af == 0));
      env.apb.rd(REG_LOST_WORDS, u1);
      tb_metric("ecc_lost_words", u1 - lw, $sformatf("%0d", total_lost));
      if (u1 - lw != total_lost)
        tb_error($sformatf("LOST_WORDS grew by %0d, expected %0d", u1 - lw, total_lost));
      foreach (lost[p]) lost_total[p] += lost[p];
      expect_free_words_lpm(lost_total, "after the flush repair");
      // Reload; lookups normal again.
      add_route(0, 0, 8, 64'h0A00_0000_0000_0000, 20'hA);
      add_route(0, 0, 16, 64'h0A01_0000_0000_0000, 20'hB);
      add_route(0, 0, 24, 64'h0A01_0200_0000_0000, 20'hC);
      drain_log('{RAM_ID_NODE0 + 2}, '{addrs[2]}, 1, "after the repair", 0);
      env.apb.wr(REG_IRQ_STATUS, 32'h2);
    endtask

    // Double-bit errors in IPv6 tables: a result word of (0, IPv6), then the VRF entry of
    // (1, IPv6); a flush repairs each.
    task phase_vrf_result();
      int unsigned addrs[$];
      int unsigned vw, rw;
      ilx_cmd c;
      int unsigned lost[NUM_LPM_POOLS];
      logic [31:0] lw0, lw1;
      int unsigned total;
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
      drain_log('{RAM_ID_RESULT}, '{rw}, 1, "double-bit result word");
      // The flush frees the whole trie: a bad result word hides no block.
      env.apb.rd(REG_LOST_WORDS, lw0);
      env.flush(0, 1, 0, 20'h0, c);
      end_due();
      routes = routes.find() with (!(item.af == 1 && item.vrf == 0));
      env.apb.rd(REG_LOST_WORDS, lw1);
      if (lw1 != lw0)
        tb_error($sformatf(
                 "LOST_WORDS grew by %0d after flushing a table with a bad result word", lw1 - lw0
                 ));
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
      drain_log('{RAM_ID_VRF, RAM_ID_RESULT}, '{vw, rw}, 1, "double-bit VRF entry");
      env.apb.rd(REG_LOST_WORDS, lw0);
      env.flush(1, 1, 0, 20'h0, c);
      end_due();
      routes = routes.find() with (!(item.af == 1 && item.vrf == 1));
      env.apb.rd(REG_LOST_WORDS, lw1);
      tb_metric("ecc_lost_words_vrf_entry", lw1 - lw0, $sformatf("%0d", total));
      if (lw1 - lw0 != total)
        tb_error($sformatf(
                 "LOST_WORDS grew by %0d after the VRF-entry flush, expected %0d", lw1 - lw0, total
                 ));
      foreach (lost[p]) lost_total[p] += lost[p];
      expect_free_words_lpm(lost_total, "after the VRF-entry flush");
      drain_log('{RAM_ID_VRF, RAM_ID_RESULT}, '{vw, rw}, 1, "after the VRF-entry flush", 0);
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
      drain_log('{RAM_ID_CUT0 + due_cut_level}, '{due_cut_row}, 1, "double-bit cut row");
      flip_bits(find_one("g_cut", "", due_cut_level), due_cut_row, '{2, 9});  // undone
      end_due();
      drain_log('{RAM_ID_CUT0 + due_cut_level}, '{due_cut_row}, 1, "double-bit cut row", 0);
      due_cut_level = -1;
      due_bucket = acl.images[acl_table].path_bucket;
      begin_due(DUE_ACL);
      flip_bits(find_one("u_bucket", "", 1), due_bucket, '{20, 200});
      env.wait_cycles(3000);
      if (n_due_seen == 0) tb_error("no key read the bad rule word");
      drain_log('{RAM_ID_RULE0 + 1}, '{due_bucket}, 1, "double-bit rule word");
      // A replacement writes a fresh tree; the bad word is no longer read.
      due = DUE_SKIP;
      acl.replace(acl_table, rules, 16'hACE0, st, fc);
      end_due();
      drain_log('{RAM_ID_RULE0 + 1}, '{due_bucket}, 1, "after the replacement", 0);
      env.wait_cycles(2000);
      env.apb.wr(REG_IRQ_STATUS, 32'h2);
    endtask

    // Allocator maps and FIFOs held in macros: single-bit flips, corrected and logged.
    task phase_maps_fifos();
      string ram;
      logic [31:0] c0, u0, c1, u1;
      int unsigned ids[$], words[$];
      // Command FIFO: a burst of inserts queues behind the route engine; a bit of every
      // entry is flipped while they wait, and each command still does what it was sent for.
      ram = find_one("u_cmd_fifo", "", -1);
      if (ram == "") tb_info("command FIFO is not a macro in this build");
      else begin
        ilx_cmd q[$];
        ids.delete();
        words.delete();
        for (int i = 0; i < 24; i++)
        q.push_back(env.host.insert(2, 0, 24, {8'd30, 8'(i), 8'd0, 40'h0}, NH_W'(20'h300 + i)));
        env.wait_cycles(40);
        for (int w = 0; w < 16; w++) begin
          flip_bits(ram, w, '{48 + w});  // inside the route command body
          ids.push_back(RAM_ID_CMD_FIFO);
          words.push_back(w);
        end
        foreach (q[i]) acl.wait_cmd(q[i]);
        for (int i = 0; i < 24; i++)
        env.keys.gen.push_under(2, 0, 24, {8'd30, 8'(i), 8'd0, 40'h0}, 2);
        env.wait_cycles(300);
        drain_log(ids, words, 0, "command FIFO single-bit flips");
      end
      // Result-pool map, every superblock.
      ram = find_one("u_alloc", "", POOL_RESULT);
      if (ram == "") tb_info("result-pool allocator map is not a macro in this build");
      else begin
        for (int w = 0; w < TB_RESULT_DEPTH / SUPERBLOCK; w++) begin
          flip_bits(ram, w, '{w % 128});
          ids.push_back(RAM_ID_MAP0 + POOL_RESULT);
          words.push_back(w);
        end
        for (int i = 0; i < 20; i++)
        add_route(2, 0, 24, {8'd20, 8'(i), 8'(i * 7), 40'h0}, NH_W'(i + 1));
        env.wait_cycles(300);
        drain_log(ids, words, 0, "allocator map single-bit flips");
      end
      // Result FIFO: hold the output until it is full, flip a bit in every entry.
      ram = find_one("result_fifo", "", -1);
      if (ram == "") tb_info("result FIFO is not a macro in this build");
      else begin
        ids.delete();
        words.delete();
        env.sink.hold = 1;
        env.wait_cycles(400);
        for (int w = 0; w < RESULT_FIFO_DEPTH; w++) begin
          flip_bits(ram, w, '{(w * 5) % RESULT_W});
          ids.push_back(RAM_ID_RESULT_FIFO);
          words.push_back(w);
        end
        env.wait_cycles(2);
        env.sink.hold = 0;
        env.wait_cycles(300);
        drain_log(ids, words, 0, "result FIFO single-bit flips");
      end
    endtask

    // Double-bit errors in every map word of the level-5 cut pool; an allocation there
    // reads one. What the allocator then returns is not specified: the test checks only
    // that the error is counted and logged as uncorrectable.
    task phase_map_double();
      string ram;
      int unsigned ids[$], words[$];
      logic [31:0] c0, u0, c1, u1;
      ilx_status_e st;
      int unsigned base;
      ram = find_one("u_alloc", "", POOL_CUT0 + 5);
      if (ram == "") begin
        tb_info("level-5 cut-pool map is not a macro in this build");
        return;
      end
      for (int w = 0; w < TB_CUT_DEPTH / SUPERBLOCK; w++) begin
        flip_bits(ram, w, '{w % 64, 64 + (w % 64)});
        ids.push_back(RAM_ID_MAP0 + POOL_CUT0 + 5);
        words.push_back(w);
      end
      read_counts(c0, u0);
      acl.alloc(5, 0, st, base);
      tb_info($sformatf("ACL_ALLOC over an uncorrectable map word: %s", st.name()));
      env.wait_cycles(100);
      read_counts(c1, u1);
      if (u1 <= u0)
        tb_error("ECC_UNCORR_COUNT did not move after an allocation read a bad map word");
      drain_log(ids, words, 1, "double-bit allocator map words");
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
      tb_metric("ecc_due_results_checked", n_due_checked, "info");
    endtask
  endclass

  ecc_inject_test ecc_inject_inst = new();
endpackage
