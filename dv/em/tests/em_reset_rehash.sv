// Reset in mid-drain and around the seed load of a rehash, under traffic: after init the
// table is empty, the seeds are the reset seeds, and the block works again.
package em_reset_rehash_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_reset_rehash_test extends em_test;
    function new();
      super.new("em_reset_rehash");
      required   = '{
          "reset_mid_drain",
          "reset_near_seed_load",
          "reset_mid_seed_load",
          "reset_in_quiet_window",
          "reset_mid_flush",
          "empty_after_reset"
      };
      max_cycles = 3_000_000;
    endfunction

    task after_reset(string where);
      env.wait_init();
      env.keys.refresh();
      env.expect_seeds(where);
      env.expect_reg(REG_EPOCH, 32'h0, {where, ": EPOCH"});
      for (int k = 0; k < int'(EM_NUM_KINDS); k++)
        env.expect_reg(REG_ENTRIES0 + 12'(4 * k), 32'h0, $sformatf("%s: ENTRIES[%0d]", where, k));
      if (env.compare_rows(where) == 0) tb_cover("empty_after_reset");
    endtask

    virtual task run();
      em_cmd c;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 40;
      env.sink.stall_pct = 20;
      env.fill(EM_WAYS * TB_EM_ROWS / 2, -1, -1, 4, 0);
      env.wait_idle();
      env.keys.gap_pct = 0;
      c = env.host.rehash(0, 64'h1111_2222_3333_4444);
      env.wait_cycles(env.slot_ratio * 300);  // in mid-drain
      if (c.done) tb_error("rehash done before the reset meant to interrupt it");
      env.reset();
      tb_cover("reset_mid_drain");
      after_reset("after a reset in mid-drain");
      // An empty way: the drain scans every row, then loads the seed. With no keys offered
      // every cycle is an update slot: reset near the end of the scan.
      env.keys.enabled = 0;
      env.wait_cycles(50);
      for (int offset = -40; offset <= 40; offset += 40) begin
        c = env.host.rehash(2, 64'h5555_6666_7777_8888);
        env.wait_cycles(TB_EM_ROWS + 20 + offset);
        env.reset();
        tb_cover("reset_near_seed_load");
        after_reset($sformatf("after a reset near the seed load (offset %0d)", offset));
      end
      // The same rehash run to its end times the seed load from the ports: with nothing to
      // move the command ends with the expansion (42 cycles at 1K rows, 54 at 16K), the quiet
      // window (4) and the completion. Resets at 40, 25 and 8 cycles before that completion
      // fall in the load and in the quiet window.
      begin
        longint unsigned whole;
        int unsigned before_end[3] = '{40, 25, 8};
        c = env.host.rehash(2, 64'h5555_6666_7777_8888);
        env.wait_done(c, 100_000);
        whole = c.duration();
        tb_metric("em_rehash_empty_way_cycles", whole, "info");
        env.reset();
        after_reset("after the timed rehash");
        foreach (before_end[i]) begin
          c = env.host.rehash(2, 64'h5555_6666_7777_8888);
          while (!c.sent && !tb_stop_request) env.wait_cycles(1);
          env.wait_cycles(int'(whole) - before_end[i]);
          if (c.done) tb_error($sformatf("rehash done %0d cycles early", before_end[i]));
          else tb_cover(before_end[i] > 10 ? "reset_mid_seed_load" : "reset_in_quiet_window");
          env.reset();
          after_reset($sformatf("after a reset %0d cycles before the rehash's end", before_end[i]));
        end
      end
      // Reset in mid-flush, filter active: after init a key of that table hits once inserted.
      env.keys.enabled = 1;
      env.fill(300, EM_KIND_IPV4, 6, 4, 0);
      env.wait_idle();
      c = env.host.flush(EM_KIND_IPV4, 6);
      // STATUS.filter shows the flush in progress; reset a few slots after it rises.
      begin
        logic [31:0] st = '0;
        while (!c.done && st[2] !== 1'b1 && !tb_stop_request) env.apb.rd(REG_STATUS, st);
        env.wait_cycles(env.slot_ratio * 4);
        if (c.done || st[2] !== 1'b1) tb_error("flush done before the reset meant to interrupt it");
        else tb_cover("reset_mid_flush");
      end
      env.reset();
      after_reset("after a reset in mid-flush");
      env.fill(100, EM_KIND_IPV4, 6, 4, 0);
      env.wait_idle();
      env.lookup_all("keys of the flushed table after the reset");
      env.fill(300, -1, -1, 4, 0);
      c = env.host.rehash(2, 64'h5555_6666_7777_8888);
      env.wait_done(c, 1_000_000);
      env.expect_seeds("after a full rehash");
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_reset_rehash_test em_reset_rehash_inst = new();
endpackage
