// Bit flips in candidate rows of lookups: a double-bit error in the only row of a key (ecc
// miss), in another candidate of a present key (hit), in a candidate of an absent key (ecc
// miss), a single-bit error (corrected hit); the ECC logs, counters, filter and irq; then
// repair with EM_CLEAR_ROW and re-insert.
package em_ecc_lookup_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_lookup_test extends em_test;
    function new();
      super.new("em_ecc_lookup");
      required = '{
          "lookup_uncorr_miss",
          "lookup_uncorr_hit",
          "lookup_corr",
          "log_filter_hit",
          "clear_row_uncorr"
      };
      max_cycles = 1_000_000;
    endfunction

    // Pops every record of a log; each must name one of the flipped rows.
    task check_log(bit uncorr, ref int flipped[$], output int unsigned records);
      logic [31:0] st, head0, head1;
      logic [11:0] base = uncorr ? REG_ECC_UE_STATUS : REG_ECC_CE_STATUS;
      records = 0;
      env.apb.rd(base, st);
      for (int i = 0; i < int'(st[4:0]); i++) begin
        int key;
        bit known = 0;
        env.apb.rd(base + 12'h4, head0);
        env.apb.rd(base + 12'h8, head1);
        key = int'(head0[29:24]) * TB_EM_ROWS + int'(head1[16:0]);
        foreach (flipped[j]) if (flipped[j] == key) known = 1;
        if (head0[31] !== 1'b1 || head0[30] !== uncorr || !known || head0[29:24] >= EM_WAYS)
          tb_error($sformatf(
                   "%s log record: HEAD0 %08h HEAD1 %08h names no flipped row",
                   uncorr ? "uncorrectable" : "corrected",
                   head0,
                   head1
                   ));
        env.apb.wr(base + 12'h10, 32'h1);  // pop
        records++;
      end
    endtask

    virtual task run();
      em_cmd c;
      ilx_em_hkey_t keys[$], key_a, key_b, key_c, key_e;
      int way_a, row_a, way_c, row_c, way_e, row_e, rows[EM_WAYS], alt_way;
      int uncorr_rows[$], corr_rows[$];
      int unsigned records;
      logic [31:0] value;
      env.keys.enabled = 1;
      env.keys.gap_pct = 30;
      env.fill(600, -1, -1, 4, 0);
      env.wait_idle();
      env.apb.wr(REG_IRQ_ENABLE, 32'h7);
      env.model.current_keys(keys);
      key_a = keys[0];
      key_c = keys[1];
      key_e = keys[2];
      void'(env.model.find_key(key_a, way_a, row_a));
      void'(env.model.find_key(key_c, way_c, row_c));
      void'(env.model.find_key(key_e, way_e, row_e));
      do key_b = em_key_source::random_hkey(); while (env.model.present_now(key_b));
      // A: its row uncorrectable.
      env.flips.double_flip(way_a, row_a);
      uncorr_rows.push_back(way_a * TB_EM_ROWS + row_a);
      // C: another candidate uncorrectable.
      env.model.rows_of(key_c, rows);
      alt_way = (way_c + 1) % EM_WAYS;
      if (env.model.flips[alt_way][rows[alt_way]] == '0) begin
        env.flips.double_flip(alt_way, rows[alt_way]);
        uncorr_rows.push_back(alt_way * TB_EM_ROWS + rows[alt_way]);
      end
      // B: absent, a candidate uncorrectable.
      env.model.rows_of(key_b, rows);
      if (env.model.flips[3][rows[3]] == '0) begin
        env.flips.double_flip(3, rows[3]);
        uncorr_rows.push_back(3 * TB_EM_ROWS + rows[3]);
      end
      // E: a single-bit error, corrected.
      if (env.model.flips[way_e][row_e] == '0) begin
        env.flips.flip(way_e, row_e, 60);
        corr_rows.push_back(way_e * TB_EM_ROWS + row_e);
      end
      env.keys.targets = '{key_a, key_b, key_c, key_e};
      env.keys.target_pct = 80;
      env.keys.gap_pct = 0;
      env.wait_cycles(2000);
      env.apb.rd(REG_ECC_UNCORR_COUNT, value);
      if (value == 0) tb_error("ECC_UNCORR_COUNT is 0 after lookups of uncorrectable rows");
      env.apb.rd(REG_ECC_CORR_COUNT, value);
      if (value == 0 && corr_rows.size() != 0)
        tb_error("ECC_CORR_COUNT is 0 after lookups of a corrected row");
      env.expect_reg(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS (log not empty, uncorrectable seen)",
                     32'h3);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with IRQ_STATUS[1:0] set and enabled");
      check_log(1, uncorr_rows, records);
      if (records == 0) tb_error("no uncorrectable log record");
      if (records <= uncorr_rows.size()) tb_cover("log_filter_hit");
      else
        tb_error(
            $sformatf(
            "%0d uncorrectable records for %0d rows read by every key", records, uncorr_rows.size()
            ));
      check_log(0, corr_rows, records);
      if (records != 0) tb_cover("lookup_corr");
      env.apb.wr(REG_ECC_FILTER_CLEAR, 32'h3);
      env.apb.wr(REG_IRQ_STATUS, 32'h7);
      // Repair: clear each uncorrectable row, re-insert the key it held.
      foreach (uncorr_rows[i])
        env.repair_row(uncorr_rows[i] / TB_EM_ROWS, uncorr_rows[i] % TB_EM_ROWS);
      env.wait_cycles(1000);
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("after the repair"));
    endtask
  endclass

  em_ecc_lookup_test em_ecc_lookup_inst = new();
endpackage
