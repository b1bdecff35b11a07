// The matrix change race: keys hashed in the cycles just before and during a seed load and
// its quiet window, then inserts that land in the new way at once, all looked up every
// cycle: every answer single-epoch (checked by the scoreboard at the result's epoch).
package em_matrix_race_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_matrix_race_test extends em_test;
    function new();
      super.new("em_matrix_race");
      required   = '{"first_write_after_quiet", "race_with_free_slots", "rehash_seed_of_other_way"};
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 60 / 100, -1, -1, 4, 0);
      env.wait_idle();
      env.keys.gap_pct = 0;
      env.keys.present_pct = 60;
      env.keys.target_pct = 30;
      // Rounds 0-2 under saturating keys; round 3 with every other cycle free, so the
      // inserts behind the rehash write the new way within cycles of the seed load while the
      // keys they carry are looked up.
      for (int round = 0; round < 4; round++) begin
        int way = 4 - round;
        ilx_em_hkey_t news[$];
        em_cmd cmds[$];
        if (round == 3) begin
          env.keys.gap_pct = 50;
          env.keys.target_pct = 100;
        end
        // Keys that the model places straight into `way` under its new matrix. Round 3 gives
        // way 1 the seed of way 0, which the interface allows (the two ways hash alike).
        c = env.host.rehash(way, round == 3 ? env.model.seeds[0] : tb_rand64() | 64'h1);
        for (int tries = 0; tries < 20000 && news.size() < 8; tries++) begin
          em_node_t path[$], nodes[$];
          ilx_em_hkey_t k = em_key_source::random_hkey();
          if (env.model.plan(k, path, nodes) == 0 && path[0].way == way) news.push_back(k);
        end
        env.keys.targets = news;
        foreach (news[i])
        cmds.push_back(env.host.insert(
                       news[i].kind, news[i].table_id, news[i].value, 20'(i + 1), 12'(round)));
        env.wait_done(c, 2_000_000);
        tb_cover("key_hashed_cycle_before_load");
        foreach (cmds[i]) env.wait_done(cmds[i]);
        if (news.size() != 0) tb_cover("first_write_after_quiet");
        if (news.size() != 0 && round == 3) tb_cover("race_with_free_slots");
        if (round == 3 && c.status() == EM_ST_OK) tb_cover("rehash_seed_of_other_way");
        env.expect_seeds($sformatf("round %0d", round));
        env.wait_cycles(200);
        env.keys.refresh();
      end
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_matrix_race_test em_matrix_race_inst = new();
endpackage
