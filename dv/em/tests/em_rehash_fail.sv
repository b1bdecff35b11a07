// A rehash at a fill where the drain must fail: TABLE_FULL partway with entries moved,
// every key still found, the old matrix and SEED kept, rows equal to the model's.
package em_rehash_fail_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_rehash_fail_test extends em_test;
    function new();
      super.new("em_rehash_fail");
      required   = '{"rehash_table_full", "rehash_moved_count_gt_0"};
      max_cycles = 6_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      env.sink.stall_pct = 10;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 86 / 100, -1, -1, 4, 0);
      env.keys.gap_pct = 0;
      env.keys.present_pct = 80;
      c = env.host.rehash(0, 64'hDEAD_BEEF_0123_4567);
      if (c.exp.status != EM_ST_TABLE_FULL)
        tb_error($sformatf("model: drain at 86%% fill gives status %0d", c.exp.status));
      env.wait_done(c, 4_000_000);
      if (c.status() == EM_ST_TABLE_FULL) tb_cover("rehash_table_full");
      if (c.data() > 0) tb_cover("rehash_moved_count_gt_0");
      tb_metric("em_rehash_fail_moved", c.exp.data, "info");
      env.expect_seeds("after the failed rehash");
      env.lookup_all("after the failed rehash");
      env.wait_cycles(2000);
      env.drain();
      void'(env.compare_rows("after the failed rehash"));
    endtask
  endclass

  em_rehash_fail_test em_rehash_fail_inst = new();
endpackage
