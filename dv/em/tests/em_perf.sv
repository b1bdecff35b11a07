// Full-size targets (make -C dv/em perf, not in make test): at EM_ROWS 16K and SLOT_RATIO 64,
// saturating keys with the output ready, load the synthetic table, rehash every way, time
// inserts at that fill, then fill with random keys to the first TABLE_FULL.
package em_perf_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;
  import ilx_em_hash_model_pkg::em_hash_key;
  import ilx_em_keyset_pkg::*;

  class em_perf_test extends em_test;
    localparam int unsigned LOAD_WINDOW = 8;  // commands queued while loading
    em_synth_table table_gen;
    ilx_em_hkey_t table_keys[$];  // keys in the table (the load's, then the measured ones)
    bit looked_up[logic [EM_HKEY_W-1:0]];  // keys accepted while watching
    bit watching;
    int unsigned n_measured;

    function new(string name = "em_perf", int unsigned n_measured = 1000);
      super.new(name);
      this.n_measured = n_measured;
      max_cycles = 80_000_000;
    endfunction

    task watch_keys();
      forever begin
        @(posedge env.vif.clk);
        if (watching && env.vif.key_valid === 1'b1 && env.vif.key_ready === 1'b1 &&
            env.vif.key.kind != EM_KIND_RESERVED)
          looked_up[em_hash_key(env.vif.key.kind, env.vif.key.table_id, env.vif.key.value)] = 1;
      end
    endtask

    function int unsigned fill_rows();
      return EM_WAYS * TB_EM_ROWS;
    endfunction

    task load_table();
      em_cmd load[$];
      longint unsigned start;
      int unsigned fulls;
      start = tb_cycle;
      foreach (table_gen.entries[i]) begin
        em_gen_entry_t e;
        e = table_gen.entries[i];
        load.push_back(env.host.insert(e.kind, e.table_id, e.value, e.next_hop, e.data));
        while (env.host.outstanding.size() >= LOAD_WINDOW && !tb_stop_request) env.wait_cycles(1);
        if (tb_stop_request) return;
      end
      env.wait_idle(4_000_000);
      fulls = 0;
      foreach (load[i]) if (load[i].done && load[i].status() == EM_ST_TABLE_FULL) fulls++;
      tb_metric("em_perf_load_table_full", fulls, "0");
      tb_metric("em_perf_load_fill_pct", 100.0 * env.model.set_size() / fill_rows(), "info");
      tb_metric("em_perf_load_cycles", tb_cycle - start, "info");
    endtask

    // Inserts of new keys at the loaded fill, one at a time; each is followed by the delete
    // of a random key of the table, so the fill stays where the load left it.
    task measured_inserts();
      em_cmd measured[$];
      em_cmd c;
      for (int unsigned i = 0; i < n_measured && !tb_stop_request; i++) begin
        em_gen_entry_t e;
        int unsigned   victim;
        e = table_gen.random_entry();
        c = env.host.insert(e.kind, e.table_id, e.value, e.next_hop, e.data);
        env.wait_done(c);
        measured.push_back(c);
        if (c.status() == EM_ST_TABLE_FULL)
          tb_error($sformatf(
                   "TABLE_FULL at %0d%% fill: %s", 100 * env.model.set_size() / fill_rows(), c.text
                   ));
        else table_keys.push_back(em_entry_hkey(e));
        victim = tb_rand(0, table_keys.size() - 2);
        c = env.host.delete_key(table_keys[victim].kind, table_keys[victim].table_id,
                                table_keys[victim].value);
        env.wait_done(c);
        table_keys.delete(victim);
      end
      env.metric_insert_time("em_perf_insert_time", measured, "<=500", "<=4000");
    endtask

    // EM_REHASH of every way in turn: all OK; every key of the table looked up (and its
    // result checked by the scoreboard) while each drain runs.
    task rehash_each_way();
      em_cmd c;
      for (int unsigned w = 0; w < EM_WAYS && !tb_stop_request; w++) begin
        int unsigned missed;
        int unsigned held;
        ilx_em_status_e status;
        logic [63:0] seed;
        seed = tb_rand64() | 64'h1;
        held = env.model.valid_rows(w);
        looked_up.delete();
        watching = 1;
        c = env.host.rehash(w, seed);
        env.wait_done(c, 20_000_000);
        watching = 0;
        status   = c.status();
        if (status != EM_ST_OK)
          tb_error($sformatf("EM_REHASH of way %0d completed %s, target OK", w, status.name()));
        missed = 0;
        foreach (table_keys[i]) if (!looked_up.exists(table_keys[i])) missed++;
        tb_metric($sformatf("em_perf_rehash_way%0d_cycles", w), c.duration(), "info");
        tb_metric($sformatf("em_perf_rehash_way%0d_moved", w), held, "info");
        tb_metric($sformatf("em_perf_rehash_way%0d_keys_not_looked_up", w), missed, "0");
        env.expect_seeds($sformatf("after the rehash of way %0d", w));
      end
    endtask

    // Random keys one at a time until the first TABLE_FULL; the fill before it is reported.
    task fill_to_full();
      em_cmd c;
      int unsigned fill;
      fill = env.model.set_size();
      while (!tb_stop_request && env.model.set_size() < fill_rows()) begin
        em_gen_entry_t e;
        e = table_gen.random_entry();
        fill = env.model.set_size();
        c = env.host.insert(e.kind, e.table_id, e.value, e.next_hop, e.data);
        env.wait_done(c);
        if (c.status() == EM_ST_TABLE_FULL) break;
        table_keys.push_back(em_entry_hkey(e));
      end
      tb_metric("em_perf_first_full_fill_pct", 100.0 * fill / fill_rows(), "info");
    endtask

    virtual task run();
      table_gen = new();
      table_gen.build(TB_EM_ROWS);
      foreach (table_gen.entries[i]) table_keys.push_back(em_entry_hkey(table_gen.entries[i]));
      tb_info($sformatf(
              "synthetic table: %0d IPv4, %0d IPv6, %0d labels, digest %016h",
              table_gen.count_v4,
              table_gen.count_v6,
              table_gen.count_labels,
              table_gen.digest()
              ));
      if (TB_EM_ROWS != EM_MAX_ROWS || env.slot_ratio != 64)
        tb_info("not the 16K build at SLOT_RATIO 64: figures are not the targets' conditions");
      fork
        watch_keys();
      join_none
      // Saturating keys of the table, output always ready.
      env.keys.enabled = 1;
      env.keys.gap_pct = 0;
      env.sink.stall_pct = 0;
      env.keys.targets = table_keys;
      env.keys.target_pct = 100;
      load_table();
      env.keys.targets = table_keys;
      measured_inserts();
      env.keys.targets = table_keys;
      rehash_each_way();
      fill_to_full();
      if (env.accept_windows == 0) tb_error("no 64-cycle window with a command in progress");
      else tb_metric("em_perf_accept_min_per_64", env.accept_min, ">=63");
    endtask
  endclass

  em_perf_test em_perf_inst = new();
endpackage
