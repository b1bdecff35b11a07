// Inserts whose displacement paths move keys that are looked up every cycle: the table is
// filled to 90%, then inserts that need 1 to 4 moves run with their path keys (the moved
// entries and the new key) offered in turn as the saturating key stream, so each moved key
// is looked up while it sits in two rows; placement equals the model's. Last,
// a path through the way of its empty end, when random keys give one.
package em_insert_moves_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_insert_moves_test extends em_test;
    function new();
      super.new("em_insert_moves");
      required = '{
          "move_depth_1",
          "move_depth_2",
          "move_depth_3",
          "placement_equal_90",
          "placement_equal",
          "lookup_during_move"
      };
      max_cycles = 3_000_000;
    endfunction

    // Lookups of each moved entry observed between the write of its copy and the overwrite
    // of its old row (2 cycles of margin each side for the tap's edge).
    function int unsigned two_row_lookups(ref em_node_t path[$], ref ilx_em_hkey_t keys[$]);
      int unsigned n = 0;
      for (int i = 1; i < path.size(); i++) begin
        longint unsigned t_copy = 0, t_over = 0;
        foreach (ram_mon.accesses[j]) begin
          em_access_t a = ram_mon.accesses[j];
          if (a.write && t_copy == 0 && a.way == path[i-1].way && a.row == path[i-1].row)
            t_copy = a.cycle;
        end
        foreach (ram_mon.accesses[j]) begin
          em_access_t a = ram_mon.accesses[j];
          if (a.write && t_copy != 0 && t_over == 0 && a.cycle >= t_copy && a.way == path[i].way &&
              a.row == path[i].row)
            t_over = a.cycle;
        end
        if (t_copy == 0 || t_over == 0) begin
          tb_error($sformatf("move %0d of the path: copy or overwrite not seen at the macros", i));
          continue;
        end
        // The interface: a moved entry is written to its new row before its old row is
        // overwritten.
        if (t_over == t_copy)
          tb_error($sformatf("move %0d of the path: old row overwritten at the edge of its copy", i));
        foreach (env.sb.obs_log[j])
        if (env.sb.obs_log[j].hkey == keys[i] && env.sb.obs_log[j].cycle > t_copy + 2 &&
            env.sb.obs_log[j].cycle + 2 < t_over)
          n++;
      end
      return n;
    endfunction

    // Insert k along its model path with the path keys as the key stream; true if OK.
    task insert_along(ilx_em_hkey_t k, ref em_node_t path[$], output em_cmd c);
      ilx_em_hkey_t keys[$];
      env.path_keys(path, k, keys);
      env.keys.targets = keys;
      env.wait_cycles(20);
      c = env.host.insert(k.kind, k.table_id, k.value, 20'(tb_rand(1, 20'hFFFFF)),
                          12'(tb_rand(0, 12'hFFF)));
      // The entries the path moves (keys[0] is the new key).
      env.sb.move_keys.delete();
      for (int i = 1; i < keys.size(); i++)
        env.sb.move_keys[em_ref_model::key_str(keys[i])] = 1;
      env.sb.move_cmd = c;
      env.wait_done(c);
      env.wait_cycles(40);
    endtask

    // Whether a path enters the way of its empty end again (at another row).
    static function bit own_way(ref em_node_t path[$]);
      foreach (path[i]) if (i > 0 && path[i].way == path[0].way) return 1;
      return 0;
    endfunction

    virtual task run();
      em_cmd c;
      int unsigned capacity = EM_WAYS * TB_EM_ROWS;
      int unsigned per_depth[8];
      env.sink.stall_pct = 10;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 40;  // free cycles make the fill quick
      env.fill(capacity * 90 / 100, -1, -1, 4, 0);
      if (env.compare_rows("at 90% fill") == 0) tb_cover("placement_equal_90");
      env.keys.gap_pct = 0;
      env.sink.stall_pct = 0;
      env.keys.target_pct = 90;
      for (int want = 4; want >= 1; want--) begin
        int unsigned done = 0;
        for (int attempt = 0; attempt < 8 && done < 3; attempt++) begin
          ilx_em_hkey_t k;
          em_node_t path[$], nodes[$];
          ilx_em_hkey_t keys[$];
          if (!env.find_mover(want, want, want >= 3 ? 20000 : 3000, k, path, nodes)) break;
          env.path_keys(path, k, keys);
          env.keys.targets = keys;
          env.keys.targets_in_turn = 1;
          ram_mon.watched.delete();
          foreach (path[i]) ram_mon.watched[path[i].way * TB_EM_ROWS + path[i].row] = 1;
          env.sb.watch_keys.delete();
          foreach (keys[i]) env.sb.watch_keys[em_hkey_bits_t'(keys[i])] = 1;
          env.wait_cycles(20);
          ram_mon.accesses.delete();
          env.sb.obs_log.delete();
          env.insert(k, 20'(tb_rand(1, 20'hFFFFF)), 12'(tb_rand(0, 12'hFFF)), c);
          env.wait_cycles(40);
          if (c.status() == EM_ST_OK && c.data() [23:20] != 0) begin
            int unsigned seen = two_row_lookups(path, keys);
            if (seen != 0) tb_cover("lookup_during_move");
          end
          ram_mon.watched.delete();
          env.sb.watch_keys.delete();
          if (c.status() == EM_ST_OK) begin
            per_depth[c.data() [23:20]]++;
            if (own_way(path)) tb_cover("path_through_own_way");
          end
          done++;
        end
      end
      // A path of 2 or 3 moves through the way of its empty end, if random keys give one.
      for (int attempt = 0; attempt < 40 && !tb_cover_hits.exists("path_through_own_way");
           attempt++) begin
        ilx_em_hkey_t k;
        em_node_t path[$], nodes[$];
        if (!env.find_mover(2, 3, 3000, k, path, nodes)) break;
        if (!own_way(path)) continue;
        insert_along(k, path, c);
        if (c.status() == EM_ST_OK) begin
          per_depth[c.data() [23:20]]++;
          tb_cover("path_through_own_way");
        end
      end
      env.keys.targets.delete();
      env.keys.targets_in_turn = 0;
      env.sb.move_cmd = null;
      env.keys.target_pct = 30;
      env.keys.refresh();
      env.drain();
      if (env.compare_rows("after the directed inserts") == 0) tb_cover("placement_equal");
      foreach (per_depth[d])
        if (d > 0) tb_metric($sformatf("em_insert_moves_depth_%0d", d), per_depth[d], "info");
    endtask
  endclass

  em_insert_moves_test em_insert_moves_inst = new();
endpackage
