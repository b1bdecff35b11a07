// Node bank 3 filled until an insert runs out of memory partway (its blocks come back),
// then deletes from the full bank (delete-only scratch), then a flush of the rest: every block
// comes back. Node bank 1 filled the same way by many small tables.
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
    // own level-3 node. 33 children take a 64-word block, so bank 3 (2K words in the test
    // build) fills after about 31 groups, and every route has its own level-3 node.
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

  // Node bank 1 (three quarters of NODE_DEPTH) filled by VPN tables that
  // each hold a /12 under every one of the 64 first chunks: 64 level-1 nodes per table. The
  // first insert that finds no room in bank 1 gets OUT_OF_MEMORY with every pool as before;
  // other banks still have room, and flushing the tables gives every block back.
  // FREE_WORDS is read before an insert only where bank 1 may be too full for it: elsewhere
  // inserts go in batches, and the last read less the arrays added since stands for it.
  class route_exhaust_bank1_test extends ilx_route_test;
    localparam int unsigned BATCH = 8;
    // Below this many free words after an insert, bank 1 may have no free superblock for a
    // 64-word array (the table being loaded holds parts of two).
    localparam int unsigned TIGHT = 3 * SUPERBLOCK;

    function new();
      super.new("route_exhaust_bank1");
      max_cycles = 3_000_000;
    endfunction

    // Bank-1 words of a table with n level-1 nodes: one array, n rounded up to a buddy block.
    function int unsigned table_words(int unsigned n);
      return (n == 0) ? 0 : (1 << $clog2(n));
    endfunction

    virtual task run();
      ilx_cmd c;
      int unsigned fw0[NUM_POOLS];
      int unsigned fw_before[NUM_POOLS];
      int unsigned fw[NUM_POOLS];
      int unsigned loaded;
      int unsigned vrf_used;
      int unsigned v;
      int unsigned chunk;
      int unsigned words;  // bank-1 words of the routes loaded
      int unsigned words_read;  // the same at the last FREE_WORDS read
      int unsigned free_read;  // bank 1's FREE_WORDS at that read
      bit full;
      env.keys.gen.vrfs  = '{0, 1, 2, 3};
      env.keys.gap_pct   = 50;
      env.sink.stall_pct = 5;
      quiet_free_words(fw0);
      loaded = 0;
      full = 0;
      vrf_used = 0;
      v = 0;
      chunk = 0;
      words = 0;
      words_read = 0;
      free_read = fw0[1];
      while (v < TB_VRF_COUNT && !full) begin
        ilx_cmd q[$];
        int unsigned n_words;
        int unsigned n_v;
        int unsigned n_chunk;
        int unsigned after;
        n_words = words;
        n_v = v;
        n_chunk = chunk;
        // A batch while bank 1 keeps room for all of it.
        while (q.size() < BATCH && n_v < TB_VRF_COUNT) begin
          after = n_words - table_words(n_chunk) + table_words(n_chunk + 1);
          if (free_read + words_read < after + TIGHT) break;
          n_words = after;
          q.push_back(
              env.host.insert(
              VRF_W'(n_v), 0, 12, {6'(n_chunk), 6'(n_v % 64), 52'h0}, NH_W'(loaded + q.size() + 1)
              ));
          q[$].allow_oom = 1;
          env.keys.gen.add_target(VRF_W'(n_v), 0, 12, {6'(n_chunk), 6'(n_v % 64), 52'h0});
          vrf_used = n_v + 1;
          if (++n_chunk == 64) begin
            n_chunk = 0;
            n_v++;
          end
        end
        if (q.size() != 0) begin
          foreach (q[i]) begin
            env.host.wait_done(q[i]);
            if (q[i].status == ST_OUT_OF_MEMORY) begin
              full = 1;
              tb_error($sformatf(
                       "%s: OUT_OF_MEMORY with about %0d free words in bank 1",
                       q[i].describe(),
                       free_read + words_read - words
                       ));
            end else if (q[i].status != ST_OK) begin
              tb_error($sformatf("%s: %s while filling", q[i].describe(), q[i].status.name()));
            end else begin
              loaded++;
            end
          end
          words = n_words;
          v = n_v;
          chunk = n_chunk;
          continue;
        end
        // Close to full: one insert at a time with the pools read before each.
        begin
          logic [63:0] prefix;
          prefix   = {6'(chunk), 6'(v % 64), 52'h0};
          vrf_used = v + 1;
          quiet_free_words(fw_before);
          free_read = fw_before[1];
          words_read = words;
          c = env.host.insert(VRF_W'(v), 0, 12, prefix, NH_W'(loaded + 1));
          c.allow_oom = 1;
          env.keys.gen.add_target(VRF_W'(v), 0, 12, prefix);
          env.host.wait_done(c);
          if (c.status == ST_OUT_OF_MEMORY) begin
            full = 1;
            tb_info(
                $sformatf(
                "%s: OUT_OF_MEMORY after %0d routes in %0d tables", c.describe(), loaded, vrf_used
                ));
            expect_free_words(fw_before, {"after OUT_OF_MEMORY of ", c.describe()});
            // bank 1 ran out (a 64-word array needs a whole free superblock); the banks with
            // a larger share did not
            if (fw_before[1] >= 2 * SUPERBLOCK)
              tb_error($sformatf("OUT_OF_MEMORY with %0d free words in bank 1", fw_before[1]));
            if (fw_before[0] < 64 || fw_before[POOL_RESULT] < 64)
              tb_error("bank 0 or the result bank ran out before bank 1");
          end else if (c.status != ST_OK) begin
            tb_error($sformatf("%s: %s while filling", c.describe(), c.status.name()));
          end else begin
            loaded++;
            words = words - table_words(chunk) + table_words(chunk + 1);
            if (++chunk == 64) begin
              chunk = 0;
              v++;
            end
          end
        end
      end
      tb_metric("exhaust_bank1_routes_loaded", loaded, "info");
      if (!full) tb_error("bank 1 never ran out of memory");
      env.check_free_words("bank 1 full");
      settle(500);
      // A route in a table that already has its level-1 node needs no bank-1 word.
      begin
        logic [63:0] deeper;
        deeper = {6'd0, 6'd0, 6'd5, 46'h0};
        ins(0, 0, 18, deeper, NH_W'(20'h777), c);
        if (c.status != ST_OK)
          tb_error($sformatf("%s with bank 1 full: %s", c.describe(), c.status.name()));
      end
      for (int unsigned v = 0; v < vrf_used; v++) flush_expect(VRF_W'(v), 0, 0, 0, ST_OK);
      settle(300);
      expect_free_words(fw0, "after flushing the tables");
    endtask
  endclass

  route_exhaust_test route_exhaust_inst = new();
  route_exhaust_bank1_test route_exhaust_bank1_inst = new();
endpackage
