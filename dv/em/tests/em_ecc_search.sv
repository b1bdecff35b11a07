// Double-bit error in a row that an insert's search reads: skipped (not expanded, not
// empty), and the insert finds another path or ends TABLE_FULL as the model says; repair.
package em_ecc_search_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_search_test extends em_test;
    function new();
      super.new("em_ecc_search");
      required   = '{"search_row_skipped", "clear_row_uncorr"};
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      int unsigned cases = 0;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 90 / 100, -1, -1, 4, 0);
      env.wait_idle();
      for (int attempt = 0; attempt < 6; attempt++) begin
        ilx_em_hkey_t k;
        em_node_t path[$], nodes[$];
        int rows[EM_WAYS];
        int pick = -1;
        if (!env.find_mover(1, 4, 3000, k, path, nodes)) break;
        env.model.rows_of(k, rows);
        // A row the search reads (depth 2 or more, before the empty node), not a candidate
        // of k.
        foreach (nodes[i]) begin
          bit probe_row = 0;
          if (nodes[i] == path[0]) break;
          if (nodes[i].depth < 2) continue;
          foreach (rows[w]) if (nodes[i].way == w && nodes[i].row == rows[w]) probe_row = 1;
          if (!probe_row && env.model.img[nodes[i].way][nodes[i].row].valid) begin
            pick = i;
            break;
          end
        end
        if (pick < 0) continue;
        env.flips.double_flip(nodes[pick].way, nodes[pick].row);
        env.wait_cycles(10);
        env.insert(k, 20'(attempt + 1), 12'h3, c);
        tb_cover("search_row_skipped");
        if (c.exp.status == EM_ST_TABLE_FULL) tb_cover("search_skip_table_full");
        env.repair_row(nodes[pick].way, nodes[pick].row);
        cases++;
      end
      if (cases == 0) tb_error("no search case built");
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("after the search cases"));
    endtask
  endclass

  em_ecc_search_test em_ecc_search_inst = new();
endpackage
