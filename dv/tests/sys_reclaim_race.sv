// ROUTE_RECLAIM right behind a command that supersedes an array, under saturating keys: the
// superseded block is released while the reclaim starts (the short case of a system-mix run).
// The 64 rounds go as four runs of 16, each over every gap, so that they run in parallel.
package sys_reclaim_race_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;

  class sys_reclaim_race_test extends ilx_route_test;
    int unsigned first_round;
    int unsigned rounds;

    function new(string name, int unsigned first_round, int unsigned rounds);
      super.new(name);
      this.first_round = first_round;
      this.rounds = rounds;
      max_cycles = 600_000;
    endfunction

    virtual function void configure();
      super.configure();
      env.sink.stall_pct = 0;
    endfunction

    function int unsigned live_words();
      ilx_table_layout lay = new();
      int unsigned w[NUM_LPM_POOLS];
      int unsigned s = 0;
      foreach (env.model.live[t])
      foreach (env.model.live[t].nh[k]) lay.add(k[83:72], k[71], int'(k[70:64]), k[63:0]);
      lay.words(w);
      foreach (w[p]) s += w[p];
      return s;
    endfunction

    virtual task run();
      ilx_cmd c;
      logic [63:0] p[$];
      env.keys.gen.vrfs = '{0};
      for (int i = 0; i < 24; i++) begin
        p.push_back(v4(10, i, 0, 0));
        ins(0, 0, 24, p[i], NH_W'(20'h100 + i), c);
      end
      // Next-hop change (a new result array, the old one superseded), then the reclaim at
      // once; the gap between the two moves the release across the reclaim's start.
      for (int round = int'(first_round); round < int'(first_round + rounds); round++) begin
        ilx_cmd upd, rc;
        int unsigned k = round % p.size();
        upd = env.host.insert(0, 0, 24, p[k], NH_W'(20'h200 + round));
        env.wait_cycles(round % 16);
        rc = env.host.reclaim();
        env.host.wait_done(upd);
        env.host.wait_done(rc);
        if (rc.status != ST_OK)
          tb_error($sformatf("round %0d: ROUTE_RECLAIM %s", round, rc.status.name()));
        if (rc.data != live_words())
          tb_error($sformatf(
                   "round %0d: ROUTE_RECLAIM data %0d, the live tries hold %0d words",
                   round,
                   rc.data,
                   live_words()
                   ));
      end
      env.check_free_words("after the reclaims");
    endtask
  endclass

  sys_reclaim_race_test sys_reclaim_race_1_inst = new("sys_reclaim_race_1", 0, 16);
  sys_reclaim_race_test sys_reclaim_race_2_inst = new("sys_reclaim_race_2", 16, 16);
  sys_reclaim_race_test sys_reclaim_race_3_inst = new("sys_reclaim_race_3", 32, 16);
  sys_reclaim_race_test sys_reclaim_race_4_inst = new("sys_reclaim_race_4", 48, 16);
endpackage
