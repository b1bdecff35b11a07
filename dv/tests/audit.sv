// Audit of the top level against the Ilex-LPM interface: completion status, epoch and
// data of every route outcome, full nodes and the longest lengths, counting and interrupts with
// completions held, ACL class order, comparator and tie edges, ACL commits under heavy
// backpressure, reset in the middle of commands and of repair work, key intake with and without
// update work, the ECC log filter with a full log, and ACL_FREE of inexact blocks.
package audit_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;
  import acl_replace_pkg::*;
  import ecc_inject_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Port rules checked in every audit test (Ilex-LPM interface, Ports, Result,
  // Completion): streams hold valid and data until the transfer, pready is 1, completions are
  // single beats, and the result fields that the table ties to each other.
  // ---------------------------------------------------------------------------------------
  class audit_port_check extends ilx_cycle_observer;
    bit res_waiting;
    ilx_result_t res_prev;
    bit cpl_waiting;
    logic [AXIS_W-1:0] cpl_prev;
    longint unsigned n_results;
    // irq timing: cycle of the first completion with status >= OUT_OF_MEMORY to leave, and
    // of the first cycle irq_o was seen high, once armed
    bit irq_armed;
    longint unsigned t_err_cpl;
    longint unsigned t_irq_high;

    function void arm_irq();
      irq_armed  = 1;
      t_err_cpl  = 0;
      t_irq_high = 0;
    endfunction

    function void check_result(ilx_result_t r);
      n_results++;
      if (!r.route_hit && r.next_hop != '0)
        tb_error($sformatf("result tag %0h: next_hop %0h without a route hit", r.tag, r.next_hop));
      if (!r.route_hit && r.route_len != '0 && !r.errors.lpm_ecc)
        tb_error($sformatf("result tag %0h: route_len %0d without a route hit", r.tag, r.route_len));
      if (r.errors.bad_vrf && (r.route_hit || r.next_hop != '0))
        tb_error($sformatf("result tag %0h: bad_vrf with a route answer", r.tag));
      if (!r.acl_hit && r.acl_rule != '0)
        tb_error($sformatf("result tag %0h: acl_rule %0d without an ACL hit", r.tag, r.acl_rule));
      if (r.errors.bad_acl_table && (r.acl_hit || r.acl_action != '0))
        tb_error($sformatf("result tag %0h: bad_acl_table with an ACL answer", r.tag));
    endfunction

    virtual function void on_cycle(virtual ilx_tb_if vif);
      if (vif.rst_ni !== 1'b1) begin
        res_waiting = 0;
        cpl_waiting = 0;
        return;
      end
      if (vif.pready !== 1'b1) tb_error("pready not 1");
      if (res_waiting && (vif.result_valid !== 1'b1 || vif.result !== res_prev))
        tb_error("result_valid dropped or result changed before its transfer");
      if (cpl_waiting && (vif.cpl_tvalid !== 1'b1 || vif.cpl_tdata !== cpl_prev))
        tb_error("cpl_tvalid dropped or cpl_tdata changed before its transfer");
      if (vif.cpl_tvalid === 1'b1 && vif.cpl_tlast !== 1'b1) tb_error("completion without tlast");
      if (vif.result_valid === 1'b1 && vif.result_ready === 1'b1) check_result(vif.result);
      res_waiting = vif.result_valid === 1'b1 && vif.result_ready !== 1'b1;
      res_prev = vif.result;
      cpl_waiting = vif.cpl_tvalid === 1'b1 && vif.cpl_tready !== 1'b1;
      cpl_prev = vif.cpl_tdata;
      if (irq_armed) begin
        if (t_err_cpl == 0 && vif.cpl_tvalid === 1'b1 && vif.cpl_tready === 1'b1 &&
            vif.cpl_tdata[7:4] >= 4'(ST_OUT_OF_MEMORY))
          t_err_cpl = tb_cycle;
        if (t_irq_high == 0 && vif.irq === 1'b1) t_irq_high = tb_cycle;
      end
    endfunction
  endclass

  // Completion order as seen, and the data field: 0 for every command but ACL_ALLOC,
  // ROUTE_RECLAIM and ACL_REBUILD (Ilex-LPM interface, Completion).
  class audit_cpl_check extends ilx_cpl_listener;
    ilx_cmd seen[$];

    virtual function void on_cpl(ilx_cmd c);
      logic [3:0] code;
      if (c.aborted) return;
      seen.push_back(c);
      code = c.beats[0][3:0];
      if (!(code inside {4'(OP_ACL_ALLOC), 4'(OP_ROUTE_RECLAIM), 4'(OP_ACL_REBUILD)}) &&
          c.data != 0)
        tb_error($sformatf("%s: completion data %0h, expected 0", c.describe(), c.data));
    endfunction
  endclass

  function automatic void install_checks(ilx_env env, output audit_port_check ports,
                                         output audit_cpl_check cpls);
    ports = new();
    cpls  = new();
    env.observers.push_back(ports);
    env.host.listeners.push_back(cpls);
  endfunction

  // Register read against an expected value.
  task automatic expect_reg(ilx_env env, logic [11:0] addr, logic [31:0] want, string what,
                            logic [31:0] mask = '1);
    logic [31:0] v;
    bit err;
    env.apb.read(addr, v, err);
    if (err) tb_error($sformatf("%s (%03h): read returned pslverr", what, addr));
    else if ((v & mask) != (want & mask))
      tb_error($sformatf("%s (%03h) = %08h, expected %08h (mask %08h)", what, addr, v, want, mask));
  endtask

  // ---------------------------------------------------------------------------------------
  // audit_route_status: a pipelined burst of route commands with every outcome. Route
  // commands run in order and each completes after its visible write, so a completion's epoch
  // is the one before it plus 1 when it changed the table and unchanged otherwise. An insert
  // of an existing route with the same next hop is REPLACED and changes nothing, so
  // audit_replace_same_nh requires it to leave the epoch (Epochs: a visible write is an insert
  // or delete that changes the table); audit_route_status lets it advance. Len 0 and IPv4
  // routes with junk past len (ignored), next hops 0 and 0xFFFFF, VRF 0 and VRF_COUNT-1.
  // ---------------------------------------------------------------------------------------
  class audit_route_status_test extends ilx_route_test;
    audit_port_check ports;
    audit_cpl_check cpls;
    logic [NH_W-1:0] shadow[logic [83:0]];  // intended table at issue time: route -> next hop
    bit strict_same_nh;  // an insert that repeats a route's next hop must leave the epoch
    int unsigned same_pct = 15;

    function new(string name = "audit_route_status", bit strict = 0);
      super.new(name);
      strict_same_nh = strict;
      max_cycles = 600_000;
    endfunction

    // Next hops at the ends of the field as well (0 is a valid next hop of a route).
    function logic [NH_W-1:0] pick_nh();
      int unsigned pick = tb_rand(0, 9);
      if (pick == 0) return '0;
      if (pick == 1) return '1;
      return NH_W'(tb_rand(1, 20'hFFFFE));
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      env.keys.gen.bad_vrf_pct = 3;
    endfunction

    function logic [63:0] junk_prefix(bit af, int unsigned len);
      // bits past len are noise: the block must ignore them
      return prefix_mask(tb_rand64(), len) | (tb_rand64() & ~prefix_mask('1, len));
    endfunction

    function ilx_cmd issue_random(logic [VRF_W-1:0] vrfs[$]);
      int unsigned pick = tb_rand(0, 99);
      logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size() - 1)];
      bit af = 1'(tb_rand(0, 1));
      int unsigned len;
      logic [63:0] p;
      logic [83:0] k;
      logic [NH_W-1:0] nh = pick_nh();
      ilx_cmd c;
      if (pick < 25 || shadow.num() == 0) begin  // new route (or default)
        len = tb_chance(10) ? 0 : tb_rand(1, max_route_len(af));
        p = junk_prefix(af, len);
        c = env.host.insert(vrf, af, len, p, nh);
        env.keys.gen.add_target(vrf, af, len, p);
        shadow[ilx_ref_route::rkey(vrf, af, len, p)] = nh;
        return c;
      end
      // an existing route of the shadow
      begin
        int unsigned n = tb_rand(0, shadow.num() - 1);
        void'(shadow.first(k));
        repeat (n) void'(shadow.next(k));
        vrf = k[83:72];
        af = k[71];
        len = int'(k[70:64]);
        p = k[63:0] | (tb_rand64() & ~prefix_mask('1, len));
      end
      if (pick < 25 + same_pct) begin  // same next hop: REPLACED, no change
        c = env.host.insert(vrf, af, len, p, shadow[k]);
      end else if (pick < 50) begin  // new next hop: REPLACED, a change
        c = env.host.insert(vrf, af, len, p, nh);
        shadow[k] = nh;
      end else if (pick < 62) begin  // delete
        c = env.host.delete(vrf, af, len, p);
        shadow.delete(k);
      end else if (pick < 70) begin  // delete of a route just shorter or longer: absent
        int unsigned l2 = (len == max_route_len(af)) ? len - 1 : len + 1;
        if (!shadow.exists(ilx_ref_route::rkey(vrf, af, l2, p))) c = env.host.delete(vrf, af, l2, p);
        else c = env.host.delete(vrf, af, len, p ^ 64'h8000_0000_0000_0000);
      end else if (pick < 78) begin  // bad length
        c = env.host.insert(vrf, af, tb_rand(max_route_len(af) + 1, 127), p, nh);
      end else if (pick < 84) begin
        c = env.host.delete(vrf, af, tb_rand(max_route_len(af) + 1, 127), p);
      end else if (pick < 92) begin  // bad VRF
        if (TB_VRF_COUNT < 4096) c = env.host.insert(VRF_W'(tb_rand(TB_VRF_COUNT, 4095)), af, len, p, nh);
        else c = env.host.delete(vrf, af, len, p ^ 64'h4000_0000_0000_0000);
      end else if (pick < 96) begin  // flush of a table
        logic [83:0] doomed[$];
        c = env.host.flush(vrf, af, 1'(tb_rand(0, 1)), nh);
        foreach (shadow[j]) if (j[83:72] == vrf && j[71] == af) doomed.push_back(j);
        foreach (doomed[j]) shadow.delete(doomed[j]);
        if (c.default_valid) shadow[ilx_ref_route::rkey(vrf, af, 0, '0)] = nh;
      end else begin  // delete of the default
        c = env.host.delete(vrf, af, 0, tb_rand64());
        shadow.delete(ilx_ref_route::rkey(vrf, af, 0, '0));
      end
      return c;
    endfunction

    // A raw packet the framer rejects, between route commands: it belongs to neither class.
    function ilx_cmd issue_bad_packet();
      logic [AXIS_W-1:0] b = ilx_cmd_host::route_beat(OP_ROUTE_INSERT, '0, 0, 0, 8, '0, 20'h1);
      b[3:0] = 4'(tb_rand(12, 14));
      return env.host.packet('{b}, '{1'b1}, 1);
    endfunction

    virtual task run();
      logic [VRF_W-1:0] top = VRF_W'(TB_VRF_COUNT - 1);
      logic [VRF_W-1:0] vrfs[$];
      logic [31:0] ep;
      ilx_cmd burst[$];
      ilx_cmd bad[$];
      epoch_t running;
      epoch_t first;
      int unsigned n_same;
      int unsigned n_same_bumped;
      vrfs = '{0, top};
      env.keys.gen.vrfs = vrfs;
      // Keys at the VRF boundary: VRF_COUNT-1 is a table, VRF_COUNT and 4095 give bad_vrf.
      for (int i = 0; i < 40; i++) begin
        ilx_key_t k;
        k = ilx_key_gen::make_key(VRF_W'((i % 3 == 0) ? TB_VRF_COUNT - 1 :
                                         (i % 3 == 1) ? TB_VRF_COUNT % 4096 : 4095),
                                  1'(i % 2), tb_rand64());
        env.keys.gen.fill_acl(k);
        env.keys.gen.directed.push_back(k);
      end
      if (strict_same_nh) begin  // the short case: one route inserted twice with one next hop
        ilx_cmd c1, c2;
        env.insert(0, 0, 8, 64'h0A00_0000_0000_0000, 20'h00011, c1);
        env.insert(0, 0, 8, 64'h0A00_0000_0000_0000, 20'h00011, c2);
        env.wait_cycles(20);
        env.apb.rd(REG_EPOCH, ep);
        tb_info($sformatf("10.0.0.0/8 nh 11 twice: %s epoch %0d, %s epoch %0d, EPOCH %0d",
                          c1.status.name(), c1.epoch, c2.status.name(), c2.epoch, ep));
        if (c2.status != ST_REPLACED || c2.epoch != c1.epoch || epoch_t'(ep) != c1.epoch)
          tb_error("an insert that repeats a route and its next hop advanced the epoch");
        shadow[ilx_ref_route::rkey(0, 0, 8, 64'h0A00_0000_0000_0000)] = 20'h00011;
      end
      for (int round = 0; round < 4; round++) begin
        env.host.wait_idle();
        env.wait_cycles(100);
        env.apb.rd(REG_EPOCH, ep);
        running = epoch_t'(ep);
        first = running;
        burst.delete();
        bad.delete();
        for (int i = 0; i < 80; i++) begin
          burst.push_back(issue_random(vrfs));
          if (tb_chance(6)) bad.push_back(issue_bad_packet());
          if (tb_chance(30)) env.wait_cycles(tb_rand(1, 300));
        end
        env.host.wait_idle();
        foreach (burst[i]) begin
          ilx_cmd c = burst[i];
          bit same = !c.changed && c.opcode == OP_ROUTE_INSERT && c.status == ST_REPLACED;
          string how;
          if (c.changed) how = "changed";
          else how = "left";
          if (c.changed) running++;
          if (same) begin
            n_same++;
            if (c.epoch == running + 1) n_same_bumped++;
            if (!strict_same_nh && c.epoch == running + 1) running++;
          end
          if (c.epoch != running)
            tb_error($sformatf(
                     "%s: %s with epoch %0d, expected %0d (%s the table)",
                     c.describe(),
                     c.status.name(),
                     c.epoch,
                     running,
                     how
                     ));
          running = c.epoch;  // one mismatch is reported once
        end
        foreach (bad[i])
          if (bad[i].status != ST_BAD_COMMAND || bad[i].epoch < first || bad[i].epoch > running)
            tb_error($sformatf(
                     "%s: %s epoch %0d, expected BAD_COMMAND with an epoch in [%0d, %0d]",
                     bad[i].describe(),
                     bad[i].status.name(),
                     bad[i].epoch,
                     first,
                     running
                     ));
        env.apb.rd(REG_EPOCH, ep);
        if (epoch_t'(ep) != running)
          tb_error($sformatf("EPOCH %0d after the burst, the completions end at %0d", ep, running));
        settle(1500);
      end
      tb_info($sformatf("REPLACED with the same next hop: %0d, %0d of them advanced the epoch",
                        n_same, n_same_bumped));
      if (n_same == 0) tb_error("no insert repeated a route with its next hop");
      env.check_free_words("after the bursts");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_full_node: nodes with every internal-bitmap bit and every child. The IPv4 root of
  // VRF 0 holds all 126 prefixes of lengths 1..6 and a child under each of its 64 chunks; in
  // VRF_COUNT-1 an IPv6 level-9 node holds all 126 prefixes of lengths 55..60 and 64
  // children, and the level-10 node under its last chunk all 30 of lengths 61..64. VRF 1
  // holds the all-ones and all-zeros paths at every length of both families. Then deletes in
  // random order and flushes, FREE_WORDS against the layout model at each step.
  // ---------------------------------------------------------------------------------------
  class audit_full_node_test extends ilx_route_test;
    audit_port_check ports;
    audit_cpl_check cpls;
    typedef struct {
      logic [VRF_W-1:0] vrf;
      bit af;
      int unsigned len;
      logic [63:0] prefix;
    } route_t;
    route_t routes[$];
    ilx_cmd window[$];

    function new();
      super.new("audit_full_node");
      max_cycles = 1_500_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      env.keys.gen.random_pct = 30;
    endfunction

    task add(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix);
      route_t r;
      window.push_back(env.host.insert(vrf, af, len, prefix,
                                       tb_chance(10) ? '0 : NH_W'(tb_rand(1, 20'hFFFFF))));
      env.keys.gen.add_target(vrf, af, len, prefix);
      r.vrf = vrf;
      r.af = af;
      r.len = len;
      r.prefix = prefix_mask(prefix, len);
      if (!env.model.has_route(vrf, af, len, prefix)) routes.push_back(r);
      if (window.size() >= 6) env.host.wait_done(window.pop_front());
    endtask

    task drain_window();
      foreach (window[i]) env.host.wait_done(window[i]);
      window.delete();
    endtask

    virtual task run();
      logic [VRF_W-1:0] top = VRF_W'(TB_VRF_COUNT - 1);
      logic [63:0] path;
      ilx_cmd c;
      env.keys.gen.vrfs = '{0, 1, top};
      // IPv4 root of VRF 0: every prefix of lengths 1..6, one /12 under every chunk.
      for (int len = 1; len <= 6; len++)
        for (int r = 0; r < (1 << len); r++) add(0, 0, len, 64'(r) << (64 - len));
      for (int chunk = 0; chunk < 64; chunk++)
        add(0, 0, 12, (64'(chunk) << 58) | (64'(tb_rand(0, 63)) << 52));
      // IPv6 level 9 (bits 54..59) and level 10 (bits 60..63) in the top VRF.
      path = prefix_mask(tb_rand64(), 54);
      for (int j = 1; j <= 6; j++)
        for (int r = 0; r < (1 << j); r++) add(top, 1, 54 + j, path | (64'(r) << (10 - j)));
      for (int chunk = 0; chunk < 63; chunk++)
        add(top, 1, 64, path | (64'(chunk) << 4) | 64'(tb_rand(0, 15)));
      for (int j = 1; j <= 4; j++)
        for (int r = 0; r < (1 << j); r++) add(top, 1, 60 + j, path | (64'd63 << 4) | (64'(r) << (4 - j)));
      // All-ones and all-zeros paths in VRF 1.
      for (int af = 0; af < 2; af++)
        for (int len = 1; len <= int'(max_route_len(af)); len++) begin
          add(1, 1'(af), len, '1);
          add(1, 1'(af), len, '0);
        end
      drain_window();
      tb_info($sformatf("%0d routes loaded", routes.size()));
      settle(4000);
      env.check_free_words("full nodes loaded");
      // Half of the routes deleted in random order.
      for (int n = routes.size() / 2; n > 0; n--) begin
        int unsigned k = tb_rand(0, routes.size() - 1);
        window.push_back(env.host.delete(routes[k].vrf, routes[k].af, routes[k].len, routes[k].prefix));
        env.keys.gen.push_under(routes[k].vrf, routes[k].af, routes[k].len, routes[k].prefix, 2);
        routes.delete(k);
        if (window.size() >= 6) env.host.wait_done(window.pop_front());
      end
      drain_window();
      settle(3000);
      env.check_free_words("half deleted");
      env.flush(0, 0, 1, 20'h0F00F, c);
      env.flush(top, 1, 0, '0, c);
      env.flush(1, 0, 0, '0, c);
      env.flush(1, 1, 1, 20'h0F11F, c);
      settle(3000);
      env.check_free_words("flushed");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_cpl_hold: completions held at the port. IRQ_STATUS[2], CPL_COUNT and STATUS_COUNT
  // count a completion when it leaves (Registers), so nothing counts while they wait; the
  // command port back-pressures and loses nothing; irq_o rises within a few cycles of the
  // first error completion leaving and follows IRQ_ENABLE. CMD_COUNT counts every packet,
  // rejected ones too. Accesses at unaligned addresses or with partial strobes to W1C bits
  // get pslverr and change nothing.
  // ---------------------------------------------------------------------------------------
  class audit_cpl_hold_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;

    function new();
      super.new("audit_cpl_hold");
      max_cycles = 600_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
    endfunction

    task expect_err(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb, string what);
      logic [31:0] v;
      bit err;
      if (write) env.apb.write(addr, data, err, strb);
      else env.apb.read(addr, v, err);
      if (!err) tb_error($sformatf("%s (%03h): no pslverr", what, addr));
    endtask

    function ilx_cmd raw(logic [AXIS_W-1:0] beats[$], bit lasts[$]);
      return env.host.packet(beats, lasts, 1);
    endfunction

    // One command alone: its status, and whether it sets IRQ_STATUS[2] (then cleared).
    task irq_for(string what, ilx_cmd c, ilx_status_e want, bit sets);
      logic [31:0] v;
      acl.wait_cmd(c);
      env.wait_cycles(5);
      env.apb.rd(REG_IRQ_STATUS, v);
      if (c.status != want) tb_error($sformatf("%s: status %s, expected %s", what, c.status.name(), want.name()));
      if (v[2] != sets)
        tb_error($sformatf("%s: IRQ_STATUS[2] = %0d, expected %0d", what, v[2], sets));
      env.apb.wr(REG_IRQ_STATUS, 32'h4);
    endtask

    task check_counts(string where);
      int unsigned n_status[NUM_STATUS];
      foreach (n_status[s]) n_status[s] = 0;
      foreach (env.host.accepted[i])
        if (env.host.accepted[i].done && !env.host.accepted[i].aborted)
          n_status[env.host.accepted[i].status]++;
      expect_reg(env, REG_CMD_COUNT, 32'(env.host.n_accepted()), {"CMD_COUNT ", where});
      expect_reg(env, REG_CPL_COUNT, 32'(env.host.n_cmds_done), {"CPL_COUNT ", where});
      for (int s = 0; s < NUM_STATUS; s++)
        expect_reg(env, REG_STATUS_COUNT0 + 12'(4 * s), n_status[s],
                   $sformatf("STATUS_COUNT[%0d] %s", s, where));
    endtask

    virtual task run();
      logic [31:0] v;
      logic [AXIS_W-1:0] b, rb0, rb1;
      ilx_rule_t r;
      ilx_cmd held[$];
      ilx_cmd c;
      int unsigned n_flood = 120;
      int unsigned taken;
      env.keys.gen.vrfs = '{0};
      env.insert(0, 0, 8, 64'h0A00_0000_0000_0000, 20'h11, c);
      env.host.wait_idle();
      env.wait_cycles(100);
      check_counts("before the hold");
      // Unaligned addresses and partial strobes.
      env.apb.wr(REG_CTRL, 100);
      expect_err(0, 12'h001, 0, 4'h0, "read at byte 1 of ID");
      expect_err(0, 12'h026, 0, 4'h0, "read at byte 2 of STATUS");
      expect_err(0, 12'h103, 0, 4'h0, "read at byte 3 of FREE_WORDS[0]");
      expect_err(1, 12'h021, 32'd200, 4'hF, "write of CTRL at byte 1");
      expect_err(1, 12'h035, 32'h7, 4'hF, "write of IRQ_ENABLE at byte 1");
      expect_err(1, REG_CTRL, 32'd32, 4'h0, "write of CTRL with pstrb 0");
      expect_err(1, REG_IRQ_ENABLE, 32'h7, 4'h0, "write of IRQ_ENABLE with pstrb 0");
      expect_reg(env, REG_CTRL, 100, "CTRL after unaligned writes", 32'h1FF);
      expect_reg(env, REG_IRQ_ENABLE, 0, "IRQ_ENABLE after an unaligned write", 32'h7);
      env.apb.wr(REG_CTRL, TB_SLOT_RATIO);
      // Completions held: one of each outcome, then a flood of deletes behind them.
      env.host.cpl_hold = 1;
      env.apb.wr(REG_IRQ_ENABLE, 7);
      held.push_back(env.host.insert(0, 0, 16, 64'h0A01_0000_0000_0000, 20'h21));  // OK
      held.push_back(env.host.insert(0, 0, 8, 64'h0A00_0000_0000_0000, 20'h11));  // REPLACED, same
      held.push_back(env.host.delete(0, 1, 48, 64'h2001_0DB8_0000_0000));  // NOT_FOUND
      held.push_back(env.host.insert(0, 0, 40, '0, 20'h1));  // BAD_LENGTH
      held.push_back(env.host.insert(VRF_W'(TB_VRF_COUNT % 4096), 0, 8, '0, 20'h1));  // BAD_VRF
      b = ilx_cmd_host::route_beat(OP_ROUTE_INSERT, '0, 0, 0, 8, '0, 20'h1);
      b[3:0] = 4'hD;
      held.push_back(raw('{b}, '{1}));  // unknown opcode
      b[3:0] = OP_CONT;
      held.push_back(raw('{b, b}, '{0, 1}));  // stray continuations: one packet
      held.push_back(raw('{free_beat(ACL_POOL_RULE, 16, 2)}, '{1}));  // BAD_BLOCK
      held.push_back(raw('{alloc_beat(0, 7)}, '{1}));  // order 7: BAD_COMMAND
      r = '0;
      rule_beats(0, 0, r, rb0, rb1);
      held.push_back(raw('{rb0}, '{1}));  // rule write cut short
      held.push_back(raw('{alloc_beat(ACL_POOL_RULE, 0)}, '{1}));  // OK
      env.wait_cycles(3000);
      env.apb.rd(REG_IRQ_STATUS, v);
      if (v[2]) tb_error("IRQ_STATUS[2] set while every completion is still held");
      if (env.vif.irq !== 1'b0) tb_error("irq_o high while every completion is held");
      expect_reg(env, REG_CPL_COUNT, 0 + 32'(env.host.n_cmds_done), "CPL_COUNT with completions held");
      for (int s = 0; s < NUM_STATUS; s++)
        if (s != ST_OK)
          expect_reg(env, REG_STATUS_COUNT0 + 12'(4 * s), 0,
                     $sformatf("STATUS_COUNT[%0d] with completions held", s));
      for (int i = 0; i < int'(n_flood); i++)
        void'(env.host.delete(0, 0, 24, {8'd11, 16'(i), 40'h0}));
      env.wait_cycles(5000);
      taken = env.host.n_accepted();
      env.apb.rd(REG_STATUS, v);
      if (taken < held.size() + n_flood + 1 && v[3])
        tb_error("STATUS[3] (command path empty) set while the command port holds packets back");
      tb_info($sformatf("%0d of %0d packets taken with completions held", taken - 1,
                        held.size() + n_flood));
      if (env.host.n_cmds_done != 1) tb_error("a completion left while tready was held low");
      // Release: irq_o rises after the first error completion leaves.
      ports.arm_irq();
      env.host.cpl_hold = 0;
      env.host.wait_idle();
      env.wait_cycles(50);
      if (ports.t_err_cpl == 0) tb_error("no error completion seen");
      else if (ports.t_irq_high == 0) tb_error("irq_o never rose with IRQ_ENABLE 7");
      else if (ports.t_irq_high < ports.t_err_cpl + 1 || ports.t_irq_high > ports.t_err_cpl + 3)
        tb_error($sformatf(
                 "irq_o rose at cycle %0d, the first error completion left at %0d",
                 ports.t_irq_high,
                 ports.t_err_cpl
                 ));
      foreach (held[i]) tb_info($sformatf("held %s: %s", held[i].describe(), held[i].status.name()));
      if (held[1].status != ST_REPLACED || held[3].status != ST_BAD_LENGTH ||
          held[4].status != ST_BAD_VRF && TB_VRF_COUNT < 4096)
        tb_error("a held route command completed with the wrong status");
      for (int i = 5; i <= 9; i++)
        if (held[i].status != ((i == 7) ? ST_BAD_BLOCK : ST_BAD_COMMAND))
          tb_error($sformatf("%s: %s", held[i].describe(), held[i].status.name()));
      check_counts("after the release");
      expect_reg(env, REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after error completions", 32'h7);
      // Masking and W1C.
      env.apb.wr(REG_IRQ_ENABLE, 3);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b0) tb_error("irq_o high with the command error masked");
      env.apb.wr(REG_IRQ_ENABLE, 4);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with the command error enabled");
      expect_err(1, REG_IRQ_STATUS, 32'h4, 4'h1, "W1C of IRQ_STATUS with pstrb 0x1");
      expect_err(1, REG_IRQ_STATUS + 12'h1, 32'h4, 4'hF, "W1C of IRQ_STATUS at byte 1");
      expect_reg(env, REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after erroring W1C writes", 32'h7);
      env.apb.wr(REG_IRQ_STATUS, 32'h4);
      env.wait_cycles(3);
      if (env.vif.irq !== 1'b0) tb_error("irq_o high after the W1C");
      expect_reg(env, REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C", 32'h7);
      env.apb.wr(REG_IRQ_ENABLE, 0);
      // IRQ_STATUS[2] for each status alone: set from OUT_OF_MEMORY (3) up, not below.
      irq_for("NOT_FOUND", raw('{ilx_cmd_host::route_beat(OP_ROUTE_DELETE, '0, 0, 0, 20, '0, '0)},
                                '{1}), ST_NOT_FOUND, 0);
      irq_for("REPLACED", raw('{ilx_cmd_host::route_beat(OP_ROUTE_INSERT, '0, 0, 0, 8,
                                                          64'h0A00_0000_0000_0000, 20'h11)}, '{1}),
              ST_REPLACED, 0);
      irq_for("BAD_BLOCK", raw('{free_beat(ACL_POOL_RULE, 32, 1)}, '{1}), ST_BAD_BLOCK, 1);
      irq_for("BAD_COMMAND", raw('{alloc_beat(ACL_POOL_RULE, 7)}, '{1}), ST_BAD_COMMAND, 1);
      irq_for("BAD_VRF", raw('{ilx_cmd_host::route_beat(OP_ROUTE_INSERT, '0, VRF_W'('1), 0, 8, '0,
                                                         20'h1)}, '{1}),
              (TB_VRF_COUNT < 4096) ? ST_BAD_VRF : ST_OK, TB_VRF_COUNT < 4096);
      begin  // rule rows taken 64 at a time until OUT_OF_MEMORY
        int unsigned bases[$];
        for (int i = 0; i <= int'(TB_RULE_ROWS / 64); i++) begin
          c = raw('{alloc_beat(ACL_POOL_RULE, 6)}, '{1});
          acl.wait_cmd(c);
          if (c.status == ST_OK) bases.push_back(c.data);
          else break;
        end
        env.wait_cycles(5);
        env.apb.rd(REG_IRQ_STATUS, v);
        if (c.status != ST_OUT_OF_MEMORY) tb_error($sformatf("ACL_ALLOC past the pool: %s", c.status.name()));
        else if (!v[2]) tb_error("IRQ_STATUS[2] clear after an OUT_OF_MEMORY completion");
        env.apb.wr(REG_IRQ_STATUS, 32'h4);
        foreach (bases[i]) begin
          c = raw('{free_beat(ACL_POOL_RULE, bases[i], 6)}, '{1});
          acl.wait_cmd(c);
        end
      end
      // Free the row the held ALLOC took.
      if (held[10].status == ST_OK) begin
        c = env.host.packet('{free_beat(ACL_POOL_RULE, held[10].data, 0)}, '{1}, 1);
        acl.wait_cmd(c);
        if (c.status != ST_OK) tb_error($sformatf("ACL_FREE of the held ALLOC's row: %s", c.status.name()));
      end else tb_error($sformatf("held ACL_ALLOC: %s", held[10].status.name()));
      wait_for_quiet();
      expect_reg(env, reg_free_words(POOL_RULE), init_free_words(POOL_RULE), "FREE_WORDS[18]");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_acl_order: ACL commands pipelined with route commands. Within the ACL class
  // (ALLOC, FREE, FLIP) completions come in order; a command after a FLIP waits for the
  // flip's epoch, so its completion epoch is at least the flip's; flips carry rising
  // epochs; an ALLOC never hands out a block the host holds (ACL commands).
  // ---------------------------------------------------------------------------------------
  class audit_acl_order_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;
    int unsigned held[NUM_ACL_POOLS][int unsigned];  // base -> order

    function new(string name = "audit_acl_order");
      super.new(name);
      max_cycles = 800_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
    endfunction

    function bit overlaps(int unsigned pool, int unsigned base, int unsigned order);
      int unsigned blocks[int unsigned] = held[pool];
      foreach (blocks[b])
        if (b < base + (1 << order) && base < b + (1 << blocks[b])) return 1;
      return 0;
    endfunction

    virtual task run();
      ilx_rule_t rules[$];
      ilx_rule_t none[$];
      ilx_acl_root_t leaf, empty;
      ilx_status_e st;
      int unsigned row;
      ilx_cmd acl_cmds[$];
      ilx_cmd all_cmds[$];
      ilx_cmd seen_acl[$];
      ilx_cmd c;
      int unsigned fw[NUM_POOLS];
      int unsigned tables[4];
      tables = '{0, 1, TB_ACL_TABLES - 2, TB_ACL_TABLES - 1};  // the first and last tables
      env.keys.gen.vrfs = '{0, 1};
      // One bucket of rules for the leaf roots.
      make_rules(7, TB_RULES_PER_BUCKET, rules);
      foreach (rules[i]) rules[i].prio = PRIO_W'(100 + i);
      acl.alloc(ACL_POOL_RULE, 0, st, row);
      held[ACL_POOL_RULE][row] = 0;
      foreach (rules[i]) acl.write_rule(i, row, rules[i]);
      acl.wait_writes();
      leaf = '0;
      leaf.valid = 1;
      leaf.kind = ACL_KIND_LEAF;
      leaf.row = CUT_PTR_W'(row);
      empty = '0;
      empty.valid = 1;
      empty.kind = ACL_KIND_EMPTY;
      foreach (tables[t]) acl_keys.aim(tables[t], rules);
      for (int round = 0; round < 6; round++) begin
        acl_cmds.delete();
        all_cmds.delete();
        cpls.seen.delete();
        for (int i = 0; i < 24; i++) begin
          int unsigned pick = tb_rand(0, 99);
          if (pick < 35) begin
            c = env.host.packet('{alloc_beat(tb_rand(0, ACL_POOL_RULE), tb_rand(0, 3))}, '{1}, 0);
            acl_cmds.push_back(c);
          end else if (pick < 45) begin  // a block never allocated: BAD_BLOCK
            c = env.host.packet('{free_beat(CUT_LEVELS - 1, TB_CUT_DEPTH - 8, 3)}, '{1}, 1);
            acl_cmds.push_back(c);
          end else if (pick < 65) begin
            int unsigned t = tables[tb_rand(0, 3)];
            if (tb_chance(50)) begin
              leaf.default_action = ACTION_W'(16'hC000 + 16 * t + i);
              acl.flip(t, leaf, rules, c);
            end else begin
              empty.default_action = ACTION_W'(16'hE000 + 16 * t + i);
              acl.flip(t, empty, none, c);
            end
            acl_cmds.push_back(c);
          end else begin
            c = env.host.insert(VRF_W'(tb_rand(0, 1)), 0, 24, {8'd10, 8'(round), 8'(i), 40'h0},
                                NH_W'(tb_rand(1, 100)));
            env.keys.gen.add_target(c.vrf, 0, 24, c.prefix);
          end
          all_cmds.push_back(c);
          if (tb_chance(20)) env.wait_cycles(tb_rand(1, 100));
        end
        foreach (all_cmds[i]) acl.wait_cmd(all_cmds[i]);
        // ACL class order among the completions seen.
        seen_acl.delete();
        foreach (cpls.seen[i])
          foreach (acl_cmds[j])
            if (cpls.seen[i] == acl_cmds[j]) begin
              seen_acl.push_back(cpls.seen[i]);
              break;
            end
        foreach (seen_acl[i])
          if (seen_acl[i] != acl_cmds[i]) begin
            tb_error($sformatf(
                     "round %0d: ACL completion %0d is %s, issued %s there",
                     round,
                     i,
                     seen_acl[i].describe(),
                     acl_cmds[i].describe()
                     ));
            break;
          end
        // Epochs: flips rise, a later ACL command completes at or after the flip's epoch.
        begin
          epoch_t last_flip = 0;
          foreach (acl_cmds[i]) begin
            ilx_cmd a = acl_cmds[i];
            if (a.opcode == OP_ACL_FLIP) begin
              if (a.status != ST_OK) continue;
              if (a.epoch <= last_flip && last_flip != 0)
                tb_error($sformatf("%s: epoch %0d not above the previous flip's %0d", a.describe(),
                                   a.epoch, last_flip));
              last_flip = a.epoch;
            end else if (a.epoch < last_flip)
              tb_error($sformatf("%s: epoch %0d below the earlier flip's %0d", a.describe(), a.epoch,
                                 last_flip));
            if (a.opcode == OP_ACL_FREE && a.status != ST_BAD_BLOCK)
              tb_error($sformatf("%s: %s, expected BAD_BLOCK", a.describe(), a.status.name()));
            if (a.opcode == OP_ACL_ALLOC && a.status == ST_OK) begin
              int unsigned pool = a.beats[0][37:35];
              int unsigned order = a.beats[0][34:32];
              if (a.data % (1 << order) != 0 || overlaps(pool, a.data, order))
                tb_error($sformatf("%s: base %0d unaligned or overlapping a held block",
                                   a.describe(), a.data));
              held[pool][a.data] = order;
            end
          end
        end
        env.wait_cycles(500);
      end
      // Tables back to empty roots, then every block freed: FREE_WORDS as after init.
      foreach (tables[t]) begin
        acl.flip(tables[t], empty, none, c);
        acl.wait_cmd(c);
      end
      for (int p = 0; p < NUM_ACL_POOLS; p++) begin
        int unsigned blocks[int unsigned] = held[p];
        foreach (blocks[b]) begin
          c = env.host.packet('{free_beat(p, b, blocks[b])}, '{1}, 1);
          acl.wait_cmd(c);
          if (c.status != ST_OK)
            tb_error($sformatf("ACL_FREE pool %0d base %0d order %0d: %s", p, b, blocks[b],
                               c.status.name()));
        end
      end
      wait_for_quiet();
      env.read_free_words(fw);
      for (int p = POOL_CUT0; p < NUM_POOLS; p++)
        if (fw[p] != init_free_words(p))
          tb_error($sformatf("FREE_WORDS[%0d] = %0d after every block was freed, expected %0d", p,
                             fw[p], init_free_words(p)));
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_acl_edges: one hand-written bucket whose rules sit on the comparator edges (dst /128
  // and src /64 exact, /1, single-port and empty ranges at 0 and 0xFFFF, partial masks,
  // af_care, prio 0 and 0xFFF, an invalid rule with the best priority), with priority ties in
  // which the lower bank has the larger rule number. Keys are built on and just off each rule's
  // edges. Two tables share the bucket with their own default actions, a third has an empty
  // root; halfway the bucket is rewritten in a new row with the banks permuted and flipped in.
  // ---------------------------------------------------------------------------------------
  class edge_key_gen extends ilx_key_gen;
    ilx_rule_t rules[$];
    int unsigned tables[$];

    static function logic [15:0] pick_port(logic [15:0] lo, logic [15:0] hi);
      if (lo > hi) return 16'($urandom());
      case (tb_rand(0, 3))
        0: return lo;
        1: return hi;
        default: return 16'(tb_rand(lo, hi));
      endcase
    endfunction

    static function void apply(ref ilx_key_t k, input ilx_rule_t r);
      logic [127:0] m;
      if (r.af_care) k.af = r.af;
      m = top_mask(SRC_W, r.src_len);
      k.src = (r.src_prefix & m[63:0]) | (k.src & ~m[63:0]);
      m = top_mask(ADDR_W, r.dst_len);
      k.dst = (r.dst_prefix & m) | (k.dst & ~m);
      k.sport = pick_port(r.sport_lo, r.sport_hi);
      k.dport = pick_port(r.dport_lo, r.dport_hi);
      k.proto = (r.proto & r.proto_mask) | (k.proto & ~r.proto_mask);
      k.dscp = (r.dscp & r.dscp_mask) | (k.dscp & ~r.dscp_mask);
      k.tcp_flags = (r.tcp_flags & r.tcp_flags_mask) | (k.tcp_flags & ~r.tcp_flags_mask);
    endfunction

    // Step just outside one edge of the rule.
    static function void perturb(ref ilx_key_t k, input ilx_rule_t r);
      int unsigned b;
      case (tb_rand(0, 7))
        0: if (r.src_len != 0) k.src ^= 64'h1 << (64 - r.src_len);
        1: if (r.dst_len != 0) k.dst ^= 128'h1 << (128 - r.dst_len);
        2: k.sport = tb_chance(50) ? r.sport_lo - 16'h1 : r.sport_hi + 16'h1;
        3: k.dport = tb_chance(50) ? r.dport_lo - 16'h1 : r.dport_hi + 16'h1;
        4: if (r.proto_mask != 0) begin
          do b = tb_rand(0, 7); while (!r.proto_mask[b]);
          k.proto[b] = ~k.proto[b];
        end
        5: if (r.dscp_mask != 0) begin
          do b = tb_rand(0, 5); while (!r.dscp_mask[b]);
          k.dscp[b] = ~k.dscp[b];
        end
        6: if (r.tcp_flags_mask != 0) begin
          do b = tb_rand(0, 7); while (!r.tcp_flags_mask[b]);
          k.tcp_flags[b] = ~k.tcp_flags[b];
        end
        default: if (r.af_care) k.af = ~k.af;
      endcase
    endfunction

    virtual function void fill_acl(ref ilx_key_t k);
      super.fill_acl(k);
      if (tables.size() == 0 || !tb_chance(90)) return;
      k.acl_table = ACL_TABLE_W'(tables[tb_rand(0, tables.size() - 1)]);
      repeat (tb_rand(1, 3)) apply(k, rules[tb_rand(0, rules.size() - 1)]);
      if (tb_chance(40)) perturb(k, rules[tb_rand(0, rules.size() - 1)]);
    endfunction
  endclass

  class audit_acl_edges_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;
    edge_key_gen edge_keys;
    localparam int unsigned TABLE_A = 20;
    localparam int unsigned TABLE_B = 21;
    localparam int unsigned TABLE_EMPTY = 22;
    int unsigned wins[int unsigned];  // rule number -> results won
    int unsigned n_default;
    int unsigned n_rule0_hits;
    ilx_key_t key_of[logic [TAG_W-1:0]];

    function new();
      super.new("audit_acl_edges");
      max_cycles = 800_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      edge_keys = new();
      env.keys.gen = edge_keys;
      env.keys.gen.bad_vrf_pct = 5;  // the ACL half is answered for bad VRFs too
      env.sink.stall_pct = 30;
      env.sink.burst_max = 40;
    endfunction

    function ilx_rule_t open_rule();
      ilx_rule_t r = '0;
      r.valid = 1;
      r.sport_hi = '1;
      r.dport_hi = '1;
      return r;
    endfunction

    // The edge rules, in bank order for the first bucket.
    function void edge_rules(ref ilx_rule_t rules[$]);
      ilx_rule_t r;
      rules.delete();
      r = open_rule();  // invalid, best priority: never wins
      r.valid = 0;
      r.prio = 0;
      r.action = 16'hBAD0;
      r.rule_num = 11'h7FE;
      rules.push_back(r);
      r = open_rule();  // one IPv6 flow, /128 and /64 exact
      r.af_care = 1;
      r.af = 1;
      r.dst_prefix = {tb_rand64(), tb_rand64()};
      r.dst_len = 128;
      r.src_prefix = tb_rand64();
      r.src_len = 64;
      r.prio = 10;
      r.action = 16'hA001;
      r.rule_num = 1;
      rules.push_back(r);
      r = open_rule();  // single ports at both ends of the range
      r.sport_hi = 0;
      r.dport_lo = 16'hFFFF;
      r.prio = 20;
      r.action = 16'hA002;
      r.rule_num = 900;
      rules.push_back(r);
      r = open_rule();  // empty range: never matches
      r.sport_lo = 5;
      r.sport_hi = 4;
      r.prio = 0;
      r.action = 16'hA003;
      r.rule_num = 3;
      rules.push_back(r);
      r = open_rule();  // partial masks; ties bank 2 with a smaller rule number
      r.proto = 8'h06;
      r.proto_mask = 8'h0F;
      r.dscp = 6'h2A;
      r.dscp_mask = 6'h30;
      r.tcp_flags = 8'h12;
      r.tcp_flags_mask = 8'h12;
      r.prio = 20;
      r.action = 16'hA004;
      r.rule_num = 4;
      rules.push_back(r);
      r = open_rule();  // /1 prefixes, either family
      r.dst_prefix = 128'h1 << 127;
      r.dst_len = 1;
      r.src_prefix = '0;
      r.src_len = 1;
      r.prio = 40;
      r.action = 16'hA005;
      r.rule_num = 2000;
      rules.push_back(r);
      r = open_rule();  // every IPv6 key; ties bank 5 with a smaller rule number
      r.af_care = 1;
      r.af = 1;
      r.prio = 40;
      r.action = 16'h0000;  // a hit with action 0 and rule number 0
      r.rule_num = 0;
      rules.push_back(r);
      r = open_rule();  // worst priority, largest fields
      r.af_care = 1;
      r.af = 0;
      r.dport_lo = 1024;
      r.dport_hi = 16'hFFFE;
      r.prio = 12'hFFF;
      r.action = 16'hFFFF;
      r.rule_num = 11'h7FF;
      rules.push_back(r);
      while (rules.size() > TB_RULES_PER_BUCKET) void'(rules.pop_back());
    endfunction

    task load(ref ilx_rule_t rules[$], output int unsigned row);
      ilx_status_e st;
      acl.alloc(ACL_POOL_RULE, 0, st, row);
      if (st != ST_OK) tb_error($sformatf("ACL_ALLOC of a rule row: %s", st.name()));
      foreach (rules[b]) acl.write_rule(b, row, rules[b]);
      acl.wait_writes();
    endtask

    task flip_leaf(int unsigned table_id, int unsigned row, logic [ACTION_W-1:0] dflt,
                   ref ilx_rule_t rules[$]);
      ilx_acl_root_t root = '0;
      ilx_cmd c;
      root.valid = 1;
      root.kind = ACL_KIND_LEAF;
      root.row = CUT_PTR_W'(row);
      root.default_action = dflt;
      acl.flip(table_id, root, rules, c);  // rules in bank order: ties go to the lower bank
      acl.wait_cmd(c);
    endtask

    task count_wins();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_ni !== 1'b1) continue;
        if (env.vif.key_valid && env.vif.key_ready) key_of[env.vif.key.tag] = env.vif.key;
        if (env.vif.result_valid && env.vif.result_ready && key_of.exists(env.vif.result.tag)) begin
          ilx_result_t r = env.vif.result;
          int unsigned t = key_of[r.tag].acl_table;
          key_of.delete(r.tag);
          if (t != TABLE_A && t != TABLE_B) continue;
          if (r.acl_hit) wins[int'(r.acl_rule)]++;
          else n_default++;
          if (r.acl_hit && r.acl_rule == 0) n_rule0_hits++;
        end
      end
    endtask

    virtual task run();
      ilx_rule_t rules[$];
      ilx_rule_t permuted[$];
      ilx_rule_t none[$];
      ilx_acl_root_t root;
      int unsigned row, row2;
      int unsigned want[NUM_POOLS];
      ilx_cmd c;
      env.keys.gen.vrfs = '{0};
      env.insert(0, 0, 0, '0, 20'h00D0D, c);
      env.insert(0, 1, 1, 64'h8000_0000_0000_0000, 20'h00E0E, c);
      fork
        count_wins();
      join_none
      edge_rules(rules);
      edge_keys.rules = rules;
      edge_keys.tables = '{TABLE_A, TABLE_B, TABLE_EMPTY, 23};  // 23 is never flipped
      load(rules, row);
      flip_leaf(TABLE_A, row, 16'hD0D0, rules);
      flip_leaf(TABLE_B, row, 16'hD1D1, rules);
      root = '0;
      root.valid = 1;
      root.kind = ACL_KIND_EMPTY;
      root.default_action = 16'hE0E0;
      acl.flip(TABLE_EMPTY, root, none, c);
      acl.wait_cmd(c);
      env.wait_cycles(15_000);
      // The same rules in a new row, banks reversed: the tie winners swap.
      permuted.delete();
      for (int b = rules.size() - 1; b >= 0; b--) permuted.push_back(rules[b]);
      load(permuted, row2);
      flip_leaf(TABLE_A, row2, 16'hD2D2, permuted);
      env.wait_cycles(10_000);
      foreach (wins[n]) tb_info($sformatf("rule %0d won %0d", n, wins[n]));
      tb_info($sformatf("default action %0d", n_default));
      foreach (rules[b])
        if (rules[b].valid && rules[b].rule_num != 3 && !wins.exists(rules[b].rule_num))
          tb_error($sformatf("rule %0d (bank %0d) never won", rules[b].rule_num, b));
      if (wins.exists(3) || wins.exists(11'h7FE)) tb_error("an invalid or empty-range rule won");
      if (n_default == 0) tb_error("no key got the default action");
      if (n_rule0_hits == 0) tb_error("rule number 0 never won with acl_hit set");
      // Table B still on the first row; free the second after pointing A back.
      flip_leaf(TABLE_A, row, 16'hD3D3, rules);
      c = env.host.packet('{free_beat(ACL_POOL_RULE, row2, 0)}, '{1}, 0);
      acl.held_rows[ACL_POOL_RULE] -= 1;
      acl.wait_cmd(c);
      if (c.status != ST_OK) tb_error($sformatf("ACL_FREE of the second row: %s", c.status.name()));
      env.wait_cycles(3000);
      acl_free_prediction(want);
      expect_free_words_acl(want, "end");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_acl_cut_edges: a hand-built tree whose cuts take bits at the ends of their fields
  // (dst top 3 bits and low 2, src top 6 and low 4, sport and dport top bits, proto top 2,
  // dscp low 4, tcp_flags bits 0 and 7 as two fields), six cut levels along one spine, a leaf
  // off the spine at every level and a level-5 cut naming 64 buckets. Every rule fixes the cut
  // bits of its bucket's region, so the linear scan over the whole table is the answer. The
  // tree is then replaced by a second one in new blocks and the first freed, under lookups.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CUT_LEVEL_BITS[CUT_LEVELS] = '{4, 6, 6, 2, 6, 6};

  function automatic void set_cut_index(ref ilx_key_t k, input int unsigned level, int unsigned v);
    case (level)
      0: begin
        k.dst[127:125] = v[3:1];
        k.sport[15] = v[0];
      end
      1: k.src[63:58] = v[5:0];
      2: begin
        k.proto[7:6] = v[5:4];
        k.dscp[3:0] = v[3:0];
      end
      3: begin
        k.tcp_flags[0] = v[1];
        k.tcp_flags[7] = v[0];
      end
      4: k.dport[15:10] = v[5:0];
      default: begin
        k.dst[1:0] = v[5:4];
        k.src[3:0] = v[3:0];
      end
    endcase
  endfunction

  function automatic ilx_cut_node_t cut_node(int unsigned level, int unsigned child_base);
    ilx_cut_node_t n = '0;
    n.kind = ACL_KIND_CUT;
    n.child_base = CUT_PTR_W'(child_base);
    case (level)
      0: begin
        n.field_a = ACL_FIELD_DST; n.lsb_a = 125; n.nbits_a = 3;
        n.field_b = ACL_FIELD_SPORT; n.lsb_b = 15; n.nbits_b = 1;
      end
      1: begin
        n.field_a = ACL_FIELD_SRC; n.lsb_a = 58; n.nbits_a = 6;
      end
      2: begin
        n.field_a = ACL_FIELD_PROTO; n.lsb_a = 6; n.nbits_a = 2;
        n.field_b = ACL_FIELD_DSCP; n.lsb_b = 0; n.nbits_b = 4;
      end
      3: begin
        n.field_a = ACL_FIELD_FLAGS; n.lsb_a = 0; n.nbits_a = 1;
        n.field_b = ACL_FIELD_FLAGS; n.lsb_b = 7; n.nbits_b = 1;
      end
      4: begin
        n.field_a = ACL_FIELD_DPORT; n.lsb_a = 10; n.nbits_a = 6;
      end
      default: begin
        n.field_a = ACL_FIELD_DST; n.lsb_a = 0; n.nbits_a = 2;
        n.field_b = ACL_FIELD_SRC; n.lsb_b = 0; n.nbits_b = 4;
      end
    endcase
    return n;
  endfunction

  function automatic ilx_cut_node_t leaf_node(int unsigned bucket);
    ilx_cut_node_t n = '0;
    n.kind = ACL_KIND_LEAF;
    n.child_base = CUT_PTR_W'(bucket);
    return n;
  endfunction

  // One tree: the spine index and the leaf index off it at every level, its blocks, and its
  // rules bucket by bucket in bank order (ties go to the lower bank).
  class cut_tree;
    int unsigned spine[CUT_LEVELS];
    int unsigned off[CUT_LEVELS];  // leaf to its own bucket (level 5: buckets with rules)
    int unsigned deep_used[$];  // level-5 indices whose buckets hold rules
    int unsigned node_base[CUT_LEVELS];  // row of the spine node at each level
    int unsigned child_base[CUT_LEVELS];  // block of each spine node's children
    int unsigned off_bucket[CUT_LEVELS - 1];
    int unsigned deep_base;  // 64 bucket rows named by the level-5 cut
    int unsigned none_bucket;  // rows of no rule: every other child
    acl_held_block_t blocks[$];
    ilx_rule_t rules[$];
    ilx_rule_t by_bucket[int unsigned][$];
    int unsigned next_rule_num;

    function new(int unsigned first_rule_num);
      next_rule_num = first_rule_num;
      for (int l = 0; l < CUT_LEVELS; l++) begin
        spine[l] = tb_rand(0, (1 << CUT_LEVEL_BITS[l]) - 1);
        do off[l] = tb_rand(0, (1 << CUT_LEVEL_BITS[l]) - 1); while (off[l] == spine[l]);
      end
      for (int i = 0; i < 8; i++) deep_used.push_back(tb_rand(0, 63));
    endfunction

    // A rule that fixes the cut bits of levels 0..level to path values (the spine above,
    // `idx` at `level`), and tightens other fields at random.
    function ilx_rule_t region_rule(int unsigned level, int unsigned idx, int unsigned prio_max);
      ilx_rule_t r = '0;
      int unsigned v[CUT_LEVELS];
      logic [15:0] lo, hi;
      for (int l = 0; l < CUT_LEVELS; l++) v[l] = (l < int'(level)) ? spine[l] : idx;
      r.valid = 1;
      r.af_care = tb_chance(20);
      r.af = 1'(tb_rand(0, 1));
      // dst: top 3 bits, and at level 5 the whole address (low 2 bits fixed)
      r.dst_prefix = {tb_rand64(), tb_rand64()};
      r.dst_prefix[127:125] = v[0][3:1];
      r.dst_len = 8'(3 + tb_rand(0, 30));
      // sport: inside the half its top bit names
      lo = {v[0][0], 15'(tb_rand(0, 16'h7FFF))};
      hi = {v[0][0], 15'(tb_rand(lo[14:0], 16'h7FFF))};
      if (tb_chance(30)) begin
        lo[14:0] = '0;
        hi[14:0] = '1;
      end
      r.sport_lo = lo;
      r.sport_hi = hi;
      r.dport_hi = '1;
      if (tb_chance(30)) begin
        r.dport_lo = 16'(tb_rand(0, 16'hFFFF));
        r.dport_hi = 16'(tb_rand(r.dport_lo, 16'hFFFF));
      end
      if (level >= 1) begin
        r.src_prefix = tb_rand64();
        r.src_prefix[63:58] = v[1][5:0];
        r.src_len = 7'(6 + tb_rand(0, 20));
      end
      if (level >= 2) begin
        r.proto = 8'($urandom());
        r.proto[7:6] = v[2][5:4];
        r.proto_mask = 8'hC0 | (tb_chance(30) ? 8'($urandom()) : 8'h0);
        r.dscp = 6'($urandom());
        r.dscp[3:0] = v[2][3:0];
        r.dscp_mask = 6'h0F | (tb_chance(30) ? 6'($urandom()) : 6'h0);
      end
      if (level >= 3) begin
        r.tcp_flags = 8'($urandom());
        r.tcp_flags[0] = v[3][1];
        r.tcp_flags[7] = v[3][0];
        r.tcp_flags_mask = 8'h81 | (tb_chance(20) ? 8'($urandom()) : 8'h0);
      end
      if (level >= 4) begin  // dport inside the 1K block its top 6 bits name
        lo = {v[4][5:0], 10'(tb_rand(0, 1023))};
        hi = {v[4][5:0], 10'(tb_rand(lo[9:0], 1023))};
        if (tb_chance(30)) begin
          lo[9:0] = '0;
          hi[9:0] = '1;
        end
        r.dport_lo = lo;
        r.dport_hi = hi;
      end
      if (level >= 5) begin  // one address pair: low bits of dst and src fixed
        r.dst_prefix[1:0] = v[5][5:4];
        r.dst_len = 128;
        r.src_prefix[3:0] = v[5][3:0];
        r.src_len = 64;
      end
      r.prio = PRIO_W'(tb_rand(0, prio_max));  // small range: ties are common
      r.action = ACTION_W'($urandom());
      r.rule_num = RULE_NUM_W'(next_rule_num++);
      return r;
    endfunction

    function void make_rules();
      rules.delete();
      by_bucket.delete();
      for (int l = 0; l < CUT_LEVELS - 1; l++)
        for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++) begin
          by_bucket[l].push_back(region_rule(l, off[l], 20));
          rules.push_back(by_bucket[l][$]);
        end
      foreach (deep_used[i]) begin
        if (by_bucket.exists(100 + deep_used[i])) continue;
        for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++) begin
          by_bucket[100 + deep_used[i]].push_back(region_rule(5, deep_used[i], 20));
          rules.push_back(by_bucket[100 + deep_used[i]][$]);
        end
      end
    endfunction

    // A key in a region of the tree: cut bits on the path to a random bucket, then often
    // inside one of its rules, sometimes nudged off an edge.
    function void key_in(ref ilx_key_t k);
      int unsigned depth = tb_rand(0, CUT_LEVELS - 1);  // level of the last cut set
      int unsigned last = 0;
      for (int l = 0; l < CUT_LEVELS; l++) begin
        if (l < int'(depth)) set_cut_index(k, l, spine[l]);
        else if (l == int'(depth)) begin
          if (depth == CUT_LEVELS - 1) last = tb_chance(80) ? deep_used[tb_rand(0, 7)] : tb_rand(0, 63);
          else last = tb_chance(70) ? off[l] : tb_rand(0, (1 << CUT_LEVEL_BITS[l]) - 1);
          set_cut_index(k, l, last);
        end
      end
      if (depth < CUT_LEVELS - 1 && last == off[depth] && tb_chance(70))
        edge_key_gen::apply(k, by_bucket[depth][tb_rand(0, by_bucket[depth].size() - 1)]);
      if (depth == CUT_LEVELS - 1 && by_bucket.exists(100 + last) && tb_chance(80))
        edge_key_gen::apply(k, by_bucket[100 + last][tb_rand(0, by_bucket[100 + last].size() - 1)]);
      if (tb_chance(25)) edge_key_gen::perturb(k, rules[tb_rand(0, rules.size() - 1)]);
    endfunction
  endclass

  class cut_key_gen extends ilx_key_gen;
    cut_tree trees[$];
    int unsigned table_id;

    virtual function void fill_acl(ref ilx_key_t k);
      super.fill_acl(k);
      if (trees.size() == 0 || !tb_chance(90)) return;
      k.acl_table = ACL_TABLE_W'(table_id);
      trees[tb_rand(0, trees.size() - 1)].key_in(k);
    endfunction
  endclass

  class audit_acl_cut_edges_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;
    cut_key_gen cut_keys;
    localparam int unsigned TABLE_ID = 30;

    function new();
      super.new("audit_acl_cut_edges");
      max_cycles = 1_500_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      cut_keys = new();
      cut_keys.table_id = TABLE_ID;
      env.keys.gen = cut_keys;
      env.sink.stall_pct = 20;
      env.sink.burst_max = 16;
      env.host.cmd_gap_pct = 25;  // idle cycles between beats, inside rule writes too
    endfunction

    task take(int unsigned pool, int unsigned order, cut_tree t, output int unsigned base);
      ilx_status_e st;
      acl.alloc(pool, order, st, base);
      if (st != ST_OK) tb_error($sformatf("ACL_ALLOC pool %0d order %0d: %s", pool, order, st.name()));
      t.blocks.push_back('{pool: pool, base: base, order: order});
    endtask

    // Allocate, write every node and rule row of the tree, flip it in.
    task build(cut_tree t, logic [ACTION_W-1:0] dflt, output ilx_cmd flip_cmd);
      ilx_rule_t invalid = '0;
      ilx_acl_root_t root = '0;
      int unsigned base;
      t.make_rules();
      take(ACL_POOL_RULE, 0, t, t.none_bucket);
      take(ACL_POOL_RULE, 6, t, t.deep_base);
      for (int l = 0; l < CUT_LEVELS - 1; l++) take(ACL_POOL_RULE, 0, t, t.off_bucket[l]);
      take(0, 0, t, t.node_base[0]);
      for (int l = 0; l < CUT_LEVELS - 1; l++) begin
        take(l + 1, CUT_LEVEL_BITS[l], t, t.child_base[l]);
        t.node_base[l+1] = t.child_base[l] | t.spine[l];
      end
      t.child_base[CUT_LEVELS-1] = t.deep_base;
      // rule rows: the empty bucket, the leaf buckets, the 64 named by the level-5 cut (banks
      // interleaved so that every bank's staging queue is fed)
      for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++) acl.write_rule(b, t.none_bucket, invalid);
      for (int l = 0; l < CUT_LEVELS - 1; l++)
        for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++)
          acl.write_rule(b, t.off_bucket[l], t.by_bucket[l][b]);
      for (int i = 0; i < 64; i++)
        for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++)
          acl.write_rule(b, t.deep_base + i, t.by_bucket.exists(100 + i) ? t.by_bucket[100 + i][b] : invalid);
      // cut rows: the spine node and its children at every level
      for (int l = 0; l < CUT_LEVELS; l++) begin
        acl.write_node(l, t.node_base[l], cut_node(l, t.child_base[l]));
        if (l == CUT_LEVELS - 1) break;
        for (int i = 0; i < (1 << CUT_LEVEL_BITS[l]); i++) begin
          if (i == int'(t.spine[l])) continue;
          acl.write_node(l + 1, t.child_base[l] | i,
                         leaf_node(i == int'(t.off[l]) ? t.off_bucket[l] : t.none_bucket));
        end
      end
      root.valid = 1;
      root.kind = ACL_KIND_CUT;
      root.row = CUT_PTR_W'(t.node_base[0]);
      root.default_action = dflt;
      acl.flip(TABLE_ID, root, t.rules, flip_cmd);
      acl.wait_cmd(flip_cmd);
      acl.wait_writes();
      if (flip_cmd.status != ST_OK) tb_error($sformatf("flip of the cut tree: %s", flip_cmd.status.name()));
    endtask

    virtual task run();
      cut_tree first, second;
      ilx_cmd fc;
      int unsigned want[NUM_POOLS];
      env.keys.gen.vrfs = '{0};
      first = new(1);
      build(first, 16'hDEF0, fc);
      cut_keys.trees.push_back(first);
      tb_info($sformatf("first tree live at epoch %0d: %0d rules", fc.epoch, first.rules.size()));
      env.wait_cycles(15_000);
      second = new(1000);
      cut_keys.trees.push_back(second);  // keys meet both trees' regions across the flip
      build(second, 16'hDEF1, fc);
      acl.free_blocks(first.blocks);
      tb_info($sformatf("second tree live at epoch %0d", fc.epoch));
      env.wait_cycles(15_000);
      tb_info($sformatf("ACL results checked %0d, hits %0d", acl_check.n_checked, acl_check.n_hits));
      if (acl_check.n_hits < 2000) tb_error("too few ACL hits checked");
      acl_free_prediction(want);
      expect_free_words_acl(want, "after the second tree");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_acl_rewrite: several writes to one rule row and one cut row outstanding at once
  // (up to ACL_STAGE_DEPTH per bank), then a flip that waits for them: the last write of each
  // word is the one in memory (ACL commands take effect in order). Two rows alternate, so
  // the rows written are never the live ones. Idle cycles between command beats (inside the
  // two-beat rule writes too) and completion backpressure.
  // ---------------------------------------------------------------------------------------
  class audit_acl_rewrite_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;
    localparam int unsigned TABLE_ID = 40;

    function new();
      super.new("audit_acl_rewrite");
      max_cycles = 1_500_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      env.host.cmd_gap_pct = 40;
      env.host.cpl_stall_pct = 30;
    endfunction

    virtual task run();
      int unsigned row[2];
      int unsigned cut_row[2];
      int unsigned leaf_rows[2];  // level-1 leaves under each cut row
      ilx_status_e st;
      ilx_rule_t final_rules[$];
      ilx_cmd fc;
      env.keys.gen.vrfs = '{0};
      for (int i = 0; i < 2; i++) begin
        acl.alloc(ACL_POOL_RULE, 0, st, row[i]);
        acl.alloc(0, 0, st, cut_row[i]);
        acl.alloc(1, 1, st, leaf_rows[i]);
      end
      for (int round = 0; round < 24; round++) begin
        int unsigned side = round % 2;
        ilx_rule_t tries[$];
        ilx_acl_root_t root = '0;
        ilx_cut_node_t n;
        make_rules(500 + round, TB_RULES_PER_BUCKET * TB_ACL_STAGE_DEPTH, tries);
        final_rules.delete();
        // Rule words: ACL_STAGE_DEPTH versions per bank back to back, the last one kept.
        for (int v = 0; v < int'(TB_ACL_STAGE_DEPTH); v++)
          for (int b = 0; b < int'(TB_RULES_PER_BUCKET); b++) begin
            ilx_rule_t r = tries[v * TB_RULES_PER_BUCKET + b];
            r.prio = PRIO_W'(tb_rand(0, 30));
            r.rule_num = RULE_NUM_W'(100 * v + b);
            if (tb_chance(15)) r.valid = 0;
            acl.write_rule(b, row[side], r);
            if (v == TB_ACL_STAGE_DEPTH - 1) final_rules.push_back(r);
          end
        // Cut words: a first version aimed at a wrong child block, then leaves both ways and
        // the real cut (on sport bit 15), all outstanding together.
        n = cut_node(0, 0);
        n.field_a = ACL_FIELD_SPORT;
        n.lsb_a = 15;
        n.nbits_a = 1;
        n.field_b = ACL_FIELD_DST;
        n.lsb_b = 0;
        n.nbits_b = 0;
        n.child_base = CUT_PTR_W'(leaf_rows[1 - side]);
        acl.write_node(0, cut_row[side], n);
        acl.write_node(1, leaf_rows[side], leaf_node(row[1 - side]));
        acl.write_node(1, leaf_rows[side], leaf_node(row[side]));
        acl.write_node(1, leaf_rows[side] + 1, leaf_node(row[side]));
        n.child_base = CUT_PTR_W'(leaf_rows[side]);
        acl.write_node(0, cut_row[side], n);
        root.valid = 1;
        root.kind = (round % 4 < 2) ? ACL_KIND_LEAF : ACL_KIND_CUT;
        root.row = CUT_PTR_W'((root.kind == ACL_KIND_LEAF) ? row[side] : cut_row[side]);
        root.default_action = ACTION_W'(16'hF000 + round);
        acl_keys.aim(TABLE_ID, final_rules);
        acl.flip(TABLE_ID, root, final_rules, fc);
        acl.wait_cmd(fc);
        acl.wait_writes();
        env.wait_cycles(tb_rand(1500, 3000));
      end
      if (acl_check.n_hits < 1000) tb_error("too few ACL hits checked");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_acl_top_rows: the last rows of the ACL memories in use. A pool is allocated in
  // 64-row blocks to OUT_OF_MEMORY and only its top block kept: a bucket at row RULE_ROWS-1,
  // a level-0 cut at row CUT_DEPTH-1 whose children are the last two rows of cut bank 1, and
  // tables 0 and 63 (the first and last) pointing at them.
  // ---------------------------------------------------------------------------------------
  class audit_acl_top_rows_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;

    function new();
      super.new("audit_acl_top_rows");
      max_cycles = 1_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
    endfunction

    // Base of the highest 64-row block of a pool; the others are freed again.
    task top_block(int unsigned pool, output int unsigned top);
      ilx_status_e st;
      int unsigned base;
      int unsigned bases[$];
      top = 0;
      forever begin
        acl.alloc(pool, 6, st, base);
        if (st != ST_OK) break;
        bases.push_back(base);
        if (base >= top) top = base;
      end
      if (bases.size() == 0) tb_error($sformatf("pool %0d: no 64-row block", pool));
      foreach (bases[i])
        if (bases[i] != top) begin
          ilx_cmd c;
          acl.free(pool, bases[i], 6, c);
          acl.wait_cmd(c);
          if (c.status != ST_OK) tb_error($sformatf("ACL_FREE pool %0d base %0d: %s", pool, bases[i], c.status.name()));
        end
      tb_info($sformatf("pool %0d: top block at %0d", pool, top));
    endtask

    virtual task run();
      int unsigned rule_top, cut0_top, cut1_top;
      int unsigned bucket, cut_row;
      ilx_rule_t rules[$];
      ilx_rule_t none[$];
      ilx_acl_root_t root;
      ilx_cut_node_t n;
      ilx_cmd c;
      int unsigned want[NUM_POOLS];
      env.keys.gen.vrfs = '{0};
      top_block(ACL_POOL_RULE, rule_top);
      top_block(0, cut0_top);
      top_block(1, cut1_top);
      bucket = rule_top + 63;
      cut_row = cut0_top + 63;
      if (bucket != TB_RULE_ROWS - 1 || cut_row != TB_CUT_DEPTH - 1 || cut1_top + 63 != TB_CUT_DEPTH - 1)
        tb_error($sformatf("top blocks end at %0d, %0d and %0d", bucket, cut_row, cut1_top + 63));
      make_rules(77, TB_RULES_PER_BUCKET, rules);
      foreach (rules[b]) begin
        rules[b].prio = PRIO_W'(tb_rand(0, 9));
        acl.write_rule(b, bucket, rules[b]);
      end
      n = cut_node(0, cut1_top + 62);
      n.field_a = ACL_FIELD_SPORT;
      n.lsb_a = 15;
      n.nbits_a = 1;
      n.field_b = ACL_FIELD_DST;
      n.lsb_b = 0;
      n.nbits_b = 0;
      acl.write_node(0, cut_row, n);
      acl.write_node(1, cut1_top + 62, leaf_node(bucket));
      acl.write_node(1, cut1_top + 63, leaf_node(bucket));
      acl.wait_writes();
      root = '0;
      root.valid = 1;
      root.kind = ACL_KIND_LEAF;
      root.row = CUT_PTR_W'(bucket);
      root.default_action = 16'h0A0A;
      acl.flip(0, root, rules, c);
      acl.wait_cmd(c);
      root.kind = ACL_KIND_CUT;
      root.row = CUT_PTR_W'(cut_row);
      root.default_action = 16'h3F3F;
      acl.flip(ACL_TABLE_W'(TB_ACL_TABLES - 1), root, rules, c);
      acl.wait_cmd(c);
      acl_keys.aim(0, rules);
      acl_keys.aim(TB_ACL_TABLES - 1, rules);
      env.wait_cycles(20_000);
      if (acl_check.n_hits < 1000) tb_error("too few ACL hits checked");
      // Tables back to empty roots, blocks returned.
      root.kind = ACL_KIND_EMPTY;
      acl.flip(0, root, none, c);
      acl.wait_cmd(c);
      acl.flip(ACL_TABLE_W'(TB_ACL_TABLES - 1), root, none, c);
      acl.wait_cmd(c);
      acl.free(ACL_POOL_RULE, rule_top, 6, c);
      acl.wait_cmd(c);
      acl.free(0, cut0_top, 6, c);
      acl.wait_cmd(c);
      acl.free(1, cut1_top, 6, c);
      acl.wait_cmd(c);
      env.wait_cycles(2000);
      acl_free_prediction(want);
      expect_free_words_acl(want, "top blocks freed");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_acl_stall: hitless ACL replacement with keys offered every cycle and heavy, bursty
  // backpressure on the result port (half the cycles, bursts up to 64), route commands in
  // flight, keys with bad VRFs, two tables replaced in turn, the old tree's rows reallocated
  // and scribbled right behind each flip.
  // ---------------------------------------------------------------------------------------
  class audit_acl_stall_test extends acl_replace_test;
    audit_port_check ports;
    audit_cpl_check cpls;

    function new();
      super.new("audit_acl_stall");
      max_cycles = 3_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      env.sink.stall_pct = 50;
      env.sink.burst_max = 64;
      env.keys.gen.bad_vrf_pct = 3;
    endfunction

    virtual task run();
      ilx_rule_t rules[$];
      acl_held_block_t filler[$];
      ilx_status_e st;
      ilx_cmd fc;
      ilx_cmd c;
      ilx_cmd route_cmds[$];
      int unsigned want[NUM_POOLS];
      env.keys.gen.vrfs = '{0, 1};
      for (int i = 0; i < 10; i++)
        env.insert(VRF_W'(i % 2), i[0], i[0] ? 48 : 24, tb_rand64(), NH_W'(tb_rand(1, 20'hFFFFF)), c);
      for (int round = 0; round < 4; round++) begin
        int unsigned table_id = round % 2;
        make_rules(3000 + round, 768, rules);
        acl_keys.aim(table_id, rules);
        if (round >= 2) begin
          squeeze(rules, filler);
          acl.scribble_rows = 16;
        end
        route_cmds.delete();
        for (int i = 0; i < 8; i++) begin
          bit af = 1'(tb_rand(0, 1));
          logic [63:0] p = tb_rand64();
          route_cmds.push_back(env.host.insert(VRF_W'(tb_rand(0, 1)), af, af ? 48 : 24, p,
                                               NH_W'(tb_rand(1, 20'hFFFFF))));
          env.keys.gen.add_target(route_cmds[$].vrf, af, af ? 48 : 24, p);
        end
        acl.replace(table_id, rules, 16'(16'hB000 + round), st, fc);
        if (st == ST_OUT_OF_MEMORY && filler.size() != 0) begin
          tb_info("squeezed pool too fragmented for the new tree; retrying without filler");
          acl.scribble_rows = 0;
          acl.free_blocks(filler);
          filler.delete();
          acl.replace(table_id, rules, 16'(16'hB000 + round), st, fc);
        end
        if (st != ST_OK) tb_error($sformatf("round %0d: replacement failed with %s", round, st.name()));
        tb_info($sformatf("round %0d: table %0d flipped at epoch %0d, scribbled %0d rows", round,
                          table_id, fc.epoch, acl.scribbled.size()));
        foreach (route_cmds[i]) env.host.wait_done(route_cmds[i]);
        if (acl.scribbled.size() != 0) acl.free_blocks(acl.scribbled);
        acl.scribbled.delete();
        if (filler.size() != 0) acl.free_blocks(filler);
        filler.delete();
        env.wait_cycles(2000);
        acl_free_prediction(want);
        expect_free_words_acl(want, $sformatf("after replacement %0d", round));
      end
      if (acl_check.n_hits < 1000) tb_error("too few ACL hits checked");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_reset_mid: reset (a) with ACL writes staged and a flip queued, (b) between the two
  // beats of an ACL_WRITE_RULE packet, (c) with completions and results held at the ports,
  // and once by a pulse shorter than a clock cycle. After each: the registers read their reset
  // values even where software had changed them (CTRL, IRQ_ENABLE, IRQ_STATUS, EPOCH,
  // counters, logs, FREE_WORDS), nothing from before the reset
  // leaves the block, every ACL table reads invalid and every route table empty, and the next
  // two-beat packet is framed normally (Reset and init, Registers).
  // ---------------------------------------------------------------------------------------
  class audit_reset_mid_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;

    function new(string name = "audit_reset_mid");
      super.new(name);
      max_cycles = 2_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
    endfunction

    task dirty_state();
      ilx_rule_t rules[$];
      ilx_status_e st;
      ilx_cmd fc, c;
      make_rules(40, 200, rules);
      acl.replace(0, rules, 16'hAA00, st, fc);
      acl_keys.aim(0, rules);
      for (int i = 0; i < 12; i++)
        env.insert(VRF_W'(i % 3), i[0], i[0] ? 40 : 20, tb_rand64(), NH_W'(tb_rand(1, 9999)), c);
      env.insert(0, 0, 33, '0, 20'h1, c);  // BAD_LENGTH: IRQ_STATUS[2]
      env.apb.wr(REG_CTRL, 200);
      env.apb.wr(REG_IRQ_ENABLE, 7);
      env.wait_cycles(50);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with a command error enabled");
    endtask

    task after_reset(int unsigned round);
      int unsigned fw[NUM_POOLS];
      string where = $sformatf("after reset %0d", round);
      env.sink.hold = 0;
      env.host.cpl_hold = 0;
      env.host.cmd_gap_pct = 0;
      acl.on_reset();
      acl.images.delete();
      acl.roots.delete();
      acl.scribbled.delete();
      acl.flip_table.delete();
      acl.flip_rules.delete();
      acl.flip_default.delete();
      acl.flip_valid.delete();
      acl_model.reset(0);
      env.wait_init();
      if (env.vif.irq !== 1'b0) tb_error({"irq_o high ", where});
      expect_reg(env, REG_CTRL, TB_SLOT_RATIO, {"CTRL ", where}, 32'h1FF);
      expect_reg(env, REG_IRQ_ENABLE, 0, {"IRQ_ENABLE ", where}, 32'h7);
      expect_reg(env, REG_IRQ_STATUS, 0, {"IRQ_STATUS ", where}, 32'h7);
      expect_reg(env, REG_EPOCH, 0, {"EPOCH ", where});
      expect_reg(env, REG_STATUS, 32'h9, {"STATUS ", where}, 32'hF);
      expect_reg(env, ADDR_ECC_CE_STATUS, 0, {"ECC_CE_STATUS ", where}, 32'h11F);
      expect_reg(env, ADDR_ECC_UE_STATUS, 0, {"ECC_UE_STATUS ", where}, 32'h11F);
      expect_reg(env, REG_CPL_COUNT, 0, {"CPL_COUNT ", where});
      expect_reg(env, REG_CMD_COUNT, 0, {"CMD_COUNT ", where});
      expect_reg(env, REG_KEY_COUNT, 0, {"KEY_COUNT ", where});
      expect_reg(env, REG_RESULT_COUNT, 0, {"RESULT_COUNT ", where});
      for (int st = 0; st < NUM_STATUS; st++)
        expect_reg(env, REG_STATUS_COUNT0 + 12'(4 * st), 0, $sformatf("STATUS_COUNT[%0d] %s", st, where));
      env.read_free_words(fw);
      for (int p = 0; p < NUM_POOLS; p++)
        if (fw[p] != init_free_words(p))
          tb_error($sformatf("FREE_WORDS[%0d] = %0d %s, expected %0d", p, fw[p], where,
                             init_free_words(p)));
      // Keys at the old tables and routes: invalid and empty now (the scoreboard checks).
      env.wait_cycles(2000);
    endtask

    virtual task run();
      ilx_rule_t rules[$];
      ilx_rule_t few_rules[$];
      ilx_status_e st;
      ilx_cmd fc, c;
      int unsigned base;
      logic [AXIS_W-1:0] rb0, rb1;
      env.keys.gen.vrfs = '{0, 1, 2};
      for (int round = 0; round < 3; round++) begin
        dirty_state();
        case (round)
          0: begin  // writes staged, a flip queued behind them
            ilx_acl_root_t root = '0;
            make_rules(41, 8, few_rules);
            acl.alloc(ACL_POOL_RULE, 0, st, base);
            for (int rep = 0; rep < int'(TB_ACL_STAGE_DEPTH); rep++)
              foreach (few_rules[b]) acl.write_rule(b, base, few_rules[b]);
            root.valid = 1;
            root.kind = ACL_KIND_LEAF;
            root.row = CUT_PTR_W'(base);
            acl.flip(5, root, few_rules, fc);
            void'(env.host.insert(0, 0, 24, 64'h0A0B_0C00_0000_0000, 20'h77));
            env.wait_cycles(tb_rand(1, 60));
          end
          1: begin  // between the beats of a rule write
            ilx_rule_t r = '0;
            rule_beats(0, 0, r, rb0, rb1);
            c = env.host.packet('{rb0, rb1}, '{0, 1}, 1);
            // Beat 0 on the bus, not yet taken: from now on no beat is offered, so beat 1
            // never follows it.
            while (!(env.host.cur == c && env.host.cur_valid && env.host.cur_beat == 0))
              @(posedge env.vif.clk);
            env.host.cmd_gap_pct = 100;
            while (env.host.cur_beat == 0) @(posedge env.vif.clk);
            env.wait_cycles(tb_rand(1, 30));
          end
          default: begin  // completions and results held
            env.host.cpl_hold = 1;
            env.sink.hold = 1;
            for (int i = 0; i < 6; i++)
              void'(env.host.insert(VRF_W'(i % 3), 0, 16, tb_rand64(), NH_W'(tb_rand(1, 99))));
            env.wait_cycles(tb_rand(200, 600));
          end
        endcase
        env.keys.enabled = 0;
        env.reset(tb_rand(1, 20));
        after_reset(round);
        env.keys.enabled = 1;
        env.wait_cycles(500);
        // The next two-beat packets and a flip are framed and applied normally.
        make_rules(50 + round, 40, few_rules);
        acl.replace(0, few_rules, 16'h5A00, st, fc);
        acl_keys.aim(0, few_rules);
        if (st != ST_OK) tb_error($sformatf("replacement after reset %0d: %s", round, st.name()));
        env.wait_cycles(2000);
        // Leave the next round a clean start; in round 1 by a pulse shorter than a clock
        // cycle (the reset is asynchronous).
        env.keys.enabled = 0;
        // A pulse between clock edges is not seen by the key source, which would then offer
        // its held key after init: let it go first.
        for (int i = 0; i < 200 && env.keys.holding; i++) @(posedge env.vif.clk);
        env.reset(round == 1 ? 0 : tb_rand(1, 20));
        after_reset(10 + round);
        env.keys.enabled = 1;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_intake: keys are refused only before init, without output credit, and in one
  // reserved cycle in every SLOT_RATIO cycles while update work is pending (Timing). With
  // the output always ready: no update work gives 64 keys in every 64 cycles; route churn at
  // SLOT_RATIO r gives at least 64 - ceil(64 / r); the latency stays exactly 40 throughout.
  // ---------------------------------------------------------------------------------------
  class audit_intake_test extends ilx_route_test;
    localparam int unsigned SPEC_LATENCY = 40;  // Timing: result valid in cycle t+40
    audit_port_check ports;
    audit_cpl_check cpls;
    bit churning;
    typedef struct {
      logic [VRF_W-1:0] vrf;
      bit af;
      int unsigned len;
      logic [63:0] prefix;
    } route_t;
    route_t live[$];

    function new();
      super.new("audit_intake");
      max_cycles = 1_500_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      env.sink.stall_pct = 0;
    endfunction

    task churn();
      ilx_cmd q[$];
      while (churning) begin
        route_t r;
        if (live.size() > 40 && tb_chance(50)) begin
          int unsigned k = tb_rand(0, live.size() - 1);
          r = live[k];
          live.delete(k);
          q.push_back(env.host.delete(r.vrf, r.af, r.len, r.prefix));
        end else begin
          r.vrf = VRF_W'(tb_rand(0, 1));
          r.af = 1'(tb_rand(0, 1));
          r.len = pick_len(r.af);
          r.prefix = pick_prefix(r.af, r.len);
          live.push_back(r);
          q.push_back(env.host.insert(r.vrf, r.af, r.len, r.prefix, NH_W'(tb_rand(1, 20'hFFFFF))));
          env.keys.gen.add_target(r.vrf, r.af, r.len, r.prefix);
        end
        if (q.size() >= 4) env.host.wait_done(q.pop_front());
      end
      foreach (q[i]) env.host.wait_done(q[i]);
    endtask

    task measure(string what, int unsigned cycles, int unsigned want_min);
      env.keys.start_measure();
      env.sb.start_latency(tb_cycle);
      env.wait_cycles(cycles);
      env.keys.stop_measure();
      env.sb.stop_latency();
      tb_metric({"audit_keys_per_64_min_", what}, env.keys.win_min, $sformatf(">=%0d", want_min));
      if (env.keys.win_count == 0) tb_error({what, ": no complete 64-cycle window"});
      else if (env.keys.win_min < want_min)
        tb_error($sformatf("%s: %0d keys in the worst 64-cycle window, at least %0d specified",
                           what, env.keys.win_min, want_min));
      for (int af = 0; af < 2; af++)
        if (env.sb.lat_n[af] != 0 &&
            (env.sb.lat_min[af] != SPEC_LATENCY || env.sb.lat_max[af] != SPEC_LATENCY))
          tb_error($sformatf("%s: %s latency %0d..%0d with the output ready, specified %0d", what,
                             af_name(af), env.sb.lat_min[af], env.sb.lat_max[af], SPEC_LATENCY));
    endtask

    virtual task run();
      int unsigned ratios[$];
      env.keys.gen.vrfs = '{0, 1};
      env.keys.gap_pct = 40;  // load with update slots to spare
      load_table(80, 40, '{0, 1});
      env.keys.gap_pct = 0;
      env.host.wait_idle();
      env.wait_cycles(1500);  // flush walks and deferred frees done
      measure("idle", 6000, 64);
      ratios = '{16, 40, 256};
      foreach (ratios[i]) begin
        set_slot_ratio(ratios[i]);
        churning = 1;
        fork
          churn();
        join_none
        env.wait_cycles(600);
        measure($sformatf("churn_r%0d", ratios[i]), 12000, 64 - (64 + ratios[i] - 1) / ratios[i]);
        churning = 0;
        env.host.wait_idle();
        env.wait_cycles(1500);
      end
      set_slot_ratio(TB_SLOT_RATIO);
      measure("idle_after", 4000, 64);
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_ecc_filter: the corrected log's filter with a full log (ECC log). Seventeen VRF
  // entries hold a single-bit error and are read one after another: the first 16 log in
  // that order, the 17th finds the log full, is dropped, sets overflow and stays out of the
  // filter. With the log popped empty the dropped word logs on its next read and the 16
  // logged ones do not; its record pushes the oldest out of the filter (the last 16 logged
  // records), which then logs again. IRQ_STATUS[0] follows the log and drives irq_o through
  // IRQ_ENABLE[0] (Registers).
  // ---------------------------------------------------------------------------------------
  class audit_ecc_filter_test extends ecc_inject_test;
    localparam int unsigned FIRST_VPN = 10;
    localparam int unsigned NUM_VPN = 17;  // one more than a log holds
    audit_port_check ports;
    audit_cpl_check cpls;

    function new();
      super.new("audit_ecc_filter");
      max_cycles = 600_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
    endfunction

    static function int unsigned entry(int unsigned vrf);
      return {VRF_W'(vrf), 1'b0};
    endfunction

    // Keys of (vrf, IPv4) ahead of the random mix, which stays in VRF 0.
    function void read_entry(int unsigned vrf, int unsigned n = 12);
      for (int i = 0; i < n; i++) begin
        ilx_key_t k = ilx_key_gen::make_key(VRF_W'(vrf), 0, tb_rand64());
        acl_keys.fill_acl(k);
        acl_keys.directed.push_back(k);
      end
    endfunction

    task expect_held(int unsigned want, bit want_overflow, string what);
      int unsigned held;
      bit overflow;
      ecc_status(0, held, overflow);
      if (held != want || overflow != want_overflow)
        tb_error($sformatf("%s: CE log holds %0d, overflow %0d; expected %0d, overflow %0d", what,
                           held, overflow, want, want_overflow));
    endtask

    // The log holds the entries of these VRFs in this order; they are popped (the overflow
    // bit stays until its W1C).
    task pop_expect(int unsigned vrfs[$], string what, bit want_overflow = 0);
      foreach (vrfs[i]) begin
        ecc_record_t r;
        ecc_head(0, r);
        if (!r.valid || r.uncorr || r.ram_id != RAM_ID_VRF || r.addr != entry(vrfs[i]) ||
            !r.table_valid || r.vrf != vrfs[i] || r.af != 0 || r.syndrome == 0)
          tb_error($sformatf("%s: record %0d is %s, expected the VRF entry of (%0d, IPv4)", what,
                             i, record_str(r), vrfs[i]));
        if (r.valid) ecc_pop(0);
      end
      expect_held(0, want_overflow, {what, ", popped"});
    endtask

    task expect_irq(bit want_status, bit want_irq, string what);
      logic [31:0] v;
      env.wait_cycles(3);  // irq_o is registered
      env.apb.rd(REG_IRQ_STATUS, v);
      if (v[0] != want_status) tb_error($sformatf("%s: IRQ_STATUS[0] = %0d", what, v[0]));
      if (env.vif.irq !== want_irq) tb_error($sformatf("%s: irq_o = %b", what, env.vif.irq));
    endtask

    virtual task run();
      ilx_cmd c;
      int unsigned logged[$];
      env.keys.gen.vrfs = '{0};
      env.insert(0, 0, 0, '0, 20'h000D0, c);
      env.insert(0, 0, 8, 64'h0A00_0000_0000_0000, 20'h0000A, c);
      env.insert(0, 1, 16, 64'h2001_0000_0000_0000, 20'h0000B, c);
      for (int v = FIRST_VPN; v < FIRST_VPN + NUM_VPN; v++) begin
        c = env.host.insert(VRF_W'(v), 0, 0, '0, NH_W'(20'h1000 + v));  // no key target
        env.expect_status(c, ST_OK);
      end
      env.wait_cycles(500);
      clear_filters();
      expect_held(0, 0, "before the flips");
      for (int v = FIRST_VPN; v < FIRST_VPN + NUM_VPN; v++)
        flip_bits(route_ram(MEM_VRF), entry(v), '{(v * 5) % 36});
      // One entry after the other: 16 log, the 17th is dropped.
      for (int i = 0; i < int'(NUM_VPN); i++) begin
        read_entry(FIRST_VPN + i);
        env.wait_cycles(300);
        expect_held(i < 16 ? i + 1 : 16, i >= 16, $sformatf("after reading entry %0d", i));
      end
      // Read again: the logged ones are filtered, the dropped one finds the log full again.
      for (int i = 0; i < int'(NUM_VPN); i++) read_entry(FIRST_VPN + i, 4);
      env.wait_cycles(600);
      expect_held(16, 1, "after reading every entry again");
      expect_irq(1, 0, "records held, IRQ_ENABLE 0");
      env.apb.wr(REG_IRQ_ENABLE, 32'h6);
      expect_irq(1, 0, "records held, IRQ_ENABLE[0] clear");
      env.apb.wr(REG_IRQ_ENABLE, 32'h1);
      expect_irq(1, 1, "records held, IRQ_ENABLE[0] set");
      for (int i = 0; i < 16; i++) logged.push_back(FIRST_VPN + i);
      pop_expect(logged, "the first 16 entries", 1);
      ecc_clear_overflow(0);
      expect_held(0, 0, "after the overflow W1C");
      expect_irq(0, 0, "log empty");
      // The 16 logged entries stay filtered; the dropped one was never in the filter.
      for (int i = 1; i < 16; i++) read_entry(FIRST_VPN + i, 4);
      env.wait_cycles(600);
      expect_held(0, 0, "after reading the logged entries");
      read_entry(FIRST_VPN + 16);
      env.wait_cycles(300);
      expect_held(1, 0, "after reading the dropped entry");
      expect_irq(1, 1, "one record");
      // Its record pushed the oldest (the first entry) out of the filter.
      for (int i = 1; i < int'(NUM_VPN); i++) read_entry(FIRST_VPN + i, 4);
      env.wait_cycles(600);
      expect_held(1, 0, "after reading the 16 entries in the filter");
      read_entry(FIRST_VPN);
      env.wait_cycles(300);
      expect_held(2, 0, "after reading the entry pushed out of the filter");
      pop_expect('{FIRST_VPN + 16, FIRST_VPN}, "the dropped and the pushed-out entries");
      expect_irq(0, 0, "log empty again");
      for (int v = FIRST_VPN; v < FIRST_VPN + NUM_VPN; v++)
        flip_bits(route_ram(MEM_VRF), entry(v), '{(v * 5) % 36});
      env.apb.wr(REG_IRQ_ENABLE, 32'h0);
      env.wait_cycles(1000);
      expect_held(0, 0, "after the repair");
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_acl_free_exact: the ACL allocator at its block edges (ACL commands). Every pool
  // gives an aligned block of each order 0..6 and FREE_WORDS drops by exactly its size.
  // ACL_FREE of anything but an exact allocated block (half of one, a row inside, the block
  // holding it, two buddy rows as one, a block already freed, a second free right behind the
  // first) completes BAD_BLOCK and changes nothing. An empty pool gives one 64-row block per
  // superblock, and one fewer while a single row is held.
  // ---------------------------------------------------------------------------------------
  class audit_acl_free_exact_test extends ilx_acl_test;
    audit_port_check ports;
    audit_cpl_check cpls;

    function new();
      super.new("audit_acl_free_exact");
      max_cycles = 1_500_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
    endfunction

    function int unsigned pool_rows(int unsigned pool);
      return (pool == ACL_POOL_RULE) ? TB_RULE_ROWS : TB_CUT_DEPTH;
    endfunction

    task expect_fw(int unsigned pool, int unsigned want, string what);
      logic [31:0] v;
      env.apb.rd(reg_free_words(POOL_CUT0 + pool), v);
      if (v != want)
        tb_error($sformatf("pool %0d %s: FREE_WORDS = %0d, expected %0d", pool, what, v, want));
    endtask

    function ilx_cmd send_free(int unsigned pool, int unsigned base, int unsigned order);
      return env.host.packet('{free_beat(pool, base, order)}, '{1}, 1);
    endfunction

    task free_expect(int unsigned pool, int unsigned base, int unsigned order, ilx_status_e want,
                     string what);
      ilx_cmd c = send_free(pool, base, order);
      acl.wait_cmd(c);
      if (c.status != want)
        tb_error($sformatf("pool %0d ACL_FREE base %0d order %0d (%s): %s, expected %s", pool, base,
                           order, what, c.status.name(), want.name()));
      if (want == ST_OK) acl.held_rows[pool] -= 1 << order;
    endtask

    // 64-row blocks until OUT_OF_MEMORY; none may overlap the row `avoid` (-1: none).
    task take_all(int unsigned pool, int avoid, output int unsigned bases[$]);
      ilx_status_e st;
      int unsigned base;
      bases.delete();
      forever begin
        acl.alloc(pool, 6, st, base);
        if (st != ST_OK) break;
        bases.push_back(base);
        if (base + 64 > pool_rows(pool))
          tb_error($sformatf("pool %0d: 64-row block at %0d past the pool", pool, base));
        if (avoid >= 0 && int'(base) <= avoid && avoid < int'(base) + 64)
          tb_error($sformatf("pool %0d: 64-row block at %0d holds the allocated row %0d", pool,
                             base, avoid));
        if (bases.size() > pool_rows(pool) / 64) break;
      end
    endtask

    virtual task run();
      logic [31:0] e0, e1;
      env.keys.gen.vrfs = '{0};
      acl.track_blocks = 1;  // an ALLOC overlapping a held block is an error
      for (int pool = 0; pool < int'(NUM_ACL_POOLS); pool++) begin
        int unsigned base[7];
        int unsigned extra, fw, lo;
        int unsigned bases[$];
        ilx_status_e st;
        ilx_cmd c1, c2;
        fw = init_free_words(POOL_CUT0 + pool);
        expect_fw(pool, fw, "after init");
        for (int order = 0; order <= 6; order++) begin
          acl.alloc(pool, order, st, base[order]);
          if (st != ST_OK) tb_error($sformatf("pool %0d ALLOC order %0d: %s", pool, order, st.name()));
          if (base[order] + (1 << order) > pool_rows(pool))
            tb_error($sformatf("pool %0d ALLOC order %0d: base %0d past the pool", pool, order,
                               base[order]));
          fw -= 1 << order;
          env.wait_cycles(4);
          expect_fw(pool, fw, $sformatf("after the order-%0d ALLOC", order));
        end
        acl.alloc(pool, 0, st, extra);
        fw -= 1;
        env.apb.rd(REG_EPOCH, e0);
        free_expect(pool, base[2], 1, ST_BAD_BLOCK, "lower half of an order-2 block");
        free_expect(pool, base[2] + 2, 1, ST_BAD_BLOCK, "upper half of an order-2 block");
        free_expect(pool, base[2] + 1, 0, ST_BAD_BLOCK, "a row inside an order-2 block");
        free_expect(pool, base[2] & ~32'h7, 3, ST_BAD_BLOCK, "the order-3 block holding it");
        free_expect(pool, base[6] + 32, 5, ST_BAD_BLOCK, "half of an order-6 block");
        free_expect(pool, base[6], 5, ST_BAD_BLOCK, "an order-6 block freed as order 5");
        free_expect(pool, base[3], 4, ST_BAD_BLOCK, "an order-3 block freed as order 4");
        lo = (base[0] < extra) ? base[0] : extra;
        if ((base[0] ^ extra) == 1)
          free_expect(pool, lo, 1, ST_BAD_BLOCK, "two buddy rows as one block");
        else tb_info($sformatf("pool %0d: rows %0d and %0d are not buddies", pool, base[0], extra));
        env.wait_cycles(300);
        expect_fw(pool, fw, "after the BAD_BLOCK frees");
        env.apb.rd(REG_EPOCH, e1);
        if (e1 != e0) tb_error($sformatf("pool %0d: EPOCH %0d -> %0d over BAD_BLOCK frees", pool, e0, e1));
        // A second free right behind the first, and one after the first has taken effect.
        c1 = send_free(pool, base[1], 1);
        c2 = send_free(pool, base[1], 1);
        acl.wait_cmd(c1);
        acl.wait_cmd(c2);
        if (c1.status != ST_OK || c2.status != ST_BAD_BLOCK)
          tb_error($sformatf("pool %0d: two frees of one block: %s then %s", pool, c1.status.name(),
                             c2.status.name()));
        if (c1.status == ST_OK) acl.held_rows[pool] -= 2;
        acl.held_order[pool].delete(base[1]);
        wait_for_quiet();
        free_expect(pool, base[1], 1, ST_BAD_BLOCK, "a block freed already");
        free_expect(pool, extra, 0, ST_OK, "the extra row");
        acl.held_order[pool].delete(extra);
        for (int order = 0; order <= 6; order++)
          if (order != 1) begin
            free_expect(pool, base[order], order, ST_OK, "exact");
            acl.held_order[pool].delete(base[order]);
          end
        wait_for_quiet();
        expect_fw(pool, init_free_words(POOL_CUT0 + pool), "after every block was freed");
        // 64-row blocks: one per superblock, one fewer with a row held.
        take_all(pool, -1, bases);
        if (bases.size() != pool_rows(pool) / 64)
          tb_error($sformatf("pool %0d: %0d 64-row blocks from the empty pool, expected %0d", pool,
                             bases.size(), pool_rows(pool) / 64));
        foreach (bases[i]) begin
          free_expect(pool, bases[i], 6, ST_OK, "64-row block");
          acl.held_order[pool].delete(bases[i]);
        end
        wait_for_quiet();
        acl.alloc(pool, 0, st, extra);
        take_all(pool, int'(extra), bases);
        if (bases.size() != pool_rows(pool) / 64 - 1)
          tb_error($sformatf("pool %0d: %0d 64-row blocks with row %0d held, expected %0d", pool,
                             bases.size(), extra, pool_rows(pool) / 64 - 1));
        foreach (bases[i]) begin
          free_expect(pool, bases[i], 6, ST_OK, "64-row block");
          acl.held_order[pool].delete(bases[i]);
        end
        free_expect(pool, extra, 0, ST_OK, "the held row");
        acl.held_order[pool].delete(extra);
        wait_for_quiet();
        expect_fw(pool, init_free_words(POOL_CUT0 + pool), "at the end");
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_reset_repair: reset while repair and release work runs (Reset and init): a
  // ROUTE_RECLAIM walking loaded tables with route commands queued behind it, an
  // ACL_REBUILD left open, ACL_FREEs on the deferred-free list behind a held output, and a
  // flush walk freeing a loaded trie. After each reset the registers and FREE_WORDS read
  // their reset values, no rebuild is open (an end completes BAD_COMMAND; a start and an end
  // complete OK with data 0), and reloaded tables answer as the models say with FREE_WORDS
  // as the layout model predicts.
  // ---------------------------------------------------------------------------------------
  class audit_reset_repair_test extends audit_reset_mid_test;
    function new();
      super.new("audit_reset_repair");
      max_cycles = 3_000_000;
    endfunction

    task rebuild_expect(bit phase_end, ilx_status_e want, string what);
      ilx_cmd c = env.host.packet('{rebuild_beat(ACL_POOL_RULE, phase_end)}, '{1}, 1);
      acl.wait_cmd(c);
      if (c.status != want || (want == ST_OK && c.data != 0))
        tb_error($sformatf("ACL_REBUILD %s of the rule pool (%s): %s data %0d, expected %s data 0",
                           phase_end ? "end" : "start", what, c.status.name(), c.data, want.name()));
    endtask

    // Routes in VRFs 0..2, a few commands outstanding at a time.
    task load_routes(int unsigned n);
      ilx_cmd q[$];
      for (int i = 0; i < int'(n); i++) begin
        logic [VRF_W-1:0] vrf = VRF_W'(i % 3);
        bit af = 1'(tb_rand(0, 1));
        int unsigned len = af ? tb_rand(1, 64) : tb_rand(1, 32);
        logic [63:0] p = tb_rand64();
        q.push_back(env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF))));
        env.keys.gen.add_target(vrf, af, len, p);
        if (q.size() >= 4) env.host.wait_done(q.pop_front());
      end
      foreach (q[i]) env.host.wait_done(q[i]);
    endtask

    // FREE_WORDS at a quiet point: route pools from the layout model, ACL pools from the rows
    // the host holds.
    task check_pools(string where);
      int unsigned fw[NUM_POOLS];
      int unsigned want[NUM_POOLS];
      env.quiesce();
      env.read_free_words(fw);
      acl_free_prediction(want);
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (p < NUM_LPM_POOLS && env.layout != null) want[p] = env.layout.free_words(p, env.model);
        if (fw[p] != want[p])
          tb_error($sformatf("%s: FREE_WORDS[%0d] = %0d, expected %0d", where, p, fw[p], want[p]));
      end
    endtask

    virtual task run();
      ilx_rule_t rules[$];
      ilx_rule_t none[$];
      ilx_status_e st;
      ilx_cmd fc, c, rc;
      int unsigned n_mid_reclaim;
      env.keys.gen.vrfs = '{0, 1, 2};
      for (int round = 0; round < 4; round++) begin
        dirty_state();
        case (round)
          0: begin  // ROUTE_RECLAIM walking loaded tables, route commands behind it
            load_routes(150);
            rc = env.host.reclaim();
            for (int i = 0; i < 4; i++)
              void'(env.host.insert(VRF_W'(i % 3), 0, 24, {8'd10, 8'(i), 48'h0}, 20'h77));
            while (!rc.accepted) @(posedge env.vif.clk);
            env.wait_cycles(tb_rand(1, 120));
            if (!rc.done) n_mid_reclaim++;
            tb_info($sformatf("reset %s the reclaim completed", rc.done ? "after" : "before"));
          end
          1: begin  // a rebuild left open
            rebuild_expect(0, ST_OK, "start, nothing out of use");
            c = env.host.packet('{claim_beat(ACL_POOL_RULE, 0, 0)}, '{1}, 1);
            acl.wait_cmd(c);
            if (c.status != ST_BAD_BLOCK)
              tb_error($sformatf("ACL_CLAIM with no superblock under rebuild: %s", c.status.name()));
            env.wait_cycles(tb_rand(1, 60));
          end
          2: begin  // frees on the deferred-free list: the output is held
            ilx_acl_root_t root = '0;
            acl_held_block_t old[$];
            root.valid = 1;
            root.kind = ACL_KIND_EMPTY;
            env.sink.hold = 1;
            env.wait_cycles(100);
            if (acl.live_blocks.exists(0)) old = acl.live_blocks[0];
            acl.flip(0, root, none, fc);
            acl.free_blocks(old, 0);
            env.wait_cycles(tb_rand(50, 300));
          end
          default: begin  // a flush walk freeing a loaded trie
            load_routes(150);
            c = env.host.flush(0, 0, 1, 20'h0F0F0);
            void'(env.host.flush(1, 1, 0, '0));
            env.host.wait_done(c);
            env.wait_cycles(tb_rand(1, 40));
          end
        endcase
        env.keys.enabled = 0;
        env.reset(tb_rand(1, 20));
        after_reset(round);
        rebuild_expect(1, ST_BAD_COMMAND, "end after the reset, none open");
        rebuild_expect(0, ST_OK, "start after the reset");
        rebuild_expect(1, ST_OK, "end after the reset");
        env.keys.enabled = 1;
        load_routes(60);
        make_rules(60 + round, 120, rules);
        acl.replace(0, rules, 16'h6A00, st, fc);
        acl_keys.aim(0, rules);
        if (st != ST_OK) tb_error($sformatf("replacement after reset %0d: %s", round, st.name()));
        env.wait_cycles(3000);
        check_pools($sformatf("reloaded after reset %0d", round));
        // The next round starts from a clean reset.
        env.keys.enabled = 0;
        env.reset(tb_rand(1, 20));
        after_reset(10 + round);
        env.keys.enabled = 1;
      end
      tb_info($sformatf("resets with the reclaim still running: %0d of 1", n_mid_reclaim));
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_intake_update: key intake while each kind of update work is pending, at SLOT_RATIO
  // 16, 64 and 256 (Timing). With the output always ready only the reserved cycle may refuse
  // a key, so two refusals are at least SLOT_RATIO cycles apart and every 64 cycles take at
  // least 64 - ceil(64 / SLOT_RATIO) keys; the latency stays 40. The work: an ACL
  // replacement (allocs, staged writes, a flip and the old tree's frees), a ROUTE_RECLAIM
  // of loaded tables (sent with junk in its body bits, which are ignored), and a flush
  // whose walk frees a loaded trie after its completion.
  // ---------------------------------------------------------------------------------------
  class intake_gap_check extends ilx_cycle_observer;
    bit armed;
    int unsigned ratio;
    longint unsigned last_refusal;
    longint unsigned n_refusals;
    int unsigned n_errors;

    function void arm(int unsigned r);
      armed = 1;
      ratio = r;
      last_refusal = 0;
    endfunction

    virtual function void on_cycle(virtual ilx_tb_if vif);
      if (vif.rst_ni !== 1'b1 || !armed) return;
      if (vif.key_valid === 1'b1 && vif.key_ready !== 1'b1) begin
        n_refusals++;
        if (last_refusal != 0 && tb_cycle - last_refusal < ratio) begin
          n_errors++;
          if (n_errors <= 5)
            tb_error($sformatf("key refused %0d cycles after the previous refusal, SLOT_RATIO %0d",
                               tb_cycle - last_refusal, ratio));
        end
        last_refusal = tb_cycle;
      end
    endfunction
  endclass

  class audit_intake_update_test extends ilx_acl_test;
    localparam int unsigned SPEC_LATENCY = 40;  // Timing: result valid in cycle t+40
    audit_port_check ports;
    audit_cpl_check cpls;
    intake_gap_check gaps;

    function new();
      super.new("audit_intake_update");
      max_cycles = 3_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      install_checks(env, ports, cpls);
      gaps = new();
      env.observers.push_back(gaps);
      env.sink.stall_pct = 0;
      acl.cmd_timeout = 1_000_000;  // update work gets few slots at SLOT_RATIO 256
    endfunction

    task load_routes(logic [VRF_W-1:0] vrf, int unsigned n);
      ilx_cmd q[$];
      for (int i = 0; i < int'(n); i++) begin
        bit af = 1'(tb_rand(0, 1));
        int unsigned len = af ? tb_rand(16, 64) : tb_rand(8, 32);
        logic [63:0] p = tb_rand64();
        q.push_back(env.host.insert(vrf, af, len, p, NH_W'(tb_rand(1, 20'hFFFFF))));
        env.keys.gen.add_target(vrf, af, len, p);
        if (q.size() >= 4) env.host.wait_done(q.pop_front());
      end
      foreach (q[i]) env.host.wait_done(q[i]);
    endtask

    task start(int unsigned ratio);
      set_slot_ratio(ratio);
      env.wait_cycles(2 * 256);  // the new ratio in force
      gaps.arm(ratio);
      env.keys.start_measure();
      env.sb.start_latency(tb_cycle);
    endtask

    task finish(string what, int unsigned ratio);
      int unsigned want_min = 64 - (64 + ratio - 1) / ratio;
      gaps.armed = 0;
      env.keys.stop_measure();
      env.sb.stop_latency();
      tb_metric({"audit_update_keys_per_64_min_", what}, env.keys.win_min, $sformatf(">=%0d", want_min));
      if (env.keys.win_count == 0) tb_error({what, ": no complete 64-cycle window"});
      else if (env.keys.win_min < want_min)
        tb_error($sformatf("%s: %0d keys in the worst 64-cycle window, at least %0d specified",
                           what, env.keys.win_min, want_min));
      for (int af = 0; af < 2; af++)
        if (env.sb.lat_n[af] != 0 &&
            (env.sb.lat_min[af] != SPEC_LATENCY || env.sb.lat_max[af] != SPEC_LATENCY))
          tb_error($sformatf("%s: %s latency %0d..%0d with the output ready, specified %0d", what,
                             af_name(af), env.sb.lat_min[af], env.sb.lat_max[af], SPEC_LATENCY));
    endtask

    // Until STATUS shows no route or ACL work left.
    task wait_not_busy();
      logic [31:0] st;
      do begin
        env.wait_cycles(16);
        env.apb.rd(REG_STATUS, st);
      end while (st[2:1] != 2'b00);
    endtask

    virtual task run();
      int unsigned ratios[3];
      ilx_rule_t rules[$];
      ilx_status_e st;
      ilx_cmd fc, c;
      logic [31:0] e0, e1;
      int unsigned n_rules[3];
      int unsigned n_walk[3];
      // Less work at the larger ratios: with keys every cycle it gets one slot in SLOT_RATIO.
      ratios = '{16, 64, 256};
      n_rules = '{400, 150, 40};
      n_walk = '{60, 30, 15};
      env.keys.gen.vrfs = '{0, 1, 2};
      env.keys.gap_pct = 30;
      load_routes(0, 60);
      load_routes(2, 30);
      env.keys.gap_pct = 0;
      foreach (ratios[i]) begin
        int unsigned r = ratios[i];
        // ACL replacement
        make_rules(700 + i, n_rules[i], rules);
        acl_keys.aim(i, rules);
        start(r);
        acl.replace(i, rules, 16'(16'hC100 + i), st, fc);
        if (st != ST_OK) tb_error($sformatf("replacement at SLOT_RATIO %0d: %s", r, st.name()));
        wait_not_busy();
        finish($sformatf("acl_r%0d", r), r);
        env.wait_cycles(500);
        // ROUTE_RECLAIM with junk body bits
        env.host.wait_idle();
        env.wait_cycles(300);
        env.apb.rd(REG_EPOCH, e0);
        start(r);
        begin
          logic [AXIS_W-1:0] b = ilx_cmd_host::header(OP_ROUTE_RECLAIM, 1, '0);
          b[AXIS_W-1:32] = {tb_rand64(), tb_rand64(), tb_rand64(), tb_rand64()};
          c = env.host.packet('{b}, '{1}, 1);
        end
        acl.wait_cmd(c);
        finish($sformatf("reclaim_r%0d", r), r);
        env.apb.rd(REG_EPOCH, e1);
        if (c.status != ST_OK || c.epoch != e0 || e1 != e0)
          tb_error($sformatf("ROUTE_RECLAIM with body bits set: %s epoch %0d, EPOCH %0d -> %0d",
                             c.status.name(), c.epoch, e0, e1));
        check_words($sformatf("after the reclaim at SLOT_RATIO %0d", r), c.data);
        // Flush walk
        env.keys.gap_pct = 30;
        load_routes(1, n_walk[i]);
        env.keys.gap_pct = 0;
        env.host.wait_idle();
        env.wait_cycles(300);
        start(r);
        env.flush(1, i[0], 1, NH_W'(20'h0F100 + i), c);
        env.flush(1, !i[0], 0, '0, c);
        wait_not_busy();
        finish($sformatf("flush_r%0d", r), r);
      end
      set_slot_ratio(TB_SLOT_RATIO);
      tb_info($sformatf("keys refused in the measured spans: %0d", gaps.n_refusals));
    endtask

    // FREE_WORDS of the route pools against the layout model, and a reclaim's data against
    // the words the live tries hold (the default build reserves delete blocks apart).
    task check_words(string where, int unsigned reclaim_data);
      int unsigned fw[NUM_POOLS];
      int unsigned used;
      if (env.layout == null) return;
      env.quiesce();
      env.read_free_words(fw);
      used = 0;
      for (int p = 0; p < NUM_LPM_POOLS; p++) begin
        int unsigned want = env.layout.free_words(p, env.model);
        used += init_free_words(p) - want;
        if (fw[p] != want)
          tb_error($sformatf("%s: FREE_WORDS[%0d] = %0d, layout model predicts %0d", where, p,
                             fw[p], want));
      end
      if (reclaim_data != used)
        tb_error($sformatf("%s: ROUTE_RECLAIM data %0d, the live tries hold %0d words", where,
                           reclaim_data, used));
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_route_backpressure and audit_acl_order_backpressure: the route-outcome burst and
  // the ACL class order with every stream throttled at once (Ports): idle cycles between
  // command beats, completions and results refused in bursts, keys offered with gaps. The
  // checks are those of audit_route_status and audit_acl_order.
  // ---------------------------------------------------------------------------------------
  function automatic void throttle_all(ilx_env env);
    env.host.cmd_gap_pct = 30;
    env.host.cpl_stall_pct = 40;
    env.sink.stall_pct = 40;
    env.sink.burst_max = 16;
    env.keys.gap_pct = 20;
  endfunction

  class audit_route_backpressure_test extends audit_route_status_test;
    function new();
      super.new("audit_route_backpressure");
      max_cycles = 1_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      throttle_all(env);
    endfunction
  endclass

  class audit_acl_order_backpressure_test extends audit_acl_order_test;
    function new();
      super.new("audit_acl_order_backpressure");
      max_cycles = 1_200_000;
    endfunction

    virtual function void configure();
      super.configure();
      throttle_all(env);
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------
  // audit_cpl_epoch_route and audit_cpl_epoch_acl: every completion's epoch lies between
  // the epoch when its first beat was taken and the epoch when it left (Completion: the
  // epoch after the visible write, or the epoch when the command completed), for route
  // outcomes, ACL commands and packets the framer rejects. One cycle of slack each side.
  // ---------------------------------------------------------------------------------------
  class cpl_epoch_check extends ilx_cpl_listener;
    epoch_t epoch_at[longint unsigned];  // EPOCH as the ports saw it, per cycle
    ilx_cmd waiting[$];
    longint unsigned n_checked;

    virtual function void on_cpl(ilx_cmd c);
      if (!c.aborted && c.accepted && !tb_ports_only) waiting.push_back(c);
    endfunction

    function void on_cycle(epoch_t now);
      epoch_at[tb_cycle] = now;
      while (waiting.size() != 0 && waiting[0].t_done + 1 < tb_cycle) begin
        ilx_cmd c = waiting.pop_front();
        epoch_t lo = epoch_at.exists(c.t_first - 1) ? epoch_at[c.t_first - 1] : 0;
        epoch_t hi = epoch_at[c.t_done + 1];
        n_checked++;
        if (c.epoch < lo || c.epoch > hi)
          tb_error($sformatf("%s: completion epoch %0d, outside [%0d, %0d] (first beat taken to completion left)",
                             c.describe(), c.epoch, lo, hi));
      end
    endfunction
  endclass

  class cpl_epoch_tap extends ilx_cycle_observer;
    cpl_epoch_check check;

    virtual function void on_cycle(virtual ilx_tb_if vif);
      if (vif.rst_ni === 1'b1) check.on_cycle(epoch_t'(vif.epoch));
    endfunction
  endclass

  function automatic cpl_epoch_check install_epoch_check(ilx_env env);
    cpl_epoch_check check = new();
    cpl_epoch_tap tap = new();
    tap.check = check;
    env.observers.push_back(tap);
    env.host.listeners.push_back(check);
    return check;
  endfunction

  class audit_cpl_epoch_route_test extends audit_route_status_test;
    cpl_epoch_check epochs;

    function new();
      super.new("audit_cpl_epoch_route");
    endfunction

    virtual function void configure();
      super.configure();
      epochs = install_epoch_check(env);
      env.host.cpl_stall_pct = 20;
    endfunction

    virtual task run();
      super.run();
      tb_info($sformatf("completion epochs checked: %0d", epochs.n_checked));
      if (epochs.n_checked < 100) tb_error("too few completion epochs checked");
    endtask
  endclass

  class audit_cpl_epoch_acl_test extends audit_acl_order_test;
    cpl_epoch_check epochs;

    function new();
      super.new("audit_cpl_epoch_acl");
    endfunction

    virtual function void configure();
      super.configure();
      epochs = install_epoch_check(env);
      env.host.cpl_stall_pct = 20;
    endfunction

    virtual task run();
      super.run();
      tb_info($sformatf("completion epochs checked: %0d", epochs.n_checked));
      if (epochs.n_checked < 100) tb_error("too few completion epochs checked");
    endtask
  endclass

  audit_route_status_test audit_route_status_inst = new();
  audit_route_status_test audit_replace_same_nh_inst = new("audit_replace_same_nh", 1);
  audit_full_node_test audit_full_node_inst = new();
  audit_cpl_hold_test audit_cpl_hold_inst = new();
  audit_acl_order_test audit_acl_order_inst = new();
  audit_acl_edges_test audit_acl_edges_inst = new();
  audit_acl_cut_edges_test audit_acl_cut_edges_inst = new();
  audit_acl_rewrite_test audit_acl_rewrite_inst = new();
  audit_acl_top_rows_test audit_acl_top_rows_inst = new();
  audit_acl_stall_test audit_acl_stall_inst = new();
  audit_reset_mid_test audit_reset_mid_inst = new();
  audit_intake_test audit_intake_inst = new();
  audit_ecc_filter_test audit_ecc_filter_inst = new();
  audit_acl_free_exact_test audit_acl_free_exact_inst = new();
  audit_reset_repair_test audit_reset_repair_inst = new();
  audit_intake_update_test audit_intake_update_inst = new();
  audit_route_backpressure_test audit_route_backpressure_inst = new();
  audit_acl_order_backpressure_test audit_acl_order_backpressure_inst = new();
  audit_cpl_epoch_route_test audit_cpl_epoch_route_inst = new();
  audit_cpl_epoch_acl_test audit_cpl_epoch_acl_inst = new();
endpackage
