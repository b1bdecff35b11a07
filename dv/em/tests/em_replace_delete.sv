// Replace (new and same payload) and delete of a key that an insert's path has moved, and
// a delete of an absent key, under lookups of those keys.
package em_replace_delete_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_replace_delete_test extends em_test;
    function new();
      super.new("em_replace_delete");
      required   = '{"moved_key", "replaced_same", "replaced_new", "delete_moved", "not_found"};
      max_cycles = 2_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      ilx_em_hkey_t k, moved;
      em_node_t path[$], nodes[$];
      ilx_em_hkey_t  keys[$];
      ilx_em_entry_t e;
      env.sink.stall_pct = 15;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 85 / 100, -1, -1, 4, 0);
      env.keys.gap_pct = 0;
      if (!env.find_mover(1, 3, 5000, k, path, nodes)) begin
        tb_error("no insert with a move found at 85% fill");
        return;
      end
      env.path_keys(path, k, keys);
      moved = keys[1];  // the entry carried into the path's empty row
      env.keys.targets = keys;
      env.keys.target_pct = 80;
      env.insert(k, 20'h1234, 12'h56, c);
      if (c.status() == EM_ST_OK && c.data() [23:20] != 0) tb_cover("moved_key");
      env.wait_cycles(100);
      e = env.model.img[path[0].way][path[0].row];
      // Same payload: REPLACED, no change.
      env.insert(moved, e.next_hop, e.data, c);
      if (c.status() == EM_ST_REPLACED && !c.cpl[CPL_CHANGED_BIT]) tb_cover("replaced_same");
      env.wait_cycles(100);
      env.insert(moved, e.next_hop ^ 20'h5, e.data ^ 12'h3, c);
      if (c.status() == EM_ST_REPLACED && c.cpl[CPL_CHANGED_BIT]) tb_cover("replaced_new");
      env.wait_cycles(100);
      env.delete_key(moved, c);
      if (c.status() == EM_ST_OK) tb_cover("delete_moved");
      env.wait_cycles(100);
      env.delete_key(moved, c);
      if (c.status() == EM_ST_NOT_FOUND) tb_cover("not_found");
      env.delete_key(em_key_source::random_hkey(), c);
      env.wait_cycles(100);
      env.drain();
      void'(env.compare_rows("after replace and delete"));
    endtask
  endclass

  em_replace_delete_test em_replace_delete_inst = new();
endpackage
