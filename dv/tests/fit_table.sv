// Table fit: the layout model's words per bank for the synthetic table at the default depths
// (fit_layout), and the same model against FREE_WORDS while a table is loaded through the
// command port (fit_load: reduced table in the test build; fit_full: the full table, for
// make perf in the default build).
package fit_table_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_table_tb_pkg::*;

  class fit_layout_test extends ilx_test;
    function new();
      super.new("fit_layout");
    endfunction

    virtual function void configure();
      env.keys.enabled = 0;
    endfunction

    virtual task run();
      ilx_table_gen gen;
      ilx_table_layout layout;
      tbl_route_t routes[$];
      int unsigned words[NUM_LPM_POOLS];
      real pct[NUM_LPM_POOLS];
      int unsigned worst;
      gen = new();
      gen.make(routes);
      layout = new();
      foreach (routes[i]) layout.add(routes[i].vrf, routes[i].af, routes[i].len, routes[i].prefix);
      layout.words(words);
      bank_fill(words, DEF_NODE_DEPTH, DEF_RESULT_DEPTH, pct);
      tb_metric("fit_routes", routes.size(), "150000");
      tb_metric("fit_trie_nodes", layout.node_count(), "info");
      worst = 0;
      foreach (pct[p]) begin
        string name;
        name = (p == POOL_RESULT) ? "fit_result_bank_pct" : $sformatf("fit_node_bank%0d_pct", p);
        tb_metric(name, pct[p], "<=85");
        tb_metric({name.substr(0, name.len() - 5), "_words"}, words[p], "info");
        if (pct[p] > pct[worst]) worst = p;
      end
      foreach (pct[p])
        if (pct[p] > 85.0)
          tb_error($sformatf(
                   "table fit: bank %0d at %0.1f%% (%0d words + scratch) is above 85%%",
                   p,
                   pct[p],
                   words[p]
                   ));
    endtask
  endclass

  // Route and ACL engines idle (STATUS busy bits clear), so flush walks have finished.
  task automatic wait_engines_idle(ilx_env env);
    logic [31:0] st;
    for (int i = 0; i < 2000; i++) begin
      env.apb.rd(REG_STATUS, st);
      if (st[2:1] == 2'b00) return;
      env.wait_cycles(20);
    end
    tb_error("route or ACL engine still busy");
  endtask

  class fit_load_test extends ilx_test;
    int unsigned scale;  // reduced table: 300/75 VRF 0 and 60/15 VPN prefixes per unit
    bit full;

    function new(string name, int unsigned scale_i, bit full_i);
      super.new(name);
      scale = scale_i;
      full = full_i;
      max_cycles = full ? 2_000_000_000 : 6_000_000;
    endfunction

    virtual function void configure();
      ilx_layout_model lm;
      lm = new();
      env.layout = lm;
      env.keys.enabled = 1;
      env.keys.gap_pct = full ? 80 : 50;  // lookups run; idle cycles leave update slots
      // The write monitor walks a table again after every visible write: too slow at 100K
      // routes per table, so the full load leaves it out.
      if (full) env.mem_check = 0;
      env.sink.stall_pct = 10;
      env.sink.burst_max = 4;
    endfunction

    virtual task run();
      ilx_table_gen gen;
      tbl_route_t routes[$];
      ilx_cmd q[$];
      int unsigned batch;
      int unsigned n_oom;
      int unsigned vrf_limit;
      gen = new();
      vrf_limit = TB_VRF_COUNT - 1;
      if (!full) begin
        gen.n_v4_vrf0 = 300 * scale;
        gen.n_v6_vrf0 = 75 * scale;
        gen.n_v4_vpn  = 60 * scale;
        gen.n_v6_vpn  = 15 * scale;
      end
      gen.n_vpn_vrfs = (vrf_limit < 511) ? vrf_limit : 511;
      gen.make(routes);
      for (int v = 0; v <= gen.n_vpn_vrfs && v < 64; v++) env.keys.gen.vrfs.push_back(VRF_W'(v));
      batch = full ? 10_000 : 128;
      tb_info($sformatf("loading %0d routes in batches of %0d", routes.size(), batch));
      foreach (routes[i]) begin
        ilx_cmd c;
        c = env.host.insert(routes[i].vrf, routes[i].af, routes[i].len, routes[i].prefix,
                            routes[i].nh);
        c.allow_oom = 1;  // counted below: the table must load without one
        env.keys.gen.add_target(routes[i].vrf, routes[i].af, routes[i].len, routes[i].prefix);
        q.push_back(c);
        if (q.size() >= 8) begin
          c = q.pop_front();
          env.host.wait_done(c);
          if (c.status == ST_OUT_OF_MEMORY) n_oom++;
          else if (c.status != ST_OK)
            tb_error($sformatf("%s: %s while loading", c.describe(), c.status.name()));
        end
        if ((i + 1) % batch == 0 || i + 1 == routes.size()) begin
          foreach (q[j]) begin
            env.host.wait_done(q[j]);
            if (q[j].status == ST_OUT_OF_MEMORY) n_oom++;
          end
          q.delete();
          env.check_free_words($sformatf("after %0d routes", i + 1));
        end
      end
      tb_metric({name, "_routes"}, routes.size(), "info");
      tb_metric({name, "_out_of_memory"}, n_oom, "0");
      if (n_oom != 0)
        tb_error($sformatf("%0d of %0d inserts ran out of memory", n_oom, routes.size()));
      // Withdraw a third (the model follows every collapse) and flush one VPN table.
      for (int i = 0; i < routes.size(); i += 3) begin
        ilx_cmd c;
        c = env.host.delete(routes[i].vrf, routes[i].af, routes[i].len, routes[i].prefix);
        q.push_back(c);
        if (q.size() >= 8) env.host.wait_done(q.pop_front());
      end
      foreach (q[j]) env.host.wait_done(q[j]);
      q.delete();
      env.check_free_words("after withdrawing a third");
      begin
        ilx_cmd c;
        env.flush(1, 0, 1, 20'h12345, c);
        env.flush(1, 1, 0, 20'h0, c);
      end
      wait_engines_idle(env);
      env.check_free_words("after flushing VRF 1");
    endtask
  endclass

  fit_layout_test fit_layout_inst = new();
  fit_load_test fit_load_inst = new("fit_load", 3, 0);
  fit_load_test fit_full_inst = new("fit_full", 0, 1);
endpackage
