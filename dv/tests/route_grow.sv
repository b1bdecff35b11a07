// Child arrays grown to 64 nodes and shrunk back while the same prefix is looked up.
package route_grow_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class route_grow64_test extends ilx_route_test;
    function new();
      super.new("route_grow64");
      max_cycles = 1_500_000;
    endfunction

    // 64 children of one node at `level`: prefixes share the bits above the level's chunk,
    // take every value of the chunk, and end one level below.
    task grow(bit af, int unsigned level, logic [63:0] base, int unsigned len);
      logic [63:0] p[64];
      ilx_cmd c;
      int unsigned shift = 64 - 6 * (level + 1);
      for (int i = 0; i < 64; i++)
        p[i] = prefix_mask(base, 6 * level) | (64'(i) << shift) |
            (base & ~prefix_mask('1, 6 * (level + 1)));
      env.keys.gen.clear_targets();
      env.keys.gen.random_pct = 0;
      // Keys stay on the first prefix for the whole run, mixed with the newest one.
      for (int i = 0; i < 64; i++) begin
        ins(0, af, len, p[i], NH_W'(20'h40000 + 64 * level + i), c);
        if (c.status != ST_OK) tb_error($sformatf("%s: %s", c.describe(), c.status.name()));
        env.keys.gen.clear_targets();
        env.keys.gen.add_target(0, af, len, p[0]);
        env.keys.gen.add_target(0, af, len, p[i]);
        env.keys.gen.push_under(0, af, len, p[0], 8);
      end
      settle(400);
      env.check_free_words($sformatf("64 children at level %0d", level));
      // Shrink back; the first prefix goes last.
      for (int i = 63; i >= 0; i--) begin
        del(0, af, len, p[i], c);
        if (c.status != ST_OK) tb_error($sformatf("%s: %s", c.describe(), c.status.name()));
        env.keys.gen.push_under(0, af, len, p[0], 8);
        if (i == 60) env.keys.gap_pct = 0;  // a few copies at full key rate
        if (i == 56) env.keys.gap_pct = 30;
      end
      settle(200);
    endtask

    virtual task run();
      int unsigned fw0[NUM_POOLS];
      env.keys.gap_pct = 30;  // idle cycles keep the run short; keys stay on one prefix
      quiet_free_words(fw0);
      grow(0, 0, v4(10, 0, 0, 0), 12);  // root child array, IPv4
      grow(1, 8, v6(16'h2001, 16'h0db8, 16'h1234, 16'h0000), 60);  // level 8, IPv6
      expect_free_words(fw0, "after growing and shrinking");
    endtask
  endclass

  route_grow64_test route_grow64_inst = new();
endpackage
