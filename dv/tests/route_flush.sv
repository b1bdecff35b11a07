// Flushes of loaded tables with commands arriving while the old trie is still being walked
// and freed, and one prefix inserted and deleted back to back under lookups aimed at it.
package route_flush_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class route_flush_walk_test extends ilx_route_test;
    function new();
      super.new("route_flush_walk");
      max_cycles = 1_500_000;
    endfunction

    // Queue n random inserts into the given VRFs without waiting.
    task burst(int unsigned n, logic [VRF_W-1:0] vrfs[$], ref ilx_cmd q[$]);
      for (int i = 0; i < n; i++) begin
        bit af = tb_chance(30);
        int unsigned len = pick_len(af);
        logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
        logic [63:0] p = pick_prefix(af, len);
        ilx_cmd c = env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF)));
        c.allow_oom = 1;
        env.keys.gen.add_target(vrf, af, len, p);
        q.push_back(c);
      end
    endtask

    virtual task run();
      ilx_cmd q[$];
      ilx_cmd c;
      env.keys.gen.vrfs = '{1, 2, 3};
      for (int round = 0; round < 3; round++) begin
        env.keys.gap_pct = 50;
        load_table(150, 60, '{1, 2});
        env.keys.gap_pct = round == 1 ? 0 : 20;
        settle(200);
        // Flush a loaded table, then at once more commands into it and its neighbours
        // while its old trie is walked.
        q.push_back(env.host.flush(1, 0, round[0], 20'h0F100 + round));
        burst(20, '{1, 2, 3}, q);
        q.push_back(env.host.flush(1, 1, 1, 20'h0F600 + round));
        burst(20, '{1, 3}, q);
        q.push_back(env.host.flush(2, tb_chance(50), 0, 0));
        burst(10, '{2}, q);
        foreach (q[i]) begin
          env.host.wait_done(q[i]);
          if (!(q[i].status inside {ST_OK, ST_REPLACED, ST_OUT_OF_MEMORY}))
            tb_error($sformatf("%s: %s", q[i].describe(), q[i].status.name()));
        end
        q.delete();
        env.check_free_words($sformatf("round %0d after flushes under traffic", round));
      end
      // Everything flushed: the allocator must be back to its initial state.
      flush_tables('{1, 2, 3});
      expect_init_free_words("after flushing every table", 0, NUM_POOLS - 1);
    endtask
  endclass

  class route_thrash_test extends ilx_route_test;
    function new();
      super.new("route_thrash");
      max_cycles = 600_000;
    endfunction

    virtual task run();
      ilx_cmd q[$];
      logic [63:0] p4 = v4(10, 20, 30, 0);
      logic [63:0] p6 = v6(16'h2001, 16'h0db8, 16'h00aa, 16'h0100);
      env.keys.gen.vrfs = '{0};
      env.keys.gap_pct  = 30;
      load_table(40, 20, '{0});
      env.keys.gap_pct = 0;
      env.keys.gen.clear_targets();
      env.keys.gen.random_pct = 0;
      env.keys.gen.add_target(0, 0, 22, p4);
      env.keys.gen.add_target(0, 1, 56, p6);
      // Same prefixes inserted, replaced and deleted back to back, commands queued deep;
      // each must see the previous one's visible write.
      for (int i = 0; i < 40; i++) begin
        q.push_back(env.host.insert(0, 0, 24, p4, NH_W'(i + 1)));
        q.push_back(env.host.insert(0, 0, 24, p4, NH_W'(i + 100)));
        q.push_back(env.host.insert(0, 0, 30, p4 | 64'h0000_0040_0000_0000, NH_W'(i + 200)));
        q.push_back(env.host.delete(0, 0, 24, p4));
        q.push_back(env.host.insert(0, 1, 64, p6, NH_W'(i + 300)));
        q.push_back(env.host.delete(0, 1, 64, p6));
        q.push_back(env.host.delete(0, 0, 30, p4 | 64'h0000_0040_0000_0000));
        if (i % 8 == 7) env.sink.hold = !env.sink.hold;  // stalls between batches
        while (q.size() > 16) env.host.wait_done(q.pop_front());
      end
      env.sink.hold = 0;
      foreach (q[i]) env.host.wait_done(q[i]);
      env.check_free_words("after thrashing");
    endtask
  endclass

  route_flush_walk_test route_flush_walk_inst = new();
  route_thrash_test route_thrash_inst = new();
endpackage
