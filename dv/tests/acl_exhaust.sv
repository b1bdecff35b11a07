// ACL memory exhaustion partway through a replacement: the host frees what it allocated,
// the live table keeps answering unchanged (the scoreboard checks every key against it),
// and FREE_WORDS of every ACL pool come back to their values before the attempt.
package acl_exhaust_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  class acl_exhaust_test extends ilx_acl_test;
    function new();
      super.new("acl_exhaust");
      max_cycles = 4_000_000;
    endfunction

    // Take blocks of `pool` (largest first) until fewer than `leave` rows are free.
    task fill_pool(int unsigned pool, int unsigned leave, ref acl_held_block_t held[$]);
      int unsigned fw[NUM_POOLS];
      wait_for_quiet();
      env.read_free_words(fw);
      take_spare(pool, fw[POOL_CUT0+pool], leave, held);
    endtask

    task attempt(int unsigned table_id, ref ilx_rule_t rules[$], input string what);
      ilx_status_e st;
      ilx_cmd fc;
      int unsigned fw_before[NUM_POOLS];
      int unsigned fw_after[NUM_POOLS];
      int unsigned allocs_before;
      wait_for_quiet();
      env.read_free_words(fw_before);
      allocs_before = acl.n_allocs;
      acl.replace(table_id, rules, 16'hEEEE, st, fc);
      if (st != ST_OUT_OF_MEMORY) begin
        tb_error($sformatf("%s: replacement ended %s, expected OUT_OF_MEMORY", what, st.name()));
        return;
      end
      if (acl.n_allocs - allocs_before < 2)
        tb_error($sformatf("%s: the first allocation failed; not partway", what));
      tb_info($sformatf(
              "%s: OUT_OF_MEMORY after %0d allocations", what, acl.n_allocs - allocs_before - 1));
      wait_for_quiet();
      env.read_free_words(fw_after);
      for (int p = POOL_CUT0; p < NUM_POOLS; p++)
        if (fw_after[p] != fw_before[p])
          tb_error($sformatf(
                   "%s: FREE_WORDS[%0d] %0d before, %0d after the failed replacement",
                   what,
                   p,
                   fw_before[p],
                   fw_after[p]
                   ));
    endtask

    virtual task run();
      ilx_rule_t live_rules[$];
      ilx_rule_t new_rules[$];
      acl_held_block_t filler[$];
      ilx_status_e st;
      ilx_cmd fc;
      int unsigned want[NUM_POOLS];
      int unsigned n_rules;
      n_rules = (TB_RULES_PER_BUCKET >= 8) ? 1024 : 512;
      make_rules(11, n_rules, live_rules);
      acl.replace(2, live_rules, 16'h0202, st, fc);
      if (st != ST_OK) tb_error($sformatf("loading the live table: %s", st.name()));
      acl_keys.aim(2, live_rules);
      make_rules(12, n_rules, new_rules);
      acl_keys.aim(3, new_rules);  // table 3 stays invalid: keys see bad_acl_table
      // Rule rows run out after the cut blocks and the first bucket blocks.
      fill_pool(ACL_POOL_RULE, 80, filler);
      attempt(2, new_rules, "rule rows exhausted");
      acl.free_blocks(filler);
      filler.delete();
      // A cut bank runs out partway through the child arrays.
      fill_pool(4, 24, filler);
      attempt(2, new_rules, "cut bank 4 exhausted");
      acl.free_blocks(filler);
      filler.delete();
      // With the memory back, the same replacement succeeds.
      acl.replace(2, new_rules, 16'h0303, st, fc);
      if (st != ST_OK) tb_error($sformatf("replacement after the frees: %s", st.name()));
      env.wait_cycles(1000);
      acl_free_prediction(want);
      expect_free_words_acl(want, "after the final replacement");
    endtask
  endclass

  acl_exhaust_test acl_exhaust_inst = new();
endpackage
