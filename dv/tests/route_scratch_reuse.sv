// Two deletes back to back from a full result bank: both are built in the bank's reserved
// block and moved out by a second visible write; the second must not rewrite the block while
// a key older than the first one's move-out can still read it (write monitor, scoreboard).
package route_scratch_reuse_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_route_tb_pkg::*;

  // A level-0 route of one of the test roots and the epochs it was in the table.
  typedef struct {
    logic [12:0] owner;
    logic [5:0] chunk;
    logic [NH_W-1:0] nh;
    epoch_t born;
    epoch_t dead;  // gone from this epoch on ('1 while live)
  } root_route_t;

  class route_scratch_reuse_test extends ilx_route_ecc_test;
    localparam int unsigned ROUNDS = 6;
    localparam int unsigned FILL_PATHS = 64;
    root_route_t root_routes[$];
    logic [NH_W-1:0] default_nh[logic [12:0]];
    longint unsigned n_window_checked;
    int unsigned n_fill_sent;

    function new();
      super.new("route_scratch_reuse");
      max_cycles = 3_000_000;
    endfunction

    // Round r deletes from two roots: table {20 + r, IPv4} with 6 /6 routes (2 result words,
    // 5 entries still 2) and {20 + r, IPv6} with 14 (4 words, 13 still 4), so that neither
    // delete fits in what the other frees.
    static function int unsigned root_size(bit af);
      return af ? 14 : 6;
    endfunction

    static function logic [63:0] root_prefix(int unsigned chunk);
      return {6'(chunk), 58'h0};
    endfunction

    // Fill route (path j, level l): IPv6, every chunk of the path equal to j, length 6l + 6,
    // so each one is a new node with one entry: one result word.
    static function logic [63:0] fill_prefix(int unsigned j, int unsigned level);
      logic [63:0] p = '0;
      for (int k = 0; k < 10; k++) p[63-6*k-:6] = 6'(j);
      p[3:0] = 4'(j);
      return prefix_mask(p, 6 * level + 6);
    endfunction

    // Result words on a full bank: send exactly as many one-word inserts as there are free
    // words, then one more that must find no room.
    task fill_result_bank();
      int unsigned fw[NUM_POOLS];
      int unsigned left;
      ilx_cmd q[$];
      ilx_cmd c;
      env.quiesce();
      env.read_free_words(fw);
      left = fw[POOL_RESULT];
      tb_info($sformatf("filling %0d result words", left));
      for (int t = 0; t < 4 && left != 0; t++)
        for (int level = 1; level <= 9 && left != 0; level++)
          for (int j = 0; j < FILL_PATHS && left != 0; j++) begin
            logic [63:0] p = fill_prefix(j, level);
            c = env.host.insert(VRF_W'(10 + t), 1, 6 * level + 6, p,
                                NH_W'(20'h80000 + n_fill_sent));
            if (j % 16 == 0) env.keys.gen.add_target(VRF_W'(10 + t), 1, 6 * level + 6, p);
            q.push_back(c);
            n_fill_sent++;
            left--;
            if (q.size() >= 8) env.expect_status(q.pop_front(), ST_OK);
          end
      foreach (q[i]) env.expect_status(q[i], ST_OK);
      env.quiesce();
      env.read_free_words(fw);
      if (fw[POOL_RESULT] != 0)
        tb_error($sformatf("result bank not full after the fill: %0d free", fw[POOL_RESULT]));
      c = env.host.insert(15, 1, 64, 64'h1234_5678_9ABC_DEF0, 20'h1);
      c.allow_oom = 1;
      env.expect_status(c, ST_OUT_OF_MEMORY);
    endtask

    // Result base of a table's root, from the shadow; -1 when it has none.
    function int root_result_base(logic [12:0] t);
      ilx_vrf_entry_t v;
      if (!vrf_entry(t[12:1], t[0], v) || !v.root_valid) return -1;
      return int'(node_word(0, v.root_ptr).result_base);
    endfunction

    // Every result of a key on a test root carries a next hop of a route covering it that was
    // in the table at some epoch of its window, or the table's default.
    task window_monitor();
      ilx_key_t keys [logic [TAG_W-1:0]];
      epoch_t   entry[logic [TAG_W-1:0]];
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_ni !== 1'b1) continue;
        if (env.vif.key_valid && env.vif.key_ready && default_nh.exists(
                {env.vif.key.vrf, env.vif.key.af}
            )) begin
          keys[env.vif.key.tag]  = env.vif.key;
          entry[env.vif.key.tag] = epoch_t'(env.vif.epoch);
        end
        if (env.vif.result_valid && env.vif.result_ready && keys.exists(env.vif.result.tag)) begin
          ilx_key_t k = keys[env.vif.result.tag];
          epoch_t e_in = entry[env.vif.result.tag];
          epoch_t e_out = epoch_t'(env.vif.epoch);
          logic [12:0] t = {k.vrf, k.af};
          ilx_result_t r = env.vif.result;
          bit ok = r.route_hit && r.route_len == 0 && r.next_hop == default_nh[t];
          foreach (root_routes[i])
          if (root_routes[i].owner == t && root_routes[i].chunk == k.dst[127:122] &&
              root_routes[i].born <= e_out && root_routes[i].dead > e_in &&
              r.route_hit && r.route_len == 6 && r.next_hop == root_routes[i].nh)
            ok = 1;
          n_window_checked++;
          if (!ok)
            tb_error($sformatf(
                     "tag %0h vrf %0d %s %h: hit %0d nh %0h len %0d is no route of epochs %0d..%0d",
                     r.tag,
                     k.vrf,
                     af_name(
                         k.af
                     ),
                     k.dst[127:64],
                     r.route_hit,
                     r.next_hop,
                     r.route_len,
                     e_in,
                     e_out
                     ));
          keys.delete(r.tag);
          entry.delete(r.tag);
        end
      end
    endtask

    // Root result bases of both tables of a round, each change in order.
    int bases_a[$];
    int bases_b[$];
    bit watch_stop;
    longint unsigned epoch_cycle[epoch_t];  // cycle each epoch began
    longint unsigned last_accept;  // last cycle a key was accepted
    bit keys_before[epoch_t];  // a key was accepted in the read window before that epoch
    int unsigned n_exposed;  // rounds with keys of the first delete's epoch in flight
    longint unsigned reuse_gap_min;

    task watch_bases(logic [12:0] ta, logic [12:0] tb);
      bases_a.delete();
      bases_b.delete();
      bases_a.push_back(root_result_base(ta));
      bases_b.push_back(root_result_base(tb));
      epoch_cycle.delete();
      keys_before.delete();
      while (!watch_stop) begin
        int a, b;
        epoch_t e = epoch_t'(env.vif.epoch);
        @(posedge env.vif.clk);
        if (epoch_t'(env.vif.epoch) != e) begin
          epoch_cycle[epoch_t'(env.vif.epoch)] = tb_cycle;
          keys_before[epoch_t'(env.vif.epoch)] = tb_cycle < last_accept + KEY_READ_WINDOW;
        end
        if (env.vif.key_valid === 1'b1 && env.vif.key_ready === 1'b1) last_accept = tb_cycle;
        a = root_result_base(ta);
        b = root_result_base(tb);
        if (a != bases_a[$]) bases_a.push_back(a);
        if (b != bases_b[$]) bases_b.push_back(b);
      end
    endtask

    task round(int unsigned r);
      logic [12:0] ta = {VRF_W'(20 + r), 1'b0};
      logic [12:0] tb = {VRF_W'(20 + r), 1'b1};
      ilx_cmd d1, d2;
      int unsigned fw[NUM_POOLS];
      logic [31:0] ep;
      // Traffic of the round: saturating, gaps, output stalls.
      case (r)
        0: begin
          env.keys.gap_pct   = 0;
          env.sink.stall_pct = 0;
        end
        1: begin
          env.keys.gap_pct   = 30;
          env.sink.stall_pct = 15;
          env.sink.burst_max = 8;
        end
        2: begin
          env.keys.gap_pct   = 60;
          env.sink.stall_pct = 0;
        end
        4: begin
          env.keys.gap_pct   = 80;
          env.sink.stall_pct = 0;
        end
        5: begin
          env.keys.gap_pct   = 50;
          env.sink.stall_pct = 10;
          env.sink.burst_max = 4;
        end
        default: begin
          env.keys.gap_pct   = 0;
          env.sink.stall_pct = 40;
          env.sink.burst_max = 30;
        end
      endcase
      env.keys.gen.clear_targets();
      env.keys.gen.random_pct = 5;
      for (int c = 1; c <= 14; c++) begin
        if (c <= 6) env.keys.gen.add_target(ta[12:1], 0, 6, root_prefix(c));
        env.keys.gen.add_target(tb[12:1], 1, 6, root_prefix(c));
      end
      env.keys.gen.add_target(ta[12:1], 0, 0, '0);
      env.keys.gen.add_target(tb[12:1], 1, 0, '0);
      env.quiesce();
      env.read_free_words(fw);
      if (fw[POOL_RESULT] != 0)
        tb_error($sformatf("round %0d: result bank has %0d free words", r, fw[POOL_RESULT]));
      settle(200);
      watch_stop = 0;
      env.mem.watch_bank = MEM_RESULT;
      env.mem.watch_lo = 0;
      env.mem.watch_hi = TB_RESULT_DEPTH - 1;
      env.mem.watch_cycle.delete();
      env.mem.watch_addr.delete();
      env.mem.watch_oldest.delete();
      fork
        watch_bases(ta, tb);
      join_none
      d1 = env.host.delete(ta[12:1], 0, 6, root_prefix(6));
      d2 = env.host.delete(tb[12:1], 1, 6, root_prefix(14));
      env.expect_status(d1, ST_OK);
      env.expect_status(d2, ST_OK);
      note_time(d1);
      note_time(d2);
      foreach (root_routes[i]) begin
        if (root_routes[i].owner == ta && root_routes[i].chunk == 6) root_routes[i].dead = d1.epoch;
        if (root_routes[i].owner == tb && root_routes[i].chunk == 14)
          root_routes[i].dead = d2.epoch;
      end
      env.quiesce();
      watch_stop = 1;
      env.wait_cycles(2);
      env.apb.rd(REG_EPOCH, ep);
      tb_info($sformatf(
              "round %0d: delete epochs %0d, %0d, epoch now %0d; root result bases %p, %p",
              r,
              d1.epoch,
              d2.epoch,
              ep,
              bases_a,
              bases_b
              ));
      // Each delete: its visible write into the reserved block, then the move-out (one more
      // epoch, no completion); the second can use the block only after the first moved out.
      if (d2.epoch != d1.epoch + 2)
        tb_error($sformatf(
                 "round %0d: second delete at epoch %0d, expected %0d (first at %0d, its move-out next)",
                 r,
                 d2.epoch,
                 d1.epoch + 2,
                 d1.epoch
                 ));
      if (ep != d2.epoch + 1)
        tb_error($sformatf(
                 "round %0d: epoch %0d after both deletes, expected %0d (second move-out)",
                 r,
                 ep,
                 d2.epoch + 1
                 ));
      if (bases_a.size() != 3 || bases_b.size() != 3)
        tb_error($sformatf(
                 "round %0d: root result arrays moved %0d and %0d times, expected twice each",
                 r,
                 bases_a.size() - 1,
                 bases_b.size() - 1
                 ));
      else if (bases_a[1] != bases_b[1])
        tb_error($sformatf(
                 "round %0d: the deletes were built at %0d and %0d, not in one reserved block",
                 r,
                 bases_a[1],
                 bases_b[1]
                 ));
      // How long the second delete waited after the first one's move-out before writing the
      // reserved block, and whether keys that could still read it were in flight then.
      if (bases_a.size() == 3 && epoch_cycle.exists(d1.epoch + 1)) begin
        longint unsigned w2 = epoch_cycle[d1.epoch+1];
        int unsigned base = bases_a[1];
        foreach (env.mem.watch_cycle[i])
        if (env.mem.watch_cycle[i] > w2 && env.mem.watch_addr[i] >= base &&
            env.mem.watch_addr[i] < base + 4) begin
          longint unsigned gap = env.mem.watch_cycle[i] - w2;
          tb_info($sformatf(
                  "round %0d: reserved block rewritten %0d cycles after the first move-out; keys of epoch %0d in flight at the move-out: %0d; oldest key in flight at the rewrite: %0d",
                  r,
                  gap,
                  d1.epoch,
                  keys_before[d1.epoch+1],
                  env.mem.watch_oldest[i]
                  ));
          if (keys_before[d1.epoch+1]) begin
            n_exposed++;
            if (gap < reuse_gap_min) reuse_gap_min = gap;
          end
          break;
        end
      end
      env.mem.watch_bank = -1;
      env.check_free_words($sformatf("round %0d", r));
    endtask

    virtual task run();
      ilx_cmd c;
      ilx_cmd q [$];
      // Test roots, loaded before the bank fills.
      env.keys.gap_pct = 80;
      for (int r = 0; r < ROUNDS; r++)
        for (int af = 0; af < 2; af++) begin
          logic [12:0] t = {VRF_W'(20 + r), 1'(af)};
          default_nh[t] = NH_W'(20'hD0000 + t);
          env.insert(t[12:1], t[0], 0, '0, default_nh[t], c);
          for (int k = 1; k <= root_size(af); k++) begin
            logic [NH_W-1:0] nh = NH_W'(20'h60000 + 32 * t + k);
            env.insert(t[12:1], t[0], 6, root_prefix(k), nh, c);
            env.expect_status(c, ST_OK);
            root_routes.push_back('{owner: t, chunk: 6'(k), nh: nh, born: c.epoch, dead: '1});
          end
        end
      fork
        window_monitor();
      join_none
      env.keys.gap_pct = 90;
      fill_result_bank();
      env.check_free_words("result bank full");
      reuse_gap_min = '1;
      for (int r = 0; r < ROUNDS; r++) round(r);
      report_cmd_times("_scratch", 0);
      tb_metric("scratch_rounds_with_old_keys_at_move_out", n_exposed, "info");
      if (n_exposed != 0) tb_metric("scratch_reuse_wait_min_cycles", reuse_gap_min, "info");
      else tb_error("no round had keys that could read the reserved block at its move-out");
      tb_metric("scratch_window_results_checked", n_window_checked, "info");
      if (n_window_checked == 0) tb_error("no result of a test root was checked");
    endtask
  endclass

  route_scratch_reuse_test route_scratch_reuse_inst = new();
endpackage
