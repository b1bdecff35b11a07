// Parameter range: the 16K-row build (load to 67.5% with insert times, one rehash; and a
// short run: chains of moves, a closed cluster, a rehash under lookups, every key found),
// EM_SEARCH at its ends (first TABLE_FULL and its read count), SLOT_RATIO 16 and 256 as
// CONTROL writes (acceptance), and the slot phase input (PHASE_EXT 1).
package em_params_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;
  import em_table_full_pkg::*;
  import em_intake_pkg::*;
  import em_load_targets_pkg::*;
  import em_collide_pkg::*;

  class em_params_16k_test extends em_load_targets_test;
    function new();
      super.new("em_params_16k");
      max_cycles = 60_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      int unsigned held;
      tb_cover("rows_16k");
      super.run();
      // One rehash at the first-full fill is bound to fail; back to 67.5%, then way 0.
      begin
        ilx_em_hkey_t keys[$];
        env.model.current_keys(keys);
        keys.shuffle();
        env.keys.gap_pct = 40;
        env.keys.enabled = 1;
        while (env.model.set_size() > EM_WAYS * TB_EM_ROWS * 675 / 1000) begin
          ilx_em_hkey_t k = keys.pop_back();
          void'(env.host.delete_key(k.kind, k.table_id, k.value));
          while (env.host.outstanding.size() > 4) env.wait_cycles(1);
        end
        env.wait_idle();
        env.keys.refresh();
      end
      held = env.model.valid_rows(0);
      c = env.host.rehash(0, 64'h1357_9BDF_2468_ACE0);
      env.wait_done(c, 30_000_000);
      tb_metric("em_rehash_16k_cycles", c.duration(), "info");
      tb_metric("em_rehash_16k_moved", held, "info");
      env.drain();
    endtask
  endclass

  // The 16K build, short: its rows and matrices at work without the hours of a full load.
  class em_params_rows16k_test extends em_collide_test;
    function new();
      super.new("em_params_rows16k");
      required = '{
          "rows_16k",
          "collide_chain_1_moves",
          "collide_chain_2_moves",
          "collide_chain_3_moves",
          "collide_cluster_full",
          "lookup_all"
      };
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      int way;
      tb_cover("rows_16k");
      collider = new(env.model.matrices, TB_EM_ROWS, tb_rand64());
      env.keys.enabled = 1;
      env.keys.gap_pct = 0;
      env.keys.target_pct = 80;
      env.sink.stall_pct = 10;
      for (int unsigned m = 1; m <= 3; m++) chain_case(m);
      cluster_case();
      env.keys.targets.delete();
      env.keys.gap_pct = 40;
      env.fill(4096, -1, -1, 4, 0);
      env.wait_idle();
      // The way holding fewest entries, drained with every other cycle free.
      way = EM_WAYS - 1;
      env.keys.gap_pct = 50;
      env.keys.refresh();
      c = env.host.rehash(way, 64'h0246_8ACE_1357_9BDF);
      env.wait_done(c, 1_000_000);
      tb_metric("em_rehash_16k_short_cycles", c.duration(), "info");
      env.expect_seeds("after the 16K rehash");
      env.lookup_all("after the 16K rehash");
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  class em_params_search_test extends em_table_full_test;
    function new(string name);
      super.new(name);
    endfunction

    virtual task run();
      tb_cover($sformatf("search_%0d", TB_EM_SEARCH));
      super.run();
    endtask
  endclass

  class em_params_ratio_test extends em_intake_test;
    int unsigned ratio;

    function new(string name, int unsigned ratio);
      super.new(name);
      this.ratio = ratio;
    endfunction

    virtual task run();
      env.set_slot_ratio(ratio);
      super.run();
    endtask
  endclass

  // PHASE_EXT 1: slot cycles follow slot_phase_i (a pulse every 64 cycles here, at a phase
  // unrelated to the own counter); key_ready drops only in a cycle after a pulse.
  class em_params_phase_ext_test extends em_intake_test;
    function new();
      super.new("em_params_phase_ext");
    endfunction

    virtual task run();
      env.drive_phase = 1;
      env.phase_ratio = 64;
      env.phase_count = 17;
      env.set_slot_ratio(env.slot_ratio, 1);
      env.check_phase = 1;
      super.run();
    endtask
  endclass

  em_params_16k_test em_params_16k_inst = new();
  em_params_rows16k_test em_params_rows16k_inst = new();
  em_params_search_test em_params_search16_inst = new("em_params_search16");
  em_params_search_test em_params_search256_inst = new("em_params_search256");
  em_params_ratio_test em_params_ratio16_inst = new("em_params_ratio16", 16);
  em_params_ratio_test em_params_ratio256_inst = new("em_params_ratio256", 256);
  em_params_phase_ext_test em_params_phase_ext_inst = new();
endpackage
