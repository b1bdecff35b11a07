// Flush over an uncorrectable row: skipped and counted, ECC_ERROR after the scan, the
// filter drops; the key of that row reads ecc until the row is cleared.
package em_ecc_flush_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_flush_test extends em_test;
    function new();
      super.new("em_ecc_flush");
      required   = '{"flush_uncorr_skip", "clear_row_uncorr"};
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      ilx_em_hkey_t keys[$], victim;
      int way, row;
      logic [31:0] st;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.fill(500, EM_KIND_IPV4, 1, 4, 0);
      env.fill(1000, EM_KIND_IPV6, 1, 4, 0);
      env.wait_idle();
      env.model.current_keys(keys);
      foreach (keys[i])
        if (keys[i].kind == EM_KIND_IPV4) begin
          victim = keys[i];
          break;
        end
      void'(env.model.find_key(victim, way, row));
      env.flips.double_flip(way, row);
      env.keys.targets = '{victim};
      env.keys.target_pct = 30;
      env.wait_cycles(10);
      c = env.host.flush(EM_KIND_IPV4, 1);
      env.wait_done(c, 2_000_000);
      if (c.status() == EM_ST_ECC_ERROR && c.data() [31:17] == 1) tb_cover("flush_uncorr_skip");
      env.apb.rd(REG_STATUS, st);
      if (st[2] !== 1'b0) tb_error("STATUS flush filter still active after the flush completed");
      env.wait_cycles(500);
      env.keys.refresh();
      env.expect_reg(REG_ENTRIES0, 32'(env.model.entries[0]), "ENTRIES[0] after the flush");
      env.repair_row(way, row);
      env.wait_cycles(300);
      env.expect_reg(REG_ENTRIES0, 32'(env.model.entries[0]), "ENTRIES[0] after the row clear");
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_ecc_flush_test em_ecc_flush_inst = new();
endpackage
