// Key sets built to share candidate rows, under saturating lookups of the keys involved:
// displacement chains of 1 to 3 moves (the insert reports exactly that many), a closed
// cluster whose sixth key finds every candidate full (TABLE_FULL after EM_SEARCH reads),
// and a drain that must stop at the cluster's member in the draining way.
package em_collide_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;
  import ilx_em_keyset_pkg::*;

  class em_collide_test extends em_test;
    em_collider collider;

    function new(string name = "em_collide");
      super.new(name);
      max_cycles = 3_000_000;
    endfunction

    // Bits of a completion's data field.
    static function int unsigned cpl_data(em_cmd c, int unsigned lsb, int unsigned width);
      logic [31:0] data;
      data = c.data();
      return int'((data >> lsb) & ((32'd1 << width) - 1));
    endfunction

    static function string status_name(em_cmd c);
      ilx_em_status_e st;
      st = c.status();
      return st.name();
    endfunction

    function bit rows_free(ref em_place_t used[$]);
      foreach (used[i]) if (!env.model.empty(int'(used[i].way), int'(used[i].row))) return 0;
      return 1;
    endfunction

    task insert_expect(ilx_em_hkey_t k, ilx_em_status_e status, int moves, output em_cmd c);
      env.insert(k, 20'(tb_rand(1, 20'hFFFFF)), 12'(tb_rand(0, 12'hFFF)), c);
      if (c.status() != status)
        tb_error(
            $sformatf(
            "insert of %s: %s, expected %s", em_ref_model::key_str(k), status_name(c), status.name()
            ));
      else if (status == EM_ST_OK && moves >= 0 && cpl_data(c, 20, 4) != moves)
        tb_error($sformatf(
                 "insert of %s: %0d moves, expected %0d",
                 em_ref_model::key_str(
                     k
                 ),
                 cpl_data(
                     c, 20, 4
                 ),
                 moves
                 ));
    endtask

    task delete_all(ref ilx_em_hkey_t keys[$]);
      em_cmd c;
      foreach (keys[i]) env.delete_key(keys[i], c);
    endtask

    // A chain of `moves` moves in rows that hold nothing: its keys land one to a row, then the
    // new key's insert makes exactly `moves` moves while all of them are looked up.
    task chain_case(int unsigned moves);
      ilx_em_hkey_t inserts[$];
      ilx_em_hkey_t new_key;
      em_place_t used[$];
      em_cmd c;
      int tries;
      tries = 0;
      do begin
        inserts.delete();
        used.delete();
        if (!collider.chain(moves, inserts, new_key, used)) begin
          tb_error($sformatf("no key set for a chain of %0d moves", moves));
          return;
        end
        tries++;
      end while (!rows_free(
          used
      ) && tries < 20);
      if (!rows_free(used)) begin
        tb_error("no free rows for a chain");
        return;
      end
      env.keys.targets = inserts;
      env.keys.targets.push_back(new_key);
      foreach (inserts[i]) insert_expect(inserts[i], EM_ST_OK, 0, c);
      insert_expect(new_key, EM_ST_OK, int'(moves), c);
      if (c.status() == EM_ST_OK) tb_cover($sformatf("collide_chain_%0d_moves", moves));
      env.wait_cycles(64);
      inserts.push_back(new_key);
      delete_all(inserts);
    endtask

    // Five keys with the same five rows fill them; a sixth searches only those rows.
    task cluster_case();
      ilx_em_hkey_t keys[$];
      em_cmd c;
      if (!collider.cluster(collider.random_rows(), 6, keys)) begin
        tb_error("no key set for a cluster");
        return;
      end
      env.keys.targets = keys;
      for (int i = 0; i < 5; i++) begin
        insert_expect(keys[i], EM_ST_OK, 0, c);
        if (c.status() == EM_ST_OK && cpl_data(c, 14, 3) != i)
          tb_error($sformatf(
                   "cluster key %0d placed in way %0d, expected way %0d", i, cpl_data(c, 14, 3), i
                   ));
      end
      insert_expect(keys[5], EM_ST_TABLE_FULL, -1, c);
      if (c.status() == EM_ST_TABLE_FULL) begin
        tb_cover("collide_cluster_full");
        if (cpl_data(c, 0, 9) != TB_EM_SEARCH)
          tb_error(
              $sformatf(
              "cluster TABLE_FULL after %0d reads, expected %0d", cpl_data(c, 0, 9), TB_EM_SEARCH));
      end
      env.wait_cycles(64);
      void'(keys.pop_back());
      delete_all(keys);
    endtask

    // A cluster whose way-0 member sits in the last row, under random keys: the drain of way 0
    // moves every other entry out, then stops TABLE_FULL; the old seed stays.
    task drain_case();
      ilx_em_hkey_t keys[$];
      ilx_em_rows_t rows;
      logic [63:0] old_seed;
      int unsigned others;
      em_cmd c;
      rows = collider.random_rows();
      rows[0] = EM_ROW_W'(TB_EM_ROWS - 1);
      if (!collider.cluster(rows, 5, keys)) begin
        tb_error("no key set for a drain cluster");
        return;
      end
      foreach (keys[i]) insert_expect(keys[i], EM_ST_OK, 0, c);
      env.keys.gap_pct = 40;
      env.fill(env.model.set_size() + EM_WAYS * TB_EM_ROWS * 3 / 10, -1, -1, 4, 0);
      env.keys.gap_pct = 0;
      env.keys.targets = keys;
      env.keys.refresh();
      others = env.model.valid_rows(0) - 1;
      old_seed = env.model.seeds[0];
      c = env.host.rehash(0, tb_rand64() | 64'h1);
      env.wait_done(c, 4_000_000);
      if (c.status() != EM_ST_TABLE_FULL)
        tb_error($sformatf("drain of way 0 over a cluster: %s, expected TABLE_FULL", status_name(c)
                 ));
      else begin
        tb_cover("collide_drain_full");
        if (cpl_data(c, 0, 16) != others)
          tb_error($sformatf(
                   "drain stopped after %0d moves, expected %0d", cpl_data(c, 0, 16), others));
      end
      if (env.model.seeds[0] != old_seed) tb_error("the model's seed of way 0 changed");
      env.expect_seeds("after the failed drain");
      // One member fewer: the drain succeeds.
      env.delete_key(keys[0], c);
      c = env.host.rehash(0, tb_rand64() | 64'h1);
      env.wait_done(c, 4_000_000);
      if (c.status() != EM_ST_OK)
        tb_error($sformatf(
                 "drain of way 0 after the cluster's member left: %s, expected OK", status_name(c)
                 ));
      env.expect_seeds("after the drain");
    endtask

    virtual task run();
      collider = new(env.model.matrices, TB_EM_ROWS, tb_rand64());
      env.keys.enabled = 1;
      env.keys.gap_pct = 0;
      env.keys.target_pct = 80;
      for (int unsigned m = 1; m <= 3; m++) chain_case(m);
      cluster_case();
      drain_case();
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  // The chain of 4 moves alone: its search reads 220 rows, so it runs in the EM_SEARCH 256
  // build (em_collide_chain4).
  class em_collide_chain4_test extends em_collide_test;
    function new();
      super.new("em_collide_chain4");
      required = '{"move_depth_4"};
    endfunction

    virtual task run();
      collider = new(env.model.matrices, TB_EM_ROWS, tb_rand64());
      env.keys.enabled = 1;
      env.keys.gap_pct = 0;
      env.keys.target_pct = 80;
      if (TB_EM_SEARCH < 220)
        tb_error($sformatf("EM_SEARCH %0d is below the 220 reads of a 4-move chain", TB_EM_SEARCH));
      else chain_case(4);
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_collide_test em_collide_inst = new();
  em_collide_chain4_test em_collide_chain4_inst = new();
endpackage
