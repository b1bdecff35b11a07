// ROUTE_RECLAIM after a double-bit error in a route table: the damaged table is flushed, the
// words under the bad word stay held, a reclaim under saturating lookups gives them back, and
// the table then reloads where it would not have fitted before (sized on node bank 3).
package route_reclaim_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_route_tb_pkg::*;

  typedef enum {
    BAD_ROOT,  // root node word of the damaged table
    BAD_DEEP,  // a level-1 node word under the root
    BAD_VRF,  // the table's VRF entry
    BAD_VRF_FIRST  // the VRF entry, reclaimed before the flush (the trie is not walked)
  } bad_word_e;

  class route_reclaim_test extends ilx_route_ecc_test;
    bad_word_e where_bad;
    localparam logic [VRF_W-1:0] BAD_VRF_ID = 2;  // damaged table: VRF 2, IPv4
    localparam int unsigned GROUPS = 6;  // level-2 groups of the damaged table, all under one
                                         // level-1 node (first chunk 1)
    int unsigned n_fill;

    function new(string name, bad_word_e where_bad);
      super.new(name);
      this.where_bad = where_bad;
      max_cycles = 2_500_000;
    endfunction

    // 33 /24 routes under one level-2 node (chunks c0, c1): its child array of 33 nodes takes
    // a 64-word block in node bank 3, each level-3 node one result word.
    static function logic [63:0] group_route(int unsigned c0, int unsigned c1, int unsigned j);
      return {6'(c0), 6'(c1), 6'(j), 6'(j + 7), 40'h0};
    endfunction

    task group(logic [VRF_W-1:0] vrf, bit af, int unsigned c0, int unsigned c1,
               logic [NH_W-1:0] nh_base);
      ilx_cmd q[$];
      for (int j = 0; j < 33; j++) begin
        logic [63:0] p = group_route(c0, c1, j);
        q.push_back(env.host.insert(vrf, af, 24, p, nh_base + NH_W'(j)));
        if (j % 4 == 0) env.keys.gen.add_target(vrf, af, 24, p);
        if (q.size() >= 8) env.expect_status(q.pop_front(), ST_OK);
      end
      foreach (q[i]) env.expect_status(q[i], ST_OK);
    endtask

    // Random routes of length 1..12 (node banks 0 and 1 and the result bank only).
    task short_routes(int unsigned n, logic [VRF_W-1:0] vrfs[$]);
      ilx_cmd q[$];
      for (int i = 0; i < n; i++) begin
        bit af = tb_chance(40);
        int unsigned len = tb_rand(1, 12);
        logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
        logic [63:0] p = prefix_mask(tb_rand64(), len);
        q.push_back(env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF))));
        env.keys.gen.add_target(vrf, af, len, p);
        if (q.size() >= 8) env.host.wait_done(q.pop_front());
      end
      foreach (q[i]) env.host.wait_done(q[i]);
    endtask

    // Commands queued behind the reclaim: they wait for it and complete in order.
    virtual function void behind_reclaim(ref ilx_cmd after[$]);
      int unsigned lens[$];
      logic [63:0] prefixes[$];
      logic [NH_W-1:0] hops[$];
      for (int i = 0; i < 4; i++) begin
        int unsigned len = tb_rand(1, 12);
        logic [63:0] p = prefix_mask(tb_rand64(), len);
        after.push_back(env.host.insert(5, 1, len, p, NH_W'(20'h50000 + i)));
        env.keys.gen.add_target(5, 1, len, p);
      end
      env.model.routes_of(1, 0, lens, prefixes, hops);
      if (lens.size() != 0) after.push_back(env.host.delete(1, 0, lens[0], prefixes[0]));
      after.push_back(env.host.insert(1, 0, 0, '0, 20'h1D1D1));
    endfunction

    virtual task run();
      int unsigned w_bad[NUM_LPM_POOLS];
      int unsigned w_other[NUM_LPM_POOLS];
      int unsigned held[NUM_LPM_POOLS];
      int unsigned fw[NUM_POOLS];
      int unsigned lens[$];
      logic [63:0] prefixes[$];
      logic [NH_W-1:0] hops[$];
      int unsigned addrs[$];
      ilx_vrf_entry_t v;
      logic [12:0] bad_t = ilx_ref_route::tkey(BAD_VRF_ID, 0);
      int unsigned ram_id;
      int unsigned word;
      ilx_cmd c;
      start_monitor();
      env.keys.gen.vrfs = '{1, 2, 3, 4, 5};
      env.keys.gap_pct  = 90;  // loading: idle cycles give update slots
      // Tables in several VRFs: the damaged one, random short routes, defaults.
      for (int g = 0; g < GROUPS; g++) group(BAD_VRF_ID, 0, 1, g, NH_W'(20'h20000 + 64 * g));
      short_routes(40, '{1, 2, 5});
      env.insert(2, 0, 0, '0, 20'h2D2D2, c);
      env.insert(5, 1, 0, '0, 20'h5D5D5, c);
      // Size the case on node bank 3: the damaged table must not fit while its words are
      // held, and fit after the reclaim with a spare 64-word block for copy-on-write.
      layout_words(w_bad, bad_t, 0);
      case (where_bad)
        BAD_ROOT: subtree_words(BAD_VRF_ID, 0, 0, '0, held);
        BAD_DEEP: subtree_words(BAD_VRF_ID, 0, 1, {6'd1, 58'h0}, held);
        default:  held = w_bad;
      endcase
      n_fill = 0;
      forever begin
        layout_words(w_other, bad_t, 1);
        if (w_other[3] + w_bad[3] + held[3] > init_free_words(3)) break;
        group(n_fill[0] ? 4 : 3, n_fill[0], 20 + n_fill, 0, NH_W'(20'h30000 + 64 * n_fill));
        n_fill++;
      end
      tb_info($sformatf(
              "bank 3: damaged table %0d words, others %0d, held after the flush %0d, free %0d",
              w_bad[3],
              w_other[3],
              held[3],
              init_free_words(
                  3
              )
              ));
      if (w_other[3] + w_bad[3] + 64 > init_free_words(3))
        tb_error("case not sized: the table would not fit again after the reclaim");
      env.check_free_words("loaded");
      env.model.routes_of(BAD_VRF_ID, 0, lens, prefixes, hops);
      // Damage, lookups aimed at the table.
      env.keys.gap_pct = 10;
      void'(vrf_entry(BAD_VRF_ID, 0, v));
      case (where_bad)
        BAD_ROOT: begin
          ram_id = RAM_ID_NODE0;
          word   = v.root_ptr;
          begin_damage(DAMAGE_NODE, BAD_VRF_ID, 0, 0, '0);
          flip2(route_ram(0), word, 3, 100);
        end
        BAD_DEEP: begin
          node_path(BAD_VRF_ID, 0, {6'd1, 58'h0}, addrs);
          if (addrs.size() < 2) tb_error("no level-1 node on the damaged path");
          ram_id = RAM_ID_NODE0 + 1;
          word   = addrs[1];
          begin_damage(DAMAGE_NODE, BAD_VRF_ID, 0, 1, {6'd1, 58'h0});
          flip2(route_ram(1), word, 7, 150);
        end
        default: begin
          ram_id = RAM_ID_VRF;
          word   = int'(bad_t);
          begin_damage(DAMAGE_VRF, BAD_VRF_ID, 0);
          flip2(route_ram(MEM_VRF), word, 5, 30);
        end
      endcase
      tb_info($sformatf("%s: RAM id %0d word %0d made uncorrectable", name, ram_id, word));
      for (int i = 0; i < 300; i++)
        env.keys.gen.push_under(BAD_VRF_ID, 0, (i % 3 == 0) ? 6 : 24, group_route(
                                1, i % GROUPS, i % 33), 1);
      env.wait_cycles(3000);
      if (n_damage_seen == 0) tb_error("no key read the bad word");
      // A command through the bad word aborts and changes nothing.
      c = env.host.insert(BAD_VRF_ID, 0, 24, {6'd1, 6'd40, 6'd1, 6'd1, 40'h0}, 20'h77777);
      c.allow_ecc = 1;
      env.host.wait_done(c);
      if (c.status != ST_ECC_ERROR)
        tb_error($sformatf(
                 "%s through the bad word: %s, expected ECC_ERROR", c.describe(), c.status.name()));
      expect_ue_records('{ram_id}, '{word}, int'(bad_t), "bad word in place");
      if (where_bad == BAD_VRF_FIRST) begin
        // Reclaim first: the unreadable table is not walked, its words become free and its
        // keys still get lpm_ecc; the flush then frees nothing more.
        env.mem.forget(bad_t);  // keys of the table stop at its VRF entry
        reclaim_checked("reclaim with an unreadable VRF entry", int'(bad_t));
        for (int i = 0; i < 100; i++)
        env.keys.gen.push_under(BAD_VRF_ID, 0, 24, group_route(1, i % GROUPS, i % 33), 1);
        env.wait_cycles(1000);
        flush_expect(BAD_VRF_ID, 0, 1, 20'h2F2F2, ST_OK);
        end_damage();
        env.check_free_words("flushed after the reclaim");
      end else begin
        // Repair: flush; the words under the bad word stay held.
        flush_expect(BAD_VRF_ID, 0, 1, 20'h2F2F2, ST_OK);
        end_damage();
        expect_route_free(held, "after the flush");
        env.read_free_words(fw);
        tb_metric("reclaim_held_words", sum_words(held), "info");
        if (fw[3] >= w_bad[3])
          tb_error(
              $sformatf(
              "bank 3 has %0d free words after the flush; the reload needs %0d", fw[3], w_bad[3]));
        // The reclaim gives them back; route commands queued behind it wait for it.
        reclaim_checked("reclaim after the flush");
      end
      // Reload the flushed table: it fits now.
      env.keys.gap_pct = 90;
      begin
        ilx_cmd q[$];
        foreach (lens[i]) begin
          q.push_back(env.host.insert(BAD_VRF_ID, 0, lens[i], prefixes[i], hops[i]));
          env.keys.gen.add_target(BAD_VRF_ID, 0, lens[i], prefixes[i]);
          if (q.size() >= 8) env.expect_status(q.pop_front(), ST_OK);
        end
        foreach (q[i]) env.expect_status(q[i], ST_OK);
      end
      env.keys.gap_pct = 0;
      settle(1000);
      env.check_free_words("reloaded");
      // A reclaim with nothing lost changes nothing.
      reclaim_checked("second reclaim");
    endtask
  endclass

  route_reclaim_test route_reclaim_root_inst = new("route_reclaim_root", BAD_ROOT);
  route_reclaim_test route_reclaim_deep_inst = new("route_reclaim_deep", BAD_DEEP);
  route_reclaim_test route_reclaim_vrf_inst = new("route_reclaim_vrf", BAD_VRF);
  route_reclaim_test route_reclaim_vrf_first_inst = new("route_reclaim_vrf_first", BAD_VRF_FIRST);
endpackage
