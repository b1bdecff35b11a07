// Load targets: the fixed-seed synthetic table (IPv4, IPv6 hosts and labels in the ratio
// 32 : 12 : 10) to 67.5% of the rows under saturating keys with the output ready: no
// TABLE_FULL, insert time mean <= 500 and worst <= 4,000 cycles; then random keys to the
// first TABLE_FULL, whose fill is reported.
package em_load_targets_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_load_targets_test extends em_test;
    function new(string name = "em_load_targets");
      super.new(name);
      max_cycles = 40_000_000;
    endfunction

    // Insert times in power-of-two bins (cycles below 64, 128, ... 4,096, then above).
    function void insert_time_histogram(ref em_cmd cmds[$]);
      int unsigned counts[8];
      int unsigned n = 0;
      foreach (cmds[i]) begin
        int b = 0;
        if (!cmds[i].done) continue;
        while (b < 7 && cmds[i].duration() >= (64 << b)) b++;
        counts[b]++;
        n++;
      end
      foreach (counts[b])
        tb_metric(b < 7 ? $sformatf("em_insert_time_below_%0d", 64 << b) : "em_insert_time_above_4096",
                  counts[b], "info");
      if (n != 0) tb_cover("insert_time_histogram");
    endfunction

    virtual task run();
      em_cmd cmds[$], c;
      int unsigned target = EM_WAYS * TB_EM_ROWS * 675 / 1000;
      int unsigned fulls = 0;
      env.keys.enabled = 1;
      env.keys.present_pct = 80;
      while (env.model.set_size() < target && !tb_stop_request) begin
        int pick = tb_rand(0, 53);
        ilx_em_hkey_t k = em_key_source::random_hkey(
            pick < 32 ? 0 : pick < 44 ? 1 : 2, tb_rand(0, 15)
        );
        if (env.model.present_now(k)) continue;
        c = env.host.insert(k.kind, k.table_id, k.value, 20'(tb_rand(1, 20'hFFFFF)),
                            12'(tb_rand(0, 4095)));
        if (c.exp.status == EM_ST_TABLE_FULL) fulls++;
        cmds.push_back(c);
        while (env.host.outstanding.size() > 0) env.wait_cycles(1);  // one at a time: its own time
        if (cmds.size() % 512 == 0) env.keys.refresh();
      end
      env.wait_idle();
      tb_metric("em_load_table_full", fulls, "0");
      if (fulls == 0 && env.model.set_size() >= target) tb_cover("load_no_full");
      env.metric_insert_time("em_insert_time", cmds, "<=500", "<=4000");
      insert_time_histogram(cmds);
      // To the first TABLE_FULL, with free cycles.
      env.keys.gap_pct = 40;
      env.fill(EM_WAYS * TB_EM_ROWS, -1, -1, 2, 1);
      if (env.host.done_cmds.size() != 0 && env.host.done_cmds[$].status() == EM_ST_TABLE_FULL)
        tb_cover("first_full_fill");
      tb_metric("em_first_full_fill_pct", 100.0 * env.model.set_size() / (EM_WAYS * TB_EM_ROWS),
                "info");
      env.drain();
    endtask
  endclass

  em_load_targets_test em_load_targets_inst = new();
  em_load_targets_test em_load_targets_1k_inst = new("em_load_targets_1k");  // make run, 1K rows
endpackage
