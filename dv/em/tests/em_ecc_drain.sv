// Double-bit error in the draining way: the rehash stops ECC_ERROR with the moved count and
// the way keeps its old matrix; an uncorrectable row in another way is skipped by the
// drain's searches as the model says; repair, then the rehash again: OK.
package em_ecc_drain_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_drain_test extends em_test;
    function new();
      super.new("em_ecc_drain");
      required   = '{"drain_uncorr", "rehash_after_repair_ok"};
      max_cycles = 4_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      int bad_row = -1, other_row = -1, valid_seen = 0;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 40;
      env.sink.stall_pct = 10;
      env.fill(EM_WAYS * TB_EM_ROWS / 2, -1, -1, 4, 0);
      env.wait_idle();
      // The 100th valid row of way 1.
      for (int r = 0; r < int'(TB_EM_ROWS) && bad_row < 0; r++)
        if (env.model.img[1][r].valid && ++valid_seen == 100) bad_row = r;
      env.flips.double_flip(1, bad_row);
      env.wait_cycles(10);
      c = env.host.rehash(1, 64'h0F0F_1234_5678_9ABC);
      env.wait_done(c, 3_000_000);
      if (c.status() == EM_ST_ECC_ERROR) tb_cover("drain_uncorr");
      env.expect_seeds("after the drain stopped");
      env.lookup_all("after the drain stopped");
      // An uncorrectable valid row in way 2 for the next drain's searches to meet.
      for (int r = 0; r < int'(TB_EM_ROWS) && other_row < 0; r++)
        if (env.model.img[2][r].valid) other_row = r;
      env.repair_row(1, bad_row);
      env.flips.double_flip(2, other_row);
      env.wait_cycles(10);
      c = env.host.rehash(1, 64'h0F0F_1234_5678_9ABC);
      env.wait_done(c, 3_000_000);
      if (c.status() == EM_ST_OK) tb_cover("rehash_after_repair_ok");
      env.expect_seeds("after the second rehash");
      env.repair_row(2, other_row);
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_ecc_drain_test em_ecc_drain_inst = new();
endpackage
