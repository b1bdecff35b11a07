// Node bank 3 filled until an insert runs out of memory partway (its blocks come back),
// then deletes from the full bank (delete-only scratch), then a flush of the rest: every block
// comes back.
package route_exhaust_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class route_exhaust_test extends ilx_route_test;
    logic [63:0] loaded[$];
    int unsigned loaded_len[$];

    function new();
      super.new("route_exhaust");
      max_cycles = 3_000_000;
    endfunction

    // /24 number n: group n/33 under its own level-2 node (level-1 chunk), member n%33 its
    // own level-3 node. 33 children take a 64-word block, so bank 3 fills after about
    // 15 groups, and every route has its own level-3 node.
    function logic [63:0] route_n(int unsigned n);
      return {6'd2, 6'(n / 33 + 1), 6'(n % 33), 6'd5, 40'h0};
    endfunction

    // Insert that may run out of memory; on OUT_OF_MEMORY the pools must be as before.
    task try_insert(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] p,
                    output ilx_cmd c);
      int unsigned fw_before[NUM_POOLS];
      quiet_free_words(fw_before);
      c = env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
      c.allow_oom = 1;
      env.keys.gen.add_target(vrf, af, len, p);
      env.host.wait_done(c);
      if (c.status == ST_OUT_OF_MEMORY) begin
        tb_info($sformatf("%s: OUT_OF_MEMORY", c.describe()));
        expect_free_words(fw_before, {"after OUT_OF_MEMORY of ", c.describe()});
      end
    endtask

    virtual task run();
      ilx_cmd c;
      int unsigned fw0[NUM_POOLS];
      int unsigned fw[NUM_POOLS];
      int unsigned n;
      env.keys.gen.vrfs  = '{0};
      env.keys.gap_pct   = 90;  // mostly idle cycles while filling: update slots are plenty
      env.sink.stall_pct = 5;
      quiet_free_words(fw0);
      // Fill bank 3 until the first OUT_OF_MEMORY: batches while there is room, then one
      // insert at a time with the pools read before each.
      n = 0;
      fw[3] = fw0[3];
      forever begin
        if (fw[3] >= 200) begin
          ilx_cmd q[$];
          for (int i = 0; i < 33; i++) begin
            c = env.host.insert(0, 0, 24, route_n(n + i), NH_W'(n + i + 1));
            c.allow_oom = 1;
            env.keys.gen.add_target(0, 0, 24, route_n(n + i));
            q.push_back(c);
          end
          foreach (q[i]) begin
            env.host.wait_done(q[i]);
            if (q[i].status != ST_OK)
              tb_error($sformatf("%s: %s while filling", q[i].describe(), q[i].status.name()));
            loaded.push_back(q[i].prefix);
            loaded_len.push_back(24);
          end
          n += 33;
          quiet_free_words(fw);
          continue;
        end
        env.keys.gap_pct = 0;  // the failing command runs under saturating lookups
        try_insert(0, 0, 24, route_n(n), c);
        if (c.status == ST_OUT_OF_MEMORY) break;
        if (c.status != ST_OK) begin
          tb_error($sformatf("%s: %s while filling", c.describe(), c.status.name()));
          break;
        end
        loaded.push_back(route_n(n));
        loaded_len.push_back(24);
        n++;
        if (n > 1200) begin
          tb_error("bank 3 never ran out of memory");
          break;
        end
      end
      tb_metric("exhaust_routes_loaded", loaded.size(), "info");
      env.check_free_words("bank 3 full");
      // Other shapes that need bank 3: a new branch (several new arrays) and a deeper route.
      try_insert(0, 0, 24, {6'd2, 6'd60, 6'd7, 6'd1, 40'h0}, c);
      if (c.status == ST_OK) begin
        loaded.push_back({6'd2, 6'd60, 6'd7, 6'd1, 40'h0});
        loaded_len.push_back(24);
      end
      try_insert(0, 0, 32, {6'd9, 6'd9, 6'd9, 6'd9, 6'd9, 2'd1, 32'h0}, c);
      if (c.status == ST_OK) begin
        loaded.push_back({6'd9, 6'd9, 6'd9, 6'd9, 6'd9, 2'd1, 32'h0});
        loaded_len.push_back(32);
      end
      settle(500);
      // Deletes from the full bank: the first under saturating lookups, all must succeed.
      env.keys.gap_pct = 0;
      for (int i = 0; i < 12 && loaded.size() > 0; i++) begin
        int unsigned k = tb_rand(0, loaded.size() - 1);
        del(0, 0, loaded_len[k], loaded[k], c);
        if (c.status != ST_OK)
          tb_error($sformatf("%s from a full bank: %s", c.describe(), c.status.name()));
        loaded.delete(k);
        loaded_len.delete(k);
        if (i == 3) env.keys.gap_pct = 80;
      end
      // Refill to full again and delete everything.
      for (int i = 0; i < 8; i++) begin
        c = env.host.insert(0, 0, 24, route_n(n + i), NH_W'(7));
        c.allow_oom = 1;
        env.host.wait_done(c);
        if (c.status == ST_OK) begin
          loaded.push_back(route_n(n + i));
          loaded_len.push_back(24);
        end
      end
      // The first batch from the refilled bank: eight deletes queued under saturating
      // lookups, so several wait on the scratch block while the first moves out.
      env.keys.gap_pct = 0;
      while (loaded.size() > 350) begin
        ilx_cmd q[$];
        for (int i = 0; i < (env.keys.gap_pct == 0 ? 8 : 4) && loaded.size() != 0; i++) begin
          int unsigned k = tb_rand(0, loaded.size() - 1);
          q.push_back(env.host.delete(0, 0, loaded_len[k], loaded[k]));
          loaded.delete(k);
          loaded_len.delete(k);
        end
        foreach (q[i]) begin
          env.host.wait_done(q[i]);
          if (q[i].status != ST_OK)
            tb_error($sformatf("%s: %s", q[i].describe(), q[i].status.name()));
        end
        env.keys.gap_pct = 80;
      end
      // The rest goes by flush: every block must come back.
      flush_expect(0, 0, 0, 0, ST_OK);
      settle(300);
      expect_free_words(fw0, "after deleting routes and flushing the rest");
    endtask
  endclass

  route_exhaust_test route_exhaust_inst = new();
endpackage
