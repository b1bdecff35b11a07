// Double-bit error in the draining way: the rehash stops ECC_ERROR with the moved count and
// the way keeps its old matrix; an uncorrectable row in another way, read by a search of the
// next drain, is skipped as the model says; repair, then the rehash again: OK.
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

    // A row that the next drain of `way` reads in a search, such that with the row
    // uncorrectable the model's drain skips it and still completes OK (tried on copies of
    // the model, among the first 30 rows its searches read).
    function bit search_row(int way, logic [63:0] seed, output int row_way, output int row);
      em_ref_model trial = new env.model;
      int rows_read[$];
      void'(trial.rehash(16'h0, way, seed));
      rows_read = trial.drain_search_reads;
      foreach (rows_read[i]) begin
        em_ref_model damaged;
        em_cpl_exp_t e;
        if (i >= 30) break;
        damaged = new env.model;
        row_way = rows_read[i] / int'(TB_EM_ROWS);
        row = rows_read[i] % int'(TB_EM_ROWS);
        damaged.apply_flip(row_way, row, 40);  // the bits of em_flip_agent::double_flip
        damaged.apply_flip(row_way, row, 41);
        damaged.drain_search_skips = 0;
        e = damaged.rehash(16'h0, way, seed);
        if (e.status == EM_ST_OK && damaged.drain_search_skips > 0) return 1;
      end
      return 0;
    endfunction

    virtual task run();
      em_cmd c;
      int bad_row = -1, other_way = -1, other_row = -1, valid_seen = 0, skips;
      logic [63:0] seed = 64'h0F0F_1234_5678_9ABC;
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
      c = env.host.rehash(1, seed);
      env.wait_done(c, 3_000_000);
      if (c.status() == EM_ST_ECC_ERROR) tb_cover("drain_uncorr");
      env.expect_seeds("after the drain stopped");
      env.lookup_all("after the drain stopped");
      env.repair_row(1, bad_row);
      // An uncorrectable row in another way for the next drain's searches to meet.
      if (!search_row(1, seed, other_way, other_row)) begin
        tb_error("no row that a search of the drain of way 1 reads and can skip");
        other_way = -1;
      end else env.flips.double_flip(other_way, other_row);
      env.wait_cycles(10);
      skips = env.model.drain_search_skips;
      c = env.host.rehash(1, seed);
      env.wait_done(c, 3_000_000);
      if (c.status() == EM_ST_OK) tb_cover("rehash_after_repair_ok");
      if (c.status() == c.exp.status && env.model.drain_search_skips > skips)
        tb_cover("drain_search_skip");
      env.expect_seeds("after the second rehash");
      if (other_way >= 0) env.repair_row(other_way, other_row);
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_ecc_drain_test em_ecc_drain_inst = new();
endpackage
