// Reference model on its own (no design): placement invariants over inserts with moves,
// deletes, drains and flushes, and the fill at the first TABLE_FULL against the
// microarchitecture's search budget figures.
package em_model_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_model_test extends em_test;
    function new();
      super.new("em_model");
      needs_dut = 0;
    endfunction

    virtual task run();
      em_ref_model m = new(TB_EM_ROWS, TB_EM_SEARCH);
      em_cpl_exp_t c;
      int unsigned capacity = EM_WAYS * TB_EM_ROWS;
      int unsigned n = 0, moves_hist[8], first_full = 0;
      ilx_em_hkey_t keys[$];
      // Random keys until the first TABLE_FULL.
      while (first_full == 0 && n < capacity) begin
        ilx_em_hkey_t k = em_key_source::random_hkey();
        if (m.present_now(k)) continue;  // labels repeat at 16K
        c = m.insert(16'(n), k.kind, k.table_id, k.value, 20'(n), 12'(n));
        if (c.status == EM_ST_TABLE_FULL) first_full = m.set_size();
        else if (c.status == EM_ST_OK) begin
          moves_hist[c.data[23:20]]++;
          keys.push_back(k);
        end else tb_error($sformatf("insert status %0d", c.status));
        n++;
        if (n % 1000 == 0) m.self_check($sformatf("after %0d inserts", n));
      end
      m.self_check("at the first TABLE_FULL");
      tb_metric("model_first_full_fill_pct", 100.0 * first_full / capacity, "info");
      foreach (moves_hist[d])
        tb_metric($sformatf("model_inserts_moves_%0d", d), moves_hist[d], "info");
      // Down to 67.5% fill, then drain every way in turn: all OK (microarchitecture, Search
      // budget).
      keys.shuffle();
      while (m.set_size() > capacity * 675 / 1000) begin
        ilx_em_hkey_t k = keys.pop_back();
        c = m.delete_key(0, k.kind, k.table_id, k.value);
        if (c.status != EM_ST_OK) tb_error($sformatf("delete status %0d", c.status));
      end
      m.self_check("at 67.5%");
      for (int w = 0; w < EM_WAYS; w++) begin
        c = m.rehash(0, w, tb_rand64() | 64'h1);
        tb_metric($sformatf("model_rehash_way%0d_moved", w), c.data, "info");
        if (c.status != EM_ST_OK)
          tb_error($sformatf("drain of way %0d at 67.5%%: status %0d", w, c.status));
        if (m.valid_rows(w) != 0 && c.status == EM_ST_OK) tb_error("way not empty after its drain");
        m.self_check($sformatf("after the drain of way %0d", w));
      end
      // Flush of one table.
      c = m.flush(0, EM_KIND_IPV4, 12'd3);
      m.self_check("after a flush");
      foreach (keys[i])
        if (keys[i].kind == EM_KIND_IPV4 && keys[i].table_id == 3 && m.present_now(keys[i]))
          tb_error("flushed key still present");
      tb_metric("model_flush_cleared", c.data[16:0], "info");
    endtask
  endclass

  em_model_test em_model_inst = new();
endpackage
