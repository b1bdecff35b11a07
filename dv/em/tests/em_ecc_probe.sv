// Double-bit error in a candidate of an insert probe and of a delete probe: ECC_ERROR,
// nothing written; a present key with an uncorrectable other candidate still replaces;
// EM_CLEAR_ROW returns state 2, the key re-inserts.
package em_ecc_probe_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_probe_test extends em_test;
    function new();
      super.new("em_ecc_probe");
      required = '{
          "probe_uncorr_insert",
          "probe_uncorr_delete",
          "probe_uncorr_found_readable",
          "clear_row_uncorr",
          "reinsert_ok"
      };
      max_cycles = 1_500_000;
    endfunction

    virtual task run();
      em_cmd c;
      ilx_em_hkey_t key_k, key_x, keys[$];
      int rows[EM_WAYS], way_x, row_x, other;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 30;
      env.sink.stall_pct = 10;
      env.fill(2000, -1, -1, 4, 0);
      env.wait_idle();
      // An absent key whose way-2 candidate holds another key (re-inserted by the repair).
      do begin
        key_k = em_key_source::random_hkey();
        env.model.rows_of(key_k, rows);
      end while (env.model.present_now(
          key_k
      ) || !env.model.img[2][rows[2]].valid);
      env.flips.double_flip(2, rows[2]);
      env.keys.targets = '{key_k};
      env.wait_cycles(10);
      env.insert(key_k, 20'h77, 12'h7, c);
      if (c.status() == EM_ST_ECC_ERROR) tb_cover("probe_uncorr_insert");
      env.delete_key(key_k, c);
      if (c.status() == EM_ST_ECC_ERROR) tb_cover("probe_uncorr_delete");
      // A present key, readable, with another candidate uncorrectable.
      env.model.current_keys(keys);
      foreach (keys[i]) begin
        key_x = keys[i];
        void'(env.model.find_key(key_x, way_x, row_x));
        env.model.rows_of(key_x, rows);
        other = (way_x + 2) % EM_WAYS;
        if (env.model.flips[other][rows[other]] == '0 && env.model.flips[way_x][row_x] == '0) break;
      end
      env.flips.double_flip(other, rows[other]);
      env.wait_cycles(10);
      env.insert(key_x, 20'hABCDE, 12'h9, c);
      if (c.status() == EM_ST_REPLACED) tb_cover("probe_uncorr_found_readable");
      void'(env.compare_rows("after the probes"));
      // Repair both rows, then the insert goes through.
      env.model.rows_of(key_k, rows);
      env.repair_row(2, rows[2]);
      env.model.rows_of(key_x, rows);
      env.repair_row(other, rows[other]);
      env.insert(key_k, 20'h77, 12'h7, c);
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("after the repair"));
    endtask
  endclass

  em_ecc_probe_test em_ecc_probe_inst = new();
endpackage
