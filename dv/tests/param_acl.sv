// Full rule buckets at the build's RULES_PER_BUCKET: one valid rule in every rule bank of a
// bucket, written by hand and flipped in as a leaf root, so that each bank wins for some keys
// by priority and each wins ties against the banks above it.
package param_acl_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  localparam int unsigned TABLE_PRIO = 5;  // bank b wins by priority
  localparam int unsigned TABLE_TIE = 9;  // equal priorities: the lowest matching bank wins
  localparam int unsigned BAND = 4096;  // sport bands of the rules

  // Keys for the two tables, sport uniform over all bands; the rest as the base mix.
  class bucket_key_gen extends ilx_key_gen;
    virtual function void fill_acl(ref ilx_key_t k);
      super.fill_acl(k);
      if (tb_chance(90)) k.acl_table = tb_chance(50) ? TABLE_PRIO : TABLE_TIE;
    endfunction
  endclass

  class param_acl_bucket_test extends ilx_acl_test;
    int unsigned wins[int unsigned][int unsigned];  // table, bank -> results won
    int unsigned n_default[int unsigned];
    int unsigned bucket_row[int unsigned];  // table -> its bucket's rule row
    ilx_key_t key_of[logic [TAG_W-1:0]];

    function new(string name);
      super.new(name);
      max_cycles = 1_000_000;
    endfunction

    virtual function void configure();
      bucket_key_gen g = new();
      super.configure();
      env.keys.gen = g;
    endfunction

    // Every rule matches any key but its sport band. TABLE_PRIO: bank b covers sport from band
    // b up, priority falling with b, so band b's winner is bank min(b, N-1). TABLE_TIE: bank
    // b covers bands 0..b at one priority, so band b's winner is bank b (none past N-1).
    function ilx_rule_t bucket_rule(int unsigned table_id, int unsigned b);
      ilx_rule_t r = '0;
      r.valid = 1;
      r.dport_hi = '1;
      if (table_id == TABLE_PRIO) begin
        r.sport_lo = 16'(b * BAND);
        r.sport_hi = '1;
        r.prio = PRIO_W'(100 - b);
      end else begin
        r.sport_hi = 16'((b + 1) * BAND - 1);
        r.prio = PRIO_W'(50);
      end
      r.action = ACTION_W'(16'hA000 | (table_id << 4) | b);
      r.rule_num = RULE_NUM_W'(table_id * 16 + b);
      return r;
    endfunction

    task load_bucket(int unsigned table_id);
      ilx_rule_t rules[$];
      ilx_status_e st;
      int unsigned row;
      ilx_cmd c;
      acl.alloc(ACL_POOL_RULE, 0, st, row);
      if (st != ST_OK) begin
        tb_error($sformatf("ACL_ALLOC of one rule row: %s", st.name()));
        return;
      end
      bucket_row[table_id] = row;
      for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++) begin
        rules.push_back(bucket_rule(table_id, b));
        acl.write_rule(b, row, rules[$]);
      end
      acl.wait_writes();
      // rules in bank order: ties go to the lower bank
      acl.flip(table_id, acl_root(ACL_KIND_LEAF, row, ACTION_W'(16'hD000 | table_id)), rules, c);
      acl.wait_cmd(c);
      tb_info($sformatf("table %0d: %0d rules in bucket row %0d", table_id, rules.size(), row));
    endtask

    // Winners by rule number, from the results (the scoreboard checks each against the model).
    task count_wins();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_ni !== 1'b1) continue;
        if (env.vif.key_valid && env.vif.key_ready) key_of[env.vif.key.tag] = env.vif.key;
        if (env.vif.result_valid && env.vif.result_ready && key_of.exists(env.vif.result.tag)) begin
          ilx_result_t r = env.vif.result;
          int unsigned t = key_of[r.tag].acl_table;
          key_of.delete(r.tag);
          if (r.acl_hit) wins[int'(r.acl_rule) / 16][int'(r.acl_rule) % 16]++;
          else n_default[t]++;
        end
      end
    endtask

    // Between the loads and the lookups the run checks; the base test has none.
    virtual task after_load();
    endtask

    virtual task run();
      int unsigned want[NUM_POOLS];
      env.check_param_regs();
      fork
        count_wins();
      join_none
      load_bucket(TABLE_PRIO);
      load_bucket(TABLE_TIE);
      after_load();
      env.wait_cycles(20_000);
      foreach (wins[t]) foreach (wins[t][b])
        tb_info($sformatf("table %0d bank %0d won %0d", t, b, wins[t][b]));
      for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++) begin
        if (!wins.exists(TABLE_PRIO) || !wins[TABLE_PRIO].exists(b))
          tb_error($sformatf("table %0d: the rule in bank %0d never won", TABLE_PRIO, b));
        if (!wins.exists(TABLE_TIE) || !wins[TABLE_TIE].exists(b))
          tb_error($sformatf("table %0d: the rule in bank %0d never won a tie", TABLE_TIE, b));
      end
      if (!n_default.exists(TABLE_TIE)) tb_error("no key missed every rule of the tie table");
      acl_free_prediction(want);
      expect_free_words_acl(want, "two full buckets");
    endtask
  endclass

  // ACL_WRITE_RULE to a bank at or past RULES_PER_BUCKET (4..7 in the 4-rule build) completes
  // BAD_COMMAND and writes nothing (Ilex-LPM interface, completion status), even on the
  // row of a live bucket and with a rule that would win every key; FREE_WORDS and the epoch
  // stay, a later flip is not held, and the buckets keep their winners under lookups.
  class param_acl_bank_range_test extends param_acl_bucket_test;
    localparam int unsigned TABLE_AFTER = 11;  // loaded behind the refused writes

    function new(string name);
      super.new(name);
    endfunction

    function ilx_rule_t greedy_rule(int unsigned bank);
      ilx_rule_t r = '0;
      r.valid = 1;
      r.sport_hi = '1;
      r.dport_hi = '1;
      r.prio = '0;  // lowest value: would beat every rule of the bucket
      r.action = ACTION_W'(16'hBAD0 | bank);
      r.rule_num = RULE_NUM_W'(200 + bank);
      return r;
    endfunction

    task expect_bad_rule(int unsigned bank, int unsigned row);
      logic [AXIS_W-1:0] beat0, beat1;
      ilx_cmd c;
      rule_beats(bank, row, greedy_rule(bank), beat0, beat1);
      c = env.host.packet('{beat0, beat1}, '{0, 1}, 1);
      acl.wait_cmd(c);
      if (c.status != ST_BAD_COMMAND || c.opcode != OP_ACL_WRITE_RULE || c.data != 0)
        tb_error($sformatf(
                 "ACL_WRITE_RULE bank %0d row %0d: %s data %0d, expected BAD_COMMAND",
                 bank,
                 row,
                 c.status.name(),
                 c.data
                 ));
    endtask

    virtual task after_load();
      int unsigned fw0[NUM_POOLS], fw1[NUM_POOLS];
      logic [31:0] e0, e1;
      int unsigned refused;
      if (TB_RULES_PER_BUCKET >= 8) begin
        tb_error("this test needs a build with fewer than 8 rules per bucket");
        return;
      end
      env.wait_cycles(2_000);
      env.read_free_words(fw0);
      env.apb.rd(REG_EPOCH, e0);
      refused = 0;
      for (int unsigned bank = TB_RULES_PER_BUCKET; bank < 8; bank++) begin
        expect_bad_rule(bank, bucket_row[TABLE_PRIO]);
        expect_bad_rule(bank, bucket_row[TABLE_TIE]);
        expect_bad_rule(bank, TB_RULE_ROWS - 1);
        refused += 3;
      end
      env.wait_cycles(200);
      env.read_free_words(fw1);
      env.apb.rd(REG_EPOCH, e1);
      foreach (fw0[p])
        if (fw1[p] != fw0[p])
          tb_error($sformatf("refused writes: FREE_WORDS[%0d] %0d -> %0d", p, fw0[p], fw1[p]));
      if (e1 != e0) tb_error($sformatf("refused writes: epoch %0d -> %0d", e0, e1));
      load_bucket(TABLE_AFTER);
      tb_metric("acl_rule_writes_refused", refused, "info");
    endtask
  endclass

  param_acl_bucket_test param_acl_bucket_inst = new("param_acl_bucket");
  param_acl_bucket_test param_acl_bucket_rpb4_inst = new("param_acl_bucket_rpb4");
  param_acl_bank_range_test param_acl_bank_range_rpb4_inst = new("param_acl_bank_range_rpb4");
endpackage
