// Route test base: address helpers, blocking route commands with lookups steered at them,
// table loading with a clustered length mix, and the route-side metrics.

// ACL half of a result when no table has been flipped valid since reset (interface
// specification, Result): bad_acl_table, action 0, no hit, rule 0.
class ilx_no_acl_checker extends ilx_acl_checker;
  virtual function bit acl_ok(ilx_key_t key, ilx_result_t res, epoch_t e);
    return res.errors.bad_acl_table && !res.errors.acl_ecc && res.acl_action == '0 &&
        !res.acl_hit && res.acl_rule == '0;
  endfunction
  virtual function string expected(ilx_key_t key, epoch_t e);
    return "bad_acl_table, action 0, no hit, rule 0";
  endfunction
endclass

virtual class ilx_route_test extends ilx_test;
  longint unsigned cmd_time_sum;
  longint unsigned cmd_time_max;
  longint unsigned cmd_time_n;
  logic [63:0] clusters[2][$];  // cluster bases per family for generated prefixes

  function new(string name);
    super.new(name);
  endfunction

  static function logic [63:0] v4(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
    return {8'(a), 8'(b), 8'(c), 8'(d), 32'h0};
  endfunction

  static function logic [63:0] v6(logic [15:0] a, logic [15:0] b, logic [15:0] c, logic [15:0] d);
    return {a, b, c, d};
  endfunction

  // Saturating keys and random output backpressure unless a test says otherwise. Route
  // tests flip no ACL table, so every ACL half must read as an invalid table.
  virtual function void configure();
    ilx_no_acl_checker no_acl = new();
    env.sb.acl = no_acl;
    env.keys.gap_pct   = 0;
    env.keys.enabled   = 1;
    env.sink.stall_pct = 15;
    env.sink.burst_max = 8;
  endfunction

  function void note_time(ilx_cmd c);
    longint unsigned d = c.duration();
    cmd_time_sum += d;
    cmd_time_n++;
    if (d > cmd_time_max) cmd_time_max = d;
  endfunction

  function void clear_times();
    cmd_time_sum = 0;
    cmd_time_max = 0;
    cmd_time_n   = 0;
  endfunction

  // Insert and wait; keys are then steered under the prefix for a while.
  task ins(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
           logic [NH_W-1:0] nh, output ilx_cmd c);
    c = env.host.insert(vrf, af, len, prefix, nh);
    if (len <= max_route_len(af)) env.keys.gen.add_target(vrf, af, len, prefix);
    env.host.wait_done(c);
    note_time(c);
    env.keys.gen.push_under(vrf, af, len, prefix, 4);
  endtask

  task del(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix, output ilx_cmd c);
    c = env.host.delete(vrf, af, len, prefix);
    env.host.wait_done(c);
    note_time(c);
    env.keys.gen.push_under(vrf, af, len, prefix, 4);
  endtask

  // The same, with the status the test intends to exercise.
  task ins_expect(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                  logic [NH_W-1:0] nh, ilx_status_e want);
    ilx_cmd c;
    ins(vrf, af, len, prefix, nh, c);
    if (c.status != want)
      tb_error($sformatf("%s: %s, the test expects %s", c.describe(), c.status.name(), want.name()
               ));
  endtask

  task del_expect(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                  ilx_status_e want);
    ilx_cmd c;
    del(vrf, af, len, prefix, c);
    if (c.status != want)
      tb_error($sformatf("%s: %s, the test expects %s", c.describe(), c.status.name(), want.name()
               ));
  endtask

  task flush_expect(logic [VRF_W-1:0] vrf, bit af, bit default_valid, logic [NH_W-1:0] default_nh,
                    ilx_status_e want);
    ilx_cmd c;
    env.flush(vrf, af, default_valid, default_nh, c);
    note_time(c);
    if (c.status != want)
      tb_error($sformatf("%s: %s, the test expects %s", c.describe(), c.status.name(), want.name()
               ));
  endtask

  // Both families of every VRF in `vrfs` flushed to no default.
  task flush_tables(logic [VRF_W-1:0] vrfs[$]);
    foreach (vrfs[i]) begin
      flush_expect(vrfs[i], 0, 0, 0, ST_OK);
      flush_expect(vrfs[i], 1, 0, 0, ST_OK);
    end
  endtask

  // Lookups keep running while the new state becomes visible to keys of later epochs.
  task settle(int unsigned cycles = 200);
    env.wait_cycles(cycles);
  endtask

  task set_slot_ratio(int unsigned ratio);
    logic [31:0] v;
    env.apb.wr(REG_CTRL, ratio);
    env.apb.rd(REG_CTRL, v);
    if (v[8:0] != 9'(ratio)) tb_error($sformatf("CTRL reads %0d after writing %0d", v, ratio));
  endtask

  // FREE_WORDS once deferred frees have had time to release.
  task quiet_free_words(output int unsigned fw[NUM_POOLS]);
    env.quiesce();
    env.read_free_words(fw);
  endtask

  task expect_free_words(int unsigned want[NUM_POOLS], string where, int unsigned first = 0,
                         int unsigned last = NUM_LPM_POOLS - 1);
    int unsigned fw[NUM_POOLS];
    quiet_free_words(fw);
    for (int unsigned p = first; p <= last; p++)
      if (fw[p] != want[p])
        tb_error($sformatf("%s: FREE_WORDS[%0d] = %0d, expected %0d", where, p, fw[p], want[p]));
  endtask

  // FREE_WORDS of pools first..last back at their values after init.
  task expect_init_free_words(string where, int unsigned first = 0,
                              int unsigned last = NUM_LPM_POOLS - 1);
    int unsigned fw0[NUM_POOLS];
    for (int p = 0; p < NUM_POOLS; p++) fw0[p] = init_free_words(p);
    expect_free_words(fw0, where, first, last);
  endtask

  // Random prefix with an internet-like length mix, placed in a few clusters.
  function int unsigned pick_len(bit af);
    int unsigned r = tb_rand(0, 99);
    if (!af) begin
      if (r < 50) return 24;
      if (r < 85) return tb_rand(16, 23);
      if (r < 90) return tb_rand(8, 15);
      return tb_rand(25, 32);
    end
    if (r < 40) return 48;
    if (r < 55) return 32;
    if (r < 75) return tb_rand(29, 47);
    return tb_rand(49, 64);
  endfunction

  function logic [63:0] pick_prefix(bit af, int unsigned len, int unsigned n_clusters = 8);
    logic [63:0] base;
    int unsigned cl_len = af ? 20 : 10;  // cluster width
    while (clusters[af].size() < n_clusters) clusters[af].push_back(tb_rand64());
    base = clusters[af][tb_rand(0, clusters[af].size()-1)];
    if (len <= cl_len) return prefix_mask(base, len);
    return prefix_mask(prefix_mask(base, cl_len) | (tb_rand64() >> cl_len), len);
  endfunction

  // One command of a churn mix in (vrf, af), not waited for, from a draw r of 0..99: below
  // new_below a new route (or when the table has none), below change_below a next-hop
  // change of one of its routes, else a delete of one; lookups are steered at it.
  function ilx_cmd churn_route(logic [VRF_W-1:0] vrf, bit af, int unsigned r,
                               int unsigned new_below, int unsigned change_below);
    int unsigned lens[$];
    logic [63:0] prefixes[$];
    logic [NH_W-1:0] hops[$];
    ilx_cmd c;
    if (r >= new_below) env.model.routes_of(vrf, af, lens, prefixes, hops);
    if (r < new_below || lens.size() == 0) begin
      int unsigned len = pick_len(af);
      logic [63:0] p = pick_prefix(af, len);
      env.keys.gen.add_target(vrf, af, len, p);
      c = env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
    end else begin
      int unsigned k = tb_rand(0, lens.size() - 1);
      if (r < change_below) c = env.host.insert(vrf, af, lens[k], prefixes[k], hops[k] ^ 20'h1);
      else c = env.host.delete(vrf, af, lens[k], prefixes[k]);
      env.keys.gen.push_under(vrf, af, lens[k], prefixes[k], 2);
    end
    return c;
  endfunction

  // Load n routes per family over the given VRFs; returns when all have completed.
  task load_table(int unsigned n_v4, int unsigned n_v6, logic [VRF_W-1:0] vrfs[$]);
    ilx_cmd q[$];
    for (int unsigned i = 0; i < n_v4 + n_v6; i++) begin
      bit af = i >= n_v4;
      int unsigned len = pick_len(af);
      logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
      logic [63:0] p = pick_prefix(af, len);
      q.push_back(env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF))));
      env.keys.gen.add_target(vrf, af, len, p);
      if (q.size() >= 8) env.host.wait_done(q.pop_front());
    end
    foreach (q[i]) env.host.wait_done(q[i]);
  endtask

  function void report_intake(string suffix, string target);
    tb_metric({"keys_per_64_min", suffix}, env.keys.win_min, target);
    tb_metric({"keys_per_64_mean", suffix},
              env.keys.meas_cycles ? 64.0 * env.keys.meas_accepts / env.keys.meas_cycles : 0,
              "info");
    if (env.keys.win_count == 0) tb_error("intake: no complete 64-cycle window was measured");
  endfunction

  function void report_cmd_times(string suffix, bit with_targets);
    real mean = cmd_time_n ? real'(cmd_time_sum) / cmd_time_n : 0;
    tb_metric({"route_cmd_mean_cycles", suffix}, $floor(mean + 0.5),
              with_targets ? "<=4000" : "info");
    tb_metric({"route_cmd_worst_cycles", suffix}, cmd_time_max, with_targets ? "<=40000" : "info");
  endfunction
endclass

// Loads a synthetic table through the command port; the table generator installs one in
// table_loader at elaboration. Used by the full-size runs.
virtual class ilx_table_loader;
  pure virtual task load(ilx_env env);
endclass

ilx_table_loader table_loader;
