// Uncorrectable words in the block's queues under full-rate lookups (Ilex-LPM interface,
// Errors on lookup, Commands, Completion, ECC log): a result FIFO entry gives its result the
// marked form in its place in the stream; a command FIFO beat makes its packet complete
// ECC_ERROR, not executed, and no other packet; a completion FIFO word leaves with bit 88 set; a
// staged rule is written as no rule and its write completes ECC_ERROR. Each is logged with RAM id
// 46, 47, 48 or 49 at the entry, and every other
// key and command is answered as the models say. The entry that holds a given result, beat
// or completion is found from the writes at the RAM's ports (macro ports, or the ports of a
// flop array's wrapper).
package ecc_queues_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import ecc_inject_pkg::*;

  class ecc_queue_test extends ecc_inject_test;
    string ram;
    ilx_rule_t rules[$];

    function new(string name);
      super.new(name);
      max_cycles = 1_500_000;
    endfunction

    task setup(string ram_suffix, string what);
      ilx_status_e st;
      ilx_cmd fc;
      ilx_sram_fault_pkg::path_list_t hits;
      ram_paths_all = ilx_sram_fault_pkg::ram_paths();
      hits = ilx_sram_fault_pkg::find_ram(ram_suffix);
      if (hits.size() == 0) hits = ilx_sram_fault_pkg::find_flop_ram(ram_suffix);
      if (hits.size() != 1) begin
        tb_error($sformatf(
                 "%s (%s) is not one macro-based or flop RAM in this build (%0d found): its bits cannot be flipped",
                 what,
                 ram_suffix,
                 hits.size()
                 ));
        return;
      end
      ram = hits[0];
      if (ram_log.watch(ram) == 0) tb_error($sformatf("no access tap on %s", ram));
      env.keys.gen.vrfs = '{0, 1};
      add_route(0, 0, 0, '0, 20'hD0);
      add_route(0, 0, 8, 64'h0A00_0000_0000_0000, 20'hA);
      add_route(0, 0, 24, 64'h0A01_0200_0000_0000, 20'hC);
      add_route(0, 1, 32, 64'h2001_0DB8_0000_0000, 20'h61);
      add_route(1, 0, 16, 64'hC0A8_0000_0000_0000, 20'h81);
      acl_table = 4;
      make_rules(44, 120, rules);
      acl.replace(acl_table, rules, 16'h4444, st, fc);
      acl_keys.aim(acl_table, rules);
      env.wait_cycles(300);
    endtask

    // Latest write of every word of the watched RAM and whether it was read since.
    function void resident(ref logic [511:0] code[int unsigned], ref bit unread[int unsigned]);
      ilx_ram_access_t acc[$];
      code.delete();
      unread.delete();
      ram_log.accesses(ram, acc);
      foreach (acc[i])
      if (acc[i].write) begin
        code[acc[i].word]   = acc[i].code;
        unread[acc[i].word] = 1;
      end else if (unread.exists(acc[i].word)) unread[acc[i].word] = 0;
    endfunction

    // UE records: exactly the words in `words` of RAM `ram_id`, each once, table valid 0.
    task expect_entries(int unsigned ram_id, int unsigned words[$], string what);
      ecc_record_t recs[$];
      bit seen[int unsigned];
      ecc_drain(1, recs);
      foreach (recs[i]) begin
        bit known;
        known = 0;
        foreach (words[k]) if (recs[i].ram_id == ram_id && recs[i].addr == words[k]) known = 1;
        if (!known) tb_error($sformatf("%s: UE record %s not injected", what, record_str(recs[i])));
        if (!recs[i].uncorr || recs[i].table_valid)
          tb_error($sformatf(
                   "%s: UE record %s: uncorrectable 1 and table valid 0 expected",
                   what,
                   record_str(
                       recs[i]
                   )
                   ));
        if (seen.exists(recs[i].addr))
          tb_error($sformatf("%s: entry %0d logged twice", what, recs[i].addr));
        seen[recs[i].addr] = 1;
      end
      foreach (words[k])
        if (!seen.exists(words[k]))
          tb_error($sformatf("%s: no UE record for RAM %0d entry %0d", what, ram_id, words[k]));
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // Result FIFO: the output is held until the FIFO is full, a few unread entries get a
  // double-bit error in their next_hop bits, the output runs again.
  // ---------------------------------------------------------------------------------------
  class ecc_result_fifo_test extends ecc_queue_test;
    localparam int unsigned ROUNDS = 8;
    ilx_result_t want_marked[logic [TAG_W-1:0]];  // tag -> the entry as written
    longint unsigned n_marked;

    function new();
      super.new("ecc_result_fifo");
    endfunction

    // Every result off the port: a marked one must be an injected entry in the marked form.
    task result_monitor();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_ni !== 1'b1 || !(env.vif.result_valid && env.vif.result_ready)) continue;
        check_result(env.vif.result);
      end
    endtask

    function void check_result(ilx_result_t r);
      ilx_result_t w;
      if (!want_marked.exists(r.tag)) begin
        if (r.errors.lpm_ecc || r.errors.acl_ecc)
          tb_error($sformatf(
                   "tag %0h: lpm_ecc %0d acl_ecc %0d, no entry of it was made bad",
                   r.tag,
                   r.errors.lpm_ecc,
                   r.errors.acl_ecc
                   ));
        return;
      end
      w = want_marked[r.tag];
      want_marked.delete(r.tag);
      n_marked++;
      // Interface: lpm_ecc and acl_ecc, every answer field 0, tag and epoch as read.
      if (!(r.errors.lpm_ecc && r.errors.acl_ecc && !r.route_hit && r.next_hop == 0 &&
            r.route_len == 0 && !r.acl_hit && r.acl_rule == 0 && r.acl_action == 0 &&
            r.epoch == w.epoch))
        tb_error($sformatf(
                 "tag %0h from a bad result FIFO entry: lpm_ecc %0d acl_ecc %0d hit %0d nh %0h len %0d acl %0h/%0d/%0d epoch %0h; expected both flags, answer fields 0, epoch %0h",
                 r.tag,
                 r.errors.lpm_ecc,
                 r.errors.acl_ecc,
                 r.route_hit,
                 r.next_hop,
                 r.route_len,
                 r.acl_action,
                 r.acl_rule,
                 r.acl_hit,
                 r.epoch,
                 w.epoch
                 ));
    endfunction

    virtual task run();
      logic [31:0] c0, u0, c1, u1;
      setup("u_result_fifo.u_ram", "result FIFO");
      if (tb_errors != 0) return;
      fork
        result_monitor();
      join_none
      env.sb.lpm_ecc_ok = 1;  // marked results are checked by result_monitor
      clear_filters();
      for (int round = 0; round < ROUNDS && !tb_stop_request; round++) begin
        logic [511:0] code[int unsigned];
        bit unread[int unsigned];
        int unsigned cand[$];
        int unsigned words[$];
        int unsigned n;
        ram_log.clear();
        env.sink.hold = 1;
        env.wait_cycles(200 + tb_rand(0, 50));
        resident(code, unread);
        foreach (unread[w]) if (unread[w]) cand.push_back(w);
        if (cand.size() < 8) begin
          tb_error($sformatf(
                   "round %0d: only %0d results wait in the held result FIFO", round, cand.size()));
          env.sink.hold = 0;
          break;
        end
        cand.shuffle();
        n = 1 + round % 3;
        read_counts(c0, u0);
        for (int i = 0; i < n; i++) begin
          ilx_result_t w;
          int unsigned b;
          w = ilx_result_t'(code[cand[i]][RESULT_W-1:0]);
          if (!tag_in_flight(w.tag)) begin
            tb_error($sformatf(
                     "round %0d: result FIFO entry %0d holds tag %0h in bits [83:68], no key in flight has it (entry layout is not the result struct)",
                     round,
                     cand[i],
                     w.tag
                     ));
            continue;
          end
          want_marked[w.tag] = w;
          words.push_back(cand[i]);
          b = tb_rand(0, 19);
          // Two bits of next_hop [67:48]: tag and epoch read back unchanged.
          flip_bits(ram, cand[i], '{48 + b, 48 + (b + 1 + tb_rand(0, 17)) % 20});
        end
        tb_info($sformatf(
                "round %0d: %0d of %0d waiting entries made uncorrectable: %p",
                round,
                words.size(),
                cand.size(),
                words
                ));
        env.wait_cycles(2);
        env.sink.hold = 0;
        env.wait_cycles(400);
        if (want_marked.size() != 0)
          foreach (want_marked[t])
          tb_error($sformatf("round %0d: tag %0h never left marked", round, t));
        want_marked.delete();
        read_counts(c1, u1);
        if (u1 < u0 + words.size())
          tb_error($sformatf(
                   "round %0d: ECC_UNCORR_COUNT %0d -> %0d for %0d bad entries",
                   round,
                   u0,
                   u1,
                   words.size()
                   ));
        expect_entries(RAM_ID_RESULT_FIFO, words, $sformatf("result FIFO round %0d", round));
        begin
          logic [31:0] irq;
          env.apb.rd(REG_IRQ_STATUS, irq);
          if (!irq[1])
            tb_error(
                $sformatf(
                "round %0d: IRQ_STATUS[1] clear after an uncorrectable result FIFO entry", round));
          env.apb.wr(REG_IRQ_STATUS, 32'h2);
        end
        clear_filters();
        // Random backpressure between rounds; lookups stay right.
        env.wait_cycles(tb_rand(500, 1500));
      end
      ram_log.unwatch_all();
      tb_metric("ecc_result_fifo_marked", n_marked, "info");
    endtask

    function bit tag_in_flight(logic [TAG_W-1:0] tag);
      foreach (env.sb.inflight[i]) if (env.sb.inflight[i].key.tag == tag) return 1;
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------
  // Command FIFO: route inserts queue behind the route engine; chosen beats of packets
  // behind them are made uncorrectable while they wait: an insert, the first beat of one
  // rule write, the second beat of the next. Each of those packets completes ECC_ERROR with
  // its code and tag and does nothing; every other packet does what it was sent for and
  // completes once. The first rounds flip two tdata bits; each later round flips one tdata
  // bit and one codeword bit outside tdata, so over the rounds every such bit (where a
  // stored tlast would sit) is flipped in each of the three beats: a 1-beat packet, and a
  // rule write's first and last beat, each with a packet right behind it.
  // ---------------------------------------------------------------------------------------
  class ecc_cmd_fifo_test extends ecc_queue_test;
    localparam int unsigned DATA_ROUNDS = 3;
    // Shortest codeword that holds a beat: tdata and its SECDED check bits.
    localparam int unsigned MIN_CODE_W = AXIS_W + secded_check_w(AXIS_W);
    localparam int unsigned OUTSIDE_BITS = MIN_CODE_W - AXIS_W;
    int tdata_at = -1;  // codeword bit of tdata[0] in an entry (0 or 1), found from the writes
    int unsigned n_full_flips;  // flips made while the FIFO was full (tready low)

    // Codeword bits below MIN_CODE_W outside tdata: check bits or a stored tlast.
    function void outside_bits(ref int unsigned bits[$]);
      bits.delete();
      for (int b = 0; b < MIN_CODE_W; b++)
      if (b < tdata_at || b >= tdata_at + AXIS_W) bits.push_back(b);
    endfunction

    function new();
      super.new("ecc_cmd_fifo");
    endfunction

    // Entry that holds `beat` (written, not yet read), or -1.
    function int find_beat(logic [AXIS_W-1:0] beat);
      logic [511:0] code[int unsigned];
      bit unread[int unsigned];
      resident(code, unread);
      foreach (code[w])
      if (unread[w])
        for (int off = 0; off <= 1; off++)
        if ((tdata_at < 0 || tdata_at == off) && code[w][off+:AXIS_W] == beat) begin
          tdata_at = off;
          return int'(w);
        end
      return -1;
    endfunction

    // Waits until the beat is in the FIFO, then makes its entry uncorrectable: tdata bit
    // `tdata_bit` (in [255:224], zero in every packet here) and either tdata bit 241
    // (outside < 0) or outside bit number `outside`. Returns the entry, -1 if it went by.
    task break_beat(logic [AXIS_W-1:0] beat, string what, int unsigned tdata_bit, int outside,
                    output int entry);
      int unsigned bits[$];
      int unsigned second;
      entry = -1;
      for (int i = 0; i < 4000 && entry < 0; i++) begin
        @(posedge env.vif.clk);
        entry = find_beat(beat);
      end
      if (entry < 0) begin
        tb_error($sformatf("%s: beat never seen waiting in the command FIFO", what));
        return;
      end
      outside_bits(bits);
      second = outside < 0 ? tdata_at + 241 : bits[outside%bits.size()];
      flip_bits(ram, entry, '{tdata_at + tdata_bit, second});
      if (env.vif.cmd_tvalid && !env.vif.cmd_tready) n_full_flips++;
      tb_info($sformatf(
              "%s: command FIFO entry %0d made uncorrectable (codeword bits %0d, %0d)%s",
              what,
              entry,
              tdata_at + tdata_bit,
              second,
              env.vif.cmd_tvalid && !env.vif.cmd_tready ? ", FIFO full" : ""
              ));
    endtask

    // Rule writes to one row of a rule block the host owns; a write that reaches the bank
    // shows at its macro ports.
    function int unsigned bank_writes(string bank_ram, int unsigned row);
      ilx_ram_access_t acc[$];
      int unsigned n;
      n = 0;
      ram_log.accesses(bank_ram, acc);
      foreach (acc[i]) if (acc[i].write && acc[i].word == row) n++;
      return n;
    endfunction

    function ilx_rule_t probe_rule(int unsigned n);
      ilx_rule_t r;
      r = '0;
      r.valid = 1;
      r.sport_hi = '1;
      r.dport_hi = '1;
      r.prio = PRIO_W'(n);
      r.action = ACTION_W'(16'hC000 + n);
      r.rule_num = RULE_NUM_W'(n);
      return r;
    endfunction

    virtual task run();
      ilx_cmd ins[$];
      ilx_cmd bad_ins, rule_b0, rule_b1, rule_ok, tail;
      logic [AXIS_W-1:0] b0, b1, c0b, c1b, g0, g1;
      logic [31:0] cc0, u0, cc1, u1;
      int unsigned row, bank;
      int entry;
      int unsigned words[$];
      string bank_ram;
      ilx_status_e st;
      setup("u_cmd_fifo.u_ram", "command FIFO");
      if (tb_errors != 0) return;
      fork
        port_monitor();
      join_none
      // A rule row of the host's own, outside every table.
      acl.alloc(ACL_POOL_RULE, 0, st, row);
      if (st != ST_OK) tb_error($sformatf("rule row: %s", st.name()));
      bank = 2;
      bank_ram = find_one("u_bucket", "", bank);
      if (bank_ram == "" || ram_log.watch(bank_ram) == 0)
        tb_error("rule bank 2 is not a macro with a tap");
      clear_filters();
      for (int round = 0; round < DATA_ROUNDS + OUTSIDE_BITS && !tb_stop_request; round++) begin
        int k;
        k = round < DATA_ROUNDS ? -1 : round - DATA_ROUNDS;  // outside bit of this round
        ins.delete();
        words.delete();
        ram_log.clear();
        read_counts(cc0, u0);
        // A burst the route engine takes one by one.
        for (int i = 0; i < 24; i++) begin
          logic [63:0] p;
          p = {8'd30, 8'(round), 8'(i), 40'h0};
          ins.push_back(env.host.insert(0, 0, 24, p, NH_W'(20'h3000 + 32 * round + i)));
          env.keys.gen.add_target(0, 0, 24, p);
        end
        // Completed by the framer, not the route engine: outside the route class's order,
        // so the host leaves it to this test (raw) and the model sees no change.
        bad_ins = ins[14];
        bad_ins.raw = 1;
        rule_beats(bank, row, probe_rule(3 * round), c0b, c1b);
        rule_b0 = env.host.packet('{c0b, c1b}, '{0, 1}, 1);  // first beat bad
        rule_beats(bank, row, probe_rule(3 * round + 1), b0, b1);
        rule_b1 = env.host.packet('{b0, b1}, '{0, 1}, 1);  // second beat bad
        rule_beats(bank, row, probe_rule(3 * round + 2), g0, g1);
        rule_ok = env.host.packet('{g0, g1}, '{0, 1}, 1);  // good, and seen at the bank
        tail = env.host.insert(1, 1, 48, {16'h2001, 16'h0DB8, 8'(round), 24'h0},
                               NH_W'(20'h4000 + round));
        env.keys.gen.add_target(1, 1, 48, {16'h2001, 16'h0DB8, 8'(round), 24'h0});
        // The host writes the tag into beat 0 when it queues the packet.
        break_beat(bad_ins.beats[0], $sformatf("round %0d insert", round), 230, k, entry);
        if (entry >= 0) words.push_back(entry);
        break_beat(rule_b0.beats[0], $sformatf("round %0d rule write beat 0", round), 235,
                   k < 0 ? k : k + 3, entry);
        if (entry >= 0) words.push_back(entry);
        break_beat(rule_b1.beats[1], $sformatf("round %0d rule write beat 1", round), 250,
                   k < 0 ? k : k + 6, entry);
        if (entry >= 0) words.push_back(entry);
        foreach (ins[i]) acl.wait_cmd(ins[i]);
        acl.wait_cmd(rule_b1);
        acl.wait_cmd(rule_b0);
        acl.wait_cmd(rule_ok);
        acl.wait_cmd(tail);
        if (bad_ins.status != ST_ECC_ERROR)
          tb_error($sformatf(
                   "round %0d: insert with a bad beat: %s, expected ECC_ERROR",
                   round,
                   bad_ins.status.name()
                   ));
        foreach (ins[i])
        if (i != 14 && ins[i].status != ST_OK)
          tb_error($sformatf(
                   "round %0d: insert %0d behind the bad beat: %s", round, i, ins[i].status.name()
                   ));
        if (rule_b1.status != ST_ECC_ERROR || rule_b0.status != ST_ECC_ERROR)
          tb_error($sformatf(
                   "round %0d: rule writes with a bad beat: %s (beat 1), %s (beat 0), expected ECC_ERROR",
                   round,
                   rule_b1.status.name(),
                   rule_b0.status.name()
                   ));
        if (rule_ok.status != ST_OK)
          tb_error($sformatf("round %0d: good rule write: %s", round, rule_ok.status.name()));
        if (tail.status != ST_OK)
          tb_error($sformatf(
                   "round %0d: insert after the bad packets: %s", round, tail.status.name()));
        // Only the good rule write reached the bank.
        if (bank_writes(bank_ram, row) != 1)
          tb_error($sformatf(
                   "round %0d: %0d writes to rule bank %0d row %0d, expected 1 (the good one)",
                   round,
                   bank_writes(
                       bank_ram, row
                   ),
                   bank,
                   row
                   ));
        read_counts(cc1, u1);
        if (u1 < u0 + words.size())
          tb_error($sformatf(
                   "round %0d: ECC_UNCORR_COUNT %0d -> %0d for %0d bad entries",
                   round,
                   u0,
                   u1,
                   words.size()
                   ));
        env.wait_cycles(300);
        expect_entries(RAM_ID_CMD_FIFO, words, $sformatf("command FIFO round %0d", round));
        clear_filters();
        begin
          int unsigned want[NUM_POOLS];
          expect_free_words_lpm(lost_total, $sformatf("round %0d", round));
          acl_free_prediction(want);
          expect_free_words_acl(want, $sformatf("round %0d", round));
        end
      end
      ram_log.unwatch_all();
      if (n_full_flips == 0) tb_error("no beat was made uncorrectable while the FIFO was full");
      tb_metric("ecc_cmd_fifo_full_flips", n_full_flips, "info");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // Completion FIFO: completions are held at the port; chosen ones get a double-bit error in
  // their data field while they wait and leave with bit 88 set, the rest as read. Only words
  // seen written and not yet read are chosen: the first ones held may have gone past the RAM.
  // ---------------------------------------------------------------------------------------
  class ecc_cpl_fifo_test extends ecc_queue_test;
    function new();
      super.new("ecc_cpl_fifo");
    endfunction

    // Entry holding the completion of c (not yet read) and its data field's lowest codeword
    // bit: the beat layout (opcode [3:0], tag [23:8], data [87:56]) or the field order of
    // the completion struct (opcode [87:84], tag [79:64], data [31:0]). -1 when not found.
    function int find_cpl(ilx_cmd c, output int data_at);
      logic [511:0] code[int unsigned];
      bit unread[int unsigned];
      resident(code, unread);
      data_at = -1;
      foreach (code[w])
      if (unread[w]) begin
        if (code[w][23:8] == c.tag && code[w][3:0] == c.beats[0][3:0]) begin
          data_at = 56;
          return int'(w);
        end
        if (code[w][79:64] == c.tag && code[w][87:84] == c.beats[0][3:0]) begin
          data_at = 0;
          return int'(w);
        end
      end
      return -1;
    endfunction

    virtual task run();
      ilx_cmd q[$];
      int unsigned targets[$];
      int unsigned words[$];
      logic [31:0] c0, u0, c1, u1;
      setup("u_cpl_fifo.u_ram", "completion FIFO");
      if (tb_errors != 0) return;
      fork
        port_monitor();
      join_none
      clear_filters();
      for (int round = 0; round < 4 && !tb_stop_request; round++) begin
        q.delete();
        words.delete();
        targets.delete();
        ram_log.clear();
        read_counts(c0, u0);
        env.host.cpl_hold = 1;
        for (int i = 0; i < 8; i++) begin
          logic [63:0] p;
          p = {8'd40, 8'(round), 8'(i), 40'h0};
          q.push_back(env.host.insert(0, 0, 24, p, NH_W'(20'h5000 + 16 * round + i)));
          env.keys.gen.add_target(0, 0, 24, p);
        end
        // Wait for the eight completions to be held (no new one stored for 3,000 cycles),
        // then take those stored in the RAM.
        begin
          int last_found;
          int quiet;
          int unsigned stored[$];
          int data_at;
          last_found = 0;
          quiet = 0;
          for (int t = 0; t < 20000 && quiet < 3000; t++) begin
            int found;
            env.wait_cycles(1);
            found = 0;
            foreach (q[i]) if (find_cpl(q[i], data_at) >= 0) found++;
            if (found == q.size()) break;
            quiet = (found == last_found && found > 0) ? quiet + 1 : 0;
            last_found = found;
          end
          foreach (q[i]) if (find_cpl(q[i], data_at) >= 0) stored.push_back(i);
          if (stored.size() < 2) begin
            tb_error($sformatf(
                     "round %0d: %0d of %0d held completions seen stored in the FIFO RAM",
                     round,
                     stored.size(),
                     q.size()
                     ));
            env.host.cpl_hold = 0;
            break;
          end
          tb_info($sformatf(
                  "round %0d: %0d of %0d held completions stored in the FIFO RAM",
                  round,
                  stored.size(),
                  q.size()
                  ));
          stored.shuffle();
          targets = '{stored[0], stored[1]};
        end
        foreach (targets[k]) begin
          int w;
          int data_at;
          w = find_cpl(q[targets[k]], data_at);
          if (w < 0) begin
            tb_error($sformatf(
                     "round %0d: completion of %s never seen waiting in the FIFO",
                     round,
                     q[targets[k]].describe()
                     ));
            continue;
          end
          // Data bits 4 and 19: an insert's data is 0, so it reads back 0x80010.
          flip_bits(ram, w, '{data_at + 4, data_at + 19});
          q[targets[k]].allow_cpl_ecc = 1;
          words.push_back(w);
        end
        tb_info($sformatf(
                "round %0d: completions %p made uncorrectable in entries %p", round, targets, words
                ));
        env.wait_cycles(2);
        env.host.cpl_hold = 0;
        foreach (q[i]) acl.wait_cmd(q[i]);
        foreach (targets[k]) begin
          ilx_cmd c;
          c = q[targets[k]];
          if (!c.cpl_ecc)
            tb_error($sformatf(
                     "round %0d: %s: completion bit 88 clear after a double-bit error in its FIFO word",
                     round,
                     c.describe()
                     ));
          if (c.data != 32'h0008_0010)
            tb_error($sformatf(
                     "round %0d: %s: data %0h, expected 80010 as read", round, c.describe(), c.data
                     ));
        end
        read_counts(c1, u1);
        if (u1 < u0 + words.size())
          tb_error($sformatf(
                   "round %0d: ECC_UNCORR_COUNT %0d -> %0d for %0d bad entries",
                   round,
                   u0,
                   u1,
                   words.size()
                   ));
        env.wait_cycles(300);
        expect_entries(RAM_ID_CPL_FIFO, words, $sformatf("completion FIFO round %0d", round));
        clear_filters();
      end
      ram_log.unwatch_all();
    endtask
  endclass


  // ---------------------------------------------------------------------------------------
  // ACL rule staging: completions are held at the port and ACL_ALLOCs of pool 7 (BAD_COMMAND
  // from the commit unit) fill the completion path, so that four rule writes to one
  // host-owned row of a rule bank stay staged: the first in the bank, the second in its head
  // register, the last two in the staging RAM. The fillers that do so (one or two more than
  // the path holds; a third more would hold the ACL commands behind it) are found by trial.
  // The third write gets a double-bit error and the fourth a single-bit one; then the port
  // runs again. The third reaches the bank as no rule (valid 0, the rest as read) and
  // completes ECC_ERROR, logged uncorrectable at its entry; the fourth is corrected (OK,
  // logged corrected); the others complete OK as sent.
  // ---------------------------------------------------------------------------------------
  class ecc_acl_stage_test extends ecc_queue_test;
    localparam int unsigned WRITES = 4;
    localparam int unsigned ROUNDS = 4;

    function new();
      super.new("ecc_acl_stage");
    endfunction

    function ilx_rule_t probe_rule(int unsigned n);
      ilx_rule_t r;
      r = '0;
      r.valid = 1;
      r.sport_hi = '1;
      r.dport_hi = '1;
      r.prio = PRIO_W'(n);
      r.action = ACTION_W'(16'hD000 + n);
      r.rule_num = RULE_NUM_W'(n);
      return r;
    endfunction

    // Staging RAM entry holding `rule`, written and not yet read, or -1.
    function int find_rule(ilx_rule_t rule);
      logic [511:0] code[int unsigned];
      bit unread[int unsigned];
      resident(code, unread);
      foreach (code[w]) if (unread[w] && code[w][RULE_DATA_W-1:0] == rule) return int'(w);
      return -1;
    endfunction

    // Holds completions, sends `fillers` ACL_ALLOCs of pool 7 and the rule writes; returns
    // the staging RAM entries of writes 2 and 3 (-1 when not waiting there).
    task stage(int unsigned bank, int unsigned row, int unsigned fillers, ref ilx_rule_t sent[$],
               ref ilx_cmd fill[$], ref ilx_cmd w[$], output int entry2, output int entry3);
      ram_log.clear();
      env.host.cpl_hold = 1;
      for (int i = 0; i < int'(fillers); i++)
        fill.push_back(env.host.packet('{alloc_beat(7, 0)}, '{1}, 1));
      env.wait_cycles(200);
      // Raw packets: the host's own ACL checks leave their statuses to this test.
      foreach (sent[i]) begin
        logic [AXIS_W-1:0] b0, b1;
        rule_beats(bank, row, sent[i], b0, b1);
        w.push_back(env.host.packet('{b0, b1}, '{0, 1}, 1));
      end
      env.wait_cycles(300);
      entry2 = find_rule(sent[2]);
      entry3 = find_rule(sent[3]);
    endtask

    // Lets the port run and waits for every command of a round.
    task release_all(ref ilx_cmd fill[$], ref ilx_cmd w[$], input int round);
      env.host.cpl_hold = 0;
      foreach (fill[i]) acl.wait_cmd(fill[i]);
      foreach (w[i]) acl.wait_cmd(w[i]);
      foreach (fill[i])
      if (fill[i].status != ST_BAD_COMMAND)
        tb_error($sformatf(
                 "round %0d: ACL_ALLOC of pool 7 (%0d): %s", round, i, fill[i].status.name()));
    endtask

    virtual task run();
      ilx_status_e st;
      int unsigned row;
      int unsigned bank;
      int unsigned fillers;
      string bank_ram;
      setup("u_rule_stage.u_ram", "ACL rule staging RAM");
      if (tb_errors != 0) return;
      fork
        port_monitor();
      join_none
      acl.alloc(ACL_POOL_RULE, 0, st, row);  // a rule row outside every table
      if (st != ST_OK) tb_error($sformatf("rule row: %s", st.name()));
      bank = 1;
      bank_ram = find_one("u_bucket", "", bank);
      if (bank_ram == "" || ram_log.watch(bank_ram) == 0)
        tb_error("rule bank 1 is not a macro with a tap");
      clear_filters();
      fillers = 8;
      for (int round = 0; round < ROUNDS && !tb_stop_request; round++) begin
        ilx_cmd fill[$];
        ilx_cmd w[$];
        ilx_rule_t sent[$];
        int bad_entry;
        int fixed_entry;
        logic [31:0] c0, u0, c1, u1;
        ilx_ram_access_t acc[$];
        ilx_rule_t at_bank[$];
        ecc_record_t recs[$];
        read_counts(c0, u0);
        for (int i = 0; i < WRITES; i++) sent.push_back(probe_rule(WRITES * round + i));
        forever begin
          stage(bank, row, fillers, sent, fill, w, bad_entry, fixed_entry);
          if (bad_entry >= 0 && fixed_entry >= 0) break;
          // Too few fillers: the writes drained; too many: they wait behind the ACL queue.
          release_all(fill, w, round);
          foreach (w[i])
          if (w[i].status != ST_OK)
            tb_error($sformatf("round %0d: rule write %0d: %s", round, i, w[i].status.name()));
          fill.delete();
          w.delete();
          if (++fillers > 40) break;
        end
        if (fillers > 40) begin
          tb_error("rule writes 2 and 3 never seen waiting in the staging RAM");
          break;
        end
        // action bits 2 and 9: two errors; prio bit 3: one
        flip_bits(ram, bad_entry, '{RULE_NUM_W + 2, RULE_NUM_W + 9});
        flip_bits(ram, fixed_entry, '{RULE_NUM_W + ACTION_W + 3});
        tb_info($sformatf(
                "round %0d (%0d fillers): staged writes 2 and 3 (entries %0d, %0d) given 2 and 1 bit errors",
                round,
                fillers,
                bad_entry,
                fixed_entry
                ));
        env.wait_cycles(2);
        release_all(fill, w, round);
        foreach (w[i]) begin
          ilx_status_e want;
          want = (i == 2) ? ST_ECC_ERROR : ST_OK;
          if (w[i].status != want)
            tb_error($sformatf(
                     "round %0d: rule write %0d: %s, expected %s",
                     round,
                     i,
                     w[i].status.name(),
                     want.name()
                     ));
        end
        // What reached the bank, in order: the bad rule as read with valid 0.
        ram_log.accesses(bank_ram, acc);
        foreach (acc[i]) if (acc[i].write && acc[i].word == row) at_bank.push_back(acc[i].code);
        if (at_bank.size() != WRITES) begin
          tb_error($sformatf(
                   "round %0d: %0d writes to rule bank %0d row %0d, expected %0d",
                   round,
                   at_bank.size(),
                   bank,
                   row,
                   WRITES
                   ));
        end else begin
          foreach (at_bank[i]) begin
            ilx_rule_t want;
            want = sent[i];
            if (i == 2) begin
              want.action[2] = !want.action[2];
              want.action[9] = !want.action[9];
              want.valid = 0;
            end
            if (at_bank[i] != want)
              tb_error($sformatf(
                       "round %0d: rule write %0d reached the bank as %p, expected %p",
                       round,
                       i,
                       at_bank[i],
                       want
                       ));
          end
        end
        read_counts(c1, u1);
        if (u1 < u0 + 1 || c1 < c0 + 1)
          tb_error($sformatf(
                   "round %0d: ECC counts corrected %0d -> %0d, uncorrectable %0d -> %0d",
                   round,
                   c0,
                   c1,
                   u0,
                   u1
                   ));
        env.wait_cycles(300);
        expect_entries(RAM_ID_ACL_STAGE, '{bad_entry}, $sformatf("staging RAM round %0d", round));
        ecc_drain(0, recs);
        if (!(recs.size() == 1 && recs[0].ram_id == RAM_ID_ACL_STAGE &&
              recs[0].addr == fixed_entry && !recs[0].uncorr && !recs[0].table_valid))
          tb_error($sformatf(
                   "round %0d: CE log holds %0d records (%s), expected one of RAM %0d entry %0d",
                   round,
                   recs.size(),
                   recs.size() != 0 ? record_str(
                       recs[0]
                   ) : "none",
                   RAM_ID_ACL_STAGE,
                   fixed_entry
                   ));
        clear_filters();
        env.wait_cycles(tb_rand(200, 600));
      end
      ram_log.unwatch_all();
    endtask
  endclass

  ecc_result_fifo_test ecc_result_fifo_inst = new();
  ecc_cmd_fifo_test ecc_cmd_fifo_inst = new();
  ecc_cpl_fifo_test ecc_cpl_fifo_inst = new();
  ecc_acl_stage_test ecc_acl_stage_inst = new();
endpackage
