// EM_REHASH of every way in turn at 67.5% fill under saturating keys and random output
// stalls: all OK, no lookup wrong or missing, SEED reads back; rehash time reported.
package em_rehash_each_way_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_rehash_each_way_test extends em_test;
    function new(string name = "em_rehash_each_way");
      super.new(name);
      required = '{
          "rehash_ok_way0",
          "rehash_ok_way1",
          "rehash_ok_way2",
          "rehash_ok_way3",
          "rehash_ok_way4"
      };
      max_cycles = 8_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      env.sink.stall_pct = 10;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 675 / 1000, -1, -1, 4, 0);
      env.keys.gap_pct = 0;
      env.keys.present_pct = 70;
      env.sink.stall_pct = 20;
      for (int w = 0; w < EM_WAYS; w++) begin
        logic [63:0] seed = tb_rand64() | 64'h1;
        int unsigned held = env.model.valid_rows(w);
        c = env.host.rehash(w, seed);
        env.wait_done(c, 4_000_000);
        if (c.status() == EM_ST_OK) tb_cover($sformatf("rehash_ok_way%0d", w));
        if (env.model.drain_deep_moves > 0) tb_cover("drain_move_depth_ge_2");
        tb_metric($sformatf("em_rehash_way%0d_cycles", w), c.duration(), "info");
        tb_metric($sformatf("em_rehash_way%0d_moved", w), held, "info");
        env.expect_seeds($sformatf("after the rehash of way %0d", w));
        env.keys.refresh();
      end
      env.drain();
      void'(env.compare_rows("after five rehashes"));
    endtask
  endclass

  em_rehash_each_way_test em_rehash_each_way_inst = new();
endpackage
