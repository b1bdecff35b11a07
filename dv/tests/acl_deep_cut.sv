// ACL tree that needs cuts at all six levels: 40 IPv6 rules, rule i matching destinations
// that start with i ones and then a zero, separable only by cutting destination bits 0..35
// (level-5 cuts name their bucket as child_base | {bits_a, bits_b}). Keys are biased to long
// runs of ones and checked against the linear priority scan; the table is then replaced by
// the complement set (i zeros, then a one) and back, freeing the level-5 bucket blocks.
package acl_deep_cut_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  class acl_deep_cut_test extends ilx_deep_acl_test;
    localparam int unsigned TABLE_ID = 11;

    function new(string name);
      super.new(name, TABLE_ID);
      max_cycles = 2_000_000;
    endfunction

    // The set needs the sixth cut level: check the compiler's tree before it is loaded.
    function void expect_deep(ref ilx_rule_t rules[$], string what);
      ilx_acl_compiler comp;
      comp = new(acl.rules_per_bucket, TB_CUT_DEPTH, TB_RULE_ROWS);
      comp.allow_deep = 0;
      if (comp.compile(rules, '0)) tb_error($sformatf("%s: loadable with five cut levels", what));
      comp.allow_deep = 1;
      if (!comp.compile(rules, '0)) begin
        tb_error($sformatf("%s: does not compile in six levels: %s", what, comp.error));
        return;
      end
      if (comp.deepest_cut() != LAST_CUT_LEVEL)
        tb_error($sformatf("%s: deepest cut at level %0d, expected 5", what, comp.deepest_cut()));
      tb_info($sformatf(
              "%s: cut rows per level %p, %0d level-5 cuts, %0d bucket rows",
              what,
              comp.rows_used,
              comp.deep_cuts.size(),
              comp.bucket_rows()
              ));
    endfunction

    task load(bit ones, int unsigned round);
      ilx_rule_t rules[$];
      ilx_status_e st;
      ilx_cmd fc;
      int unsigned want[NUM_POOLS];
      string what;
      what = $sformatf("round %0d (runs of %0d)", round, ones);
      make_chain(ones, rules);
      expect_deep(rules, what);
      acl.replace(TABLE_ID, rules, 16'(16'h0DE0 + round), st, fc);
      if (st != ST_OK) begin
        tb_error($sformatf("%s: replacement ended %s", what, st.name()));
        return;
      end
      deep_keys.ones = ones;  // keys meet the new set once it is live
      env.wait_cycles(12000);
      acl_free_prediction(want);
      expect_free_words_acl(want, what);
    endtask

    virtual task run();
      ilx_cmd c;
      longint unsigned hits0;
      env.keys.gen.vrfs = '{0, 1};
      env.insert(0, 1, 0, '0, 20'h600, c);
      env.insert(0, 1, 16, 64'hFFFF_0000_0000_0000, 20'h601, c);
      env.insert(0, 1, 40, 64'hFFFF_FFFF_FF00_0000, 20'h602, c);
      env.insert(1, 1, 8, 64'h0000_0000_0000_0000, 20'h603, c);
      env.insert(0, 0, 8, 64'hFF00_0000_0000_0000, 20'h604, c);
      load(1, 0);
      load(0, 1);
      load(1, 2);
      tb_metric("acl_deep_keys", deep_keys.n_deep, "info");
      tb_metric("acl_deep_checked", acl_check.n_checked, "info");
      tb_metric("acl_deep_hits", acl_check.n_hits, "info");
      if (acl_check.n_hits < 5000) tb_error("too few ACL hits checked");
      if (deep_keys.n_deep < 5000) tb_error("too few keys through the level-5 cuts");
    endtask
  endclass

  acl_deep_cut_test acl_deep_cut_inst = new("acl_deep_cut");
  acl_deep_cut_test acl_deep_cut_rpb4_inst = new("acl_deep_cut_rpb4");
endpackage
