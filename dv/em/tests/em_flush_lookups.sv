// Flush of one table while its keys and another table's are looked up every cycle: forced
// misses from the flush's epoch, the epoch advances once, the count, the other table
// untouched; acceptance during the flush.
package em_flush_lookups_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_flush_lookups_test extends em_test;
    function new();
      super.new("em_flush_lookups");
      required   = '{"epoch_once", "flush_count", "filter_forced_miss"};
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      em_cmd  c;
      epoch_t epoch_before;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.fill(800, EM_KIND_IPV4, 1, 4, 0);
      env.fill(1600, EM_KIND_IPV4, 2, 4, 0);
      env.fill(2000, EM_KIND_LABEL, 1, 4, 0);
      env.keys.gap_pct = 0;
      env.keys.present_pct = 90;
      env.wait_idle();
      env.wait_cycles(200);
      env.reset_accept_window();
      epoch_before = env.model.epoch;
      c = env.host.flush(EM_KIND_IPV4, 1);
      env.wait_done(c, 2_000_000);
      if (c.epoch() == epoch_before + 1 && c.cpl[CPL_CHANGED_BIT]) tb_cover("epoch_once");
      if (c.data() [16:0] != 0) tb_cover("flush_count");
      env.expect_reg(REG_EPOCH, 32'(epoch_before + 1), "EPOCH after the flush");
      env.metric_accept("em_accept_per_64_flush");
      tb_metric("em_flush_cycles", c.duration(), "info");
      env.keys.refresh();
      // Flush of a table that holds nothing still advances the epoch.
      c = env.host.flush(EM_KIND_IPV6, 9);
      env.wait_done(c, 2_000_000);
      env.drain();
      void'(env.compare_rows("after the flushes"));
    endtask
  endclass

  em_flush_lookups_test em_flush_lookups_inst = new();
endpackage
