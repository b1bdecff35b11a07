// Acceptance under saturating keys with the output ready, during each command kind
// (inserts with moves, deletes, flushes, rehashes): at least 63 keys in every 64 cycles at
// SLOT_RATIO 64 (64 - 64/SLOT_RATIO in other builds), none lost, duplicated or reordered.
package em_intake_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_intake_test extends em_test;
    function new(string name = "em_intake");
      super.new(name);
      max_cycles = 6_000_000;
    endfunction

    virtual task run();
      em_cmd c, cmds[$];
      ilx_em_hkey_t keys[$];
      env.accept_target = 64 - (64 + env.slot_ratio - 1) / env.slot_ratio;
      if (!env.check_phase) tb_cover("phase_own");
      env.keys.enabled  = 1;
      env.keys.gap_pct  = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 60 / 100, -1, -1, 4, 0);
      env.wait_idle();
      env.keys.gap_pct = 0;
      env.wait_cycles(100);
      // Inserts
      env.reset_accept_window();
      for (int i = 0; i < 200; i++) begin
        ilx_em_hkey_t k = em_key_source::random_hkey();
        cmds.push_back(env.host.insert(k.kind, k.table_id, k.value, 20'(i + 1), 12'(i)));
      end
      env.wait_idle(4_000_000);
      env.metric_accept("em_accept_per_64_insert");
      env.cover_accept("accept_insert");
      // Deletes
      env.model.current_keys(keys);
      env.reset_accept_window();
      for (int i = 0; i < 200; i++)
        void'(env.host.delete_key(keys[i].kind, keys[i].table_id, keys[i].value));
      env.wait_idle(4_000_000);
      env.metric_accept("em_accept_per_64_delete");
      env.cover_accept("accept_delete");
      // Flush
      env.reset_accept_window();
      void'(env.host.flush(EM_KIND_IPV4, 3));
      env.wait_idle(4_000_000);
      env.metric_accept("em_accept_per_64_flush");
      env.cover_accept("accept_flush");
      // Rehash
      env.reset_accept_window();
      c = env.host.rehash(1, 64'hC0FF_EE00_1234_5678);
      env.wait_idle(4_000_000);
      env.metric_accept("em_accept_per_64_rehash");
      env.cover_accept("accept_rehash");
      tb_metric("em_rehash_way1_cycles", c.duration(), "info");
      env.metric_insert_time("em_insert_time_60pct", cmds, "info", "info");
      env.drain();
    endtask
  endclass

  em_intake_test em_intake_inst = new();
endpackage
