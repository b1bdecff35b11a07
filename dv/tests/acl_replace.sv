// Repeated replacement of a full ACL table under saturating lookups: every key's action and
// rule number checked at one epoch between entry and exit, the old tree freed right behind
// each flip (its rows then reallocated and scribbled over), FREE_WORDS of the ACL pools
// tracked. Priorities are unique, so the lowest-bank tie rule never decides a winner.
package acl_replace_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  class acl_replace_test extends ilx_acl_test;
    int unsigned rounds = 3;

    function new(string name);
      super.new(name);
      max_cycles = 4_000_000;
    endfunction

    // Leave the rule pool with just the rows the next tree needs, so that rows taken
    // right after its flip can only be the old tree's (see ilx_acl_host::scribble).
    task squeeze(ref ilx_rule_t rules[$], ref acl_held_block_t filler[$]);
      ilx_acl_compiler comp;
      int unsigned fw[NUM_POOLS];
      comp = new(acl.rules_per_bucket, TB_CUT_DEPTH, TB_RULE_ROWS);
      if (!comp.compile(rules, '0)) return;
      wait_for_quiet();
      env.read_free_words(fw);
      take_spare(ACL_POOL_RULE, fw[POOL_RULE] - comp.bucket_rows(), 0, filler);
    endtask

    virtual task run();
      ilx_rule_t rules[$];
      ilx_rule_t few_rules[$];
      ilx_rule_t none[$];
      acl_held_block_t filler[$];
      ilx_status_e st;
      ilx_cmd fc;
      ilx_cmd c;
      int unsigned want[NUM_POOLS];
      int unsigned n_rules;
      int unsigned min_win;
      longint unsigned worst_commit;
      n_rules = (TB_RULES_PER_BUCKET >= 8) ? 2048 : 1024;
      min_win = 64;
      // A few routes so the route half of each result is not trivial.
      env.keys.gen.vrfs = '{0, 1};
      for (int i = 0; i < 12; i++) begin
        bit af = i[0];
        int unsigned len = af ? 48 : 24;
        env.insert(VRF_W'(i % 2), af, len, tb_rand64(), NH_W'(tb_rand(1, 20'hFFFFF)), c);
      end
      env.insert(0, 0, 0, '0, 20'h1, c);
      // Table 7: a root leaf; table 8: an empty tree (default for every key).
      make_rules(70, 5, few_rules);
      acl.replace(7, few_rules, 16'h0707, st, fc);
      acl_keys.aim(7, few_rules);
      acl.replace(8, none, 16'h0808, st, fc);
      acl_keys.aim(8, none);
      for (int round = 0; round < rounds; round++) begin
        make_rules(1000 + round, n_rules, rules);
        acl_keys.aim(0, rules);  // keys meet the new rules before and after the flip
        if (round == 1) begin
          squeeze(rules, filler);
          acl.scribble_rows = 16;
        end
        env.sink.stall_pct = (round == 1) ? 15 : 0;  // intake is measured with the output ready
        // Let a stall burst left from the last round end and its queued results drain.
        env.wait_cycles(2 * TB_OUT_CREDITS);
        env.keys.start_measure();
        acl.replace(0, rules, 16'(16'hA000 + round), st, fc);
        if (st == ST_OUT_OF_MEMORY && filler.size() != 0) begin
          // The squeeze left no room for alignment: try again with the filler returned.
          tb_info("squeezed pool too fragmented for the new tree; retrying without filler");
          acl.scribble_rows = 0;
          acl.free_blocks(filler);
          filler.delete();
          acl.replace(0, rules, 16'(16'hA000 + round), st, fc);
        end
        env.keys.stop_measure();
        if (st != ST_OK) begin
          tb_error($sformatf("round %0d: replacement failed with %s", round, st.name()));
          break;
        end
        if (round != 1 && env.keys.win_min < min_win) min_win = env.keys.win_min;
        if (acl.commit_cycles > worst_commit) worst_commit = acl.commit_cycles;
        tb_info($sformatf(
                "round %0d: %0d rules, %0d writes so far, commit %0d cycles, flip epoch %0d",
                round,
                rules.size(),
                acl.n_writes,
                acl.commit_cycles,
                fc.epoch
                ));
        if (round == 1) begin
          tb_info($sformatf("scribbled %0d rows behind the flip", acl.scribbled.size()));
          if (acl.scribbled.size() == 0 && filler.size() != 0)
            tb_error("no rule row could be taken after the flip");
          acl.free_blocks(acl.scribbled);
          acl.scribbled.delete();
          acl.free_blocks(filler);
          filler.delete();
        end
        env.wait_cycles(1500);  // lookups on the new table alone
        acl_free_prediction(want);
        expect_free_words_acl(want, $sformatf("after replacement %0d", round));
      end
      tb_metric("acl_keys_per_64_min_commit", min_win, ">=63");
      tb_metric("acl_commit_worst_cycles", worst_commit, "info");
      tb_metric("acl_stage_outstanding_max", acl.max_in_flight, $sformatf(
                "<=%0d", TB_ACL_STAGE_DEPTH));
      tb_info($sformatf("ACL results checked %0d, hits %0d", acl_check.n_checked, acl_check.n_hits
              ));
      if (acl_check.n_hits < 1000) tb_error("too few ACL hits checked");
    endtask
  endclass

  acl_replace_test acl_replace_inst = new("acl_replace");
  acl_replace_test acl_replace_rpb4_inst = new("acl_replace_rpb4");
endpackage
