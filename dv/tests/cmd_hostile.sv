// Hostile command framing and bad fields under lookups: unknown opcodes, wrong beat counts,
// early and late tlast, stray continuation beats, ACL fields out of range, allocator repair
// commands with nothing to repair, bad lengths and VRFs. Each gets its one documented
// completion and changes nothing: the epoch, FREE_WORDS
// and every lookup (checked against the models) stay as they were, and the next good
// command is framed normally.
package cmd_hostile_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_pkg::*;
  import ilx_acl_tb_pkg::*;

  class cmd_hostile_test extends ilx_acl_test;
    int unsigned n_cases;
    logic [63:0] probe_prefix;
    int unsigned probe_n;

    function new();
      super.new("cmd_hostile");
      max_cycles = 2_000_000;
    endfunction

    // A good insert right behind each hostile packet proves the framer is back in step.
    task good_insert();
      ilx_cmd c;
      probe_n++;
      c = env.host.insert(2, 0, 24, {8'd10, 8'(probe_n >> 8), 8'(probe_n), 40'h0}, NH_W'(probe_n));
      env.keys.gen.add_target(2, 0, 24, {8'd10, 8'(probe_n >> 8), 8'(probe_n), 40'h0});
      acl.wait_cmd(c);
      if (c.status != ST_OK)
        tb_error($sformatf("good insert after a hostile packet: %s", c.status.name()));
    endtask

    // Send raw beats; expect one completion with `want` and the first beat's code.
    task hostile(string what, logic [AXIS_W-1:0] beats[$], bit lasts[$], ilx_status_e want,
                 bit follow = 1);
      ilx_cmd c;
      logic [31:0] e0, e1;
      int unsigned fw0[NUM_POOLS], fw1[NUM_POOLS];
      n_cases++;
      env.host.wait_idle();
      env.wait_cycles(200);  // deferred frees of the last good command have released
      env.apb.rd(REG_EPOCH, e0);
      env.read_free_words(fw0);
      c = env.host.packet(beats, lasts, 1);
      tb_info($sformatf("hostile: %s", what));
      acl.wait_cmd(c);
      if (c.status != want)
        tb_error($sformatf("%s: status %s, expected %s", what, c.status.name(), want.name()));
      env.wait_cycles(50);
      env.apb.rd(REG_EPOCH, e1);
      env.read_free_words(fw1);
      if (e1 != e0) tb_error($sformatf("%s: epoch moved from %0d to %0d", what, e0, e1));
      foreach (fw0[p])
        if (fw0[p] != fw1[p])
          tb_error($sformatf("%s: FREE_WORDS[%0d] %0d -> %0d", what, p, fw0[p], fw1[p]));
      if (follow) good_insert();
    endtask

    function logic [AXIS_W-1:0] with_hdr(logic [AXIS_W-1:0] beat, int unsigned code,
                                         int unsigned nbeats);
      beat[3:0] = 4'(code);
      beat[5:4] = 2'(nbeats);
      return beat;
    endfunction

    function logic [AXIS_W-1:0] cont_beat();
      logic [AXIS_W-1:0] b;
      b = {tb_rand64(), tb_rand64(), tb_rand64(), tb_rand64()};
      b[3:0] = OP_CONT;
      return b;
    endfunction

    virtual task run();
      logic [AXIS_W-1:0] ins, flip, rb0, rb1, b;
      ilx_rule_t r;
      ilx_acl_root_t root;
      ilx_cut_node_t node;
      ilx_cmd c;
      env.keys.gen.vrfs = '{0, 2};
      env.insert(0, 0, 8, 64'h0A00_0000_0000_0000, 20'h100, c);
      env.insert(0, 1, 32, 64'h2001_0DB8_0000_0000, 20'h200, c);
      ins =
          ilx_cmd_host::route_beat(OP_ROUTE_INSERT, '0, 0, 0, 16, 64'h0B0B_0000_0000_0000, 20'h77);
      root = '0;
      root.valid = 1;
      root.kind = ACL_KIND_EMPTY;
      root.default_action = 16'hF00D;
      flip = flip_beat(9, root);  // table 9 must stay invalid: keys keep bad_acl_table
      r = '0;
      r.valid = 1;
      r.sport_hi = '1;
      r.dport_hi = '1;
      rule_beats(0, 0, r, rb0, rb1);
      // Unknown opcodes at a packet start.
      for (int code = 0; code < 15; code++) begin
        if (code >= 1 && code <= 11) continue;  // 9 ROUTE_RECLAIM, 10 ACL_REBUILD, 11 ACL_CLAIM
        hostile($sformatf("unknown opcode %0d", code), '{with_hdr(ins, code, 1)}, '{1},
                ST_BAD_COMMAND);
      end
      // Stray continuation beat, alone and as a run of two.
      hostile("stray continuation", '{cont_beat()}, '{1}, ST_BAD_COMMAND);
      hostile("two stray continuations", '{cont_beat(), cont_beat()}, '{0, 1}, ST_BAD_COMMAND);
      // Beat count that disagrees with the opcode or with tlast.
      hostile("insert with beats 2, one beat", '{with_hdr(ins, OP_ROUTE_INSERT, 2)}, '{1},
              ST_BAD_COMMAND);
      hostile("insert with beats 2 and a continuation",
              '{with_hdr(ins, OP_ROUTE_INSERT, 2), cont_beat()}, '{0, 1}, ST_BAD_COMMAND);
      hostile("insert with beats 0", '{with_hdr(ins, OP_ROUTE_INSERT, 0)}, '{1}, ST_BAD_COMMAND);
      hostile("insert with beats 3", '{with_hdr(ins, OP_ROUTE_INSERT, 3)}, '{1}, ST_BAD_COMMAND);
      hostile("write rule with beats 1", '{with_hdr(rb0, OP_ACL_WRITE_RULE, 1), rb1}, '{0, 1},
              ST_BAD_COMMAND);
      // Early tlast: a two-beat rule write cut after its first beat.
      hostile("write rule, tlast on beat 0", '{rb0}, '{1}, ST_BAD_COMMAND);
      // Second beat of a rule write without the continuation code.
      b = rb1;
      b[3:0] = OP_ROUTE_INSERT;
      hostile("write rule, beat 1 without continuation", '{rb0, b}, '{0, 1}, ST_BAD_COMMAND);
      // Late tlast: the beats up to tlast are dropped, even one that looks like a flip.
      hostile("insert, tlast late (continuation)", '{ins, cont_beat()}, '{0, 1}, ST_BAD_COMMAND);
      hostile("insert, tlast late (a flip beat follows)", '{ins, flip}, '{0, 1}, ST_BAD_COMMAND);
      hostile("rule write, tlast late", '{rb0, rb1, cont_beat()}, '{0, 0, 1}, ST_BAD_COMMAND);
      // ACL fields out of range.
      hostile("alloc pool 7", '{alloc_beat(7, 0)}, '{1}, ST_BAD_COMMAND);
      hostile("alloc order 7", '{alloc_beat(0, 7)}, '{1}, ST_BAD_COMMAND);
      hostile("free pool 7", '{free_beat(7, 0, 0)}, '{1}, ST_BAD_COMMAND);
      hostile("free order 7", '{free_beat(0, 0, 7)}, '{1}, ST_BAD_COMMAND);
      node = '0;
      hostile("write node level 6", '{node_beat(6, 0, node)}, '{1}, ST_BAD_COMMAND);
      hostile("write node level 7", '{node_beat(7, 0, node)}, '{1}, ST_BAD_COMMAND);
      if (TB_CUT_DEPTH < 4096)
        hostile("write node row past CUT_DEPTH", '{node_beat(0, TB_CUT_DEPTH, node)}, '{1},
                ST_BAD_COMMAND);
      if (TB_RULES_PER_BUCKET < 8) begin
        rule_beats(TB_RULES_PER_BUCKET, 0, r, rb0, rb1);
        hostile("write rule bank past RULES_PER_BUCKET", '{rb0, rb1}, '{0, 1}, ST_BAD_COMMAND);
      end
      if (TB_RULE_ROWS < 1024) begin
        rule_beats(0, TB_RULE_ROWS, r, rb0, rb1);
        hostile("write rule row past RULE_ROWS", '{rb0, rb1}, '{0, 1}, ST_BAD_COMMAND);
      end
      // ACL allocator repair: fields out of range, an end with no rebuild open, a claim with
      // no rebuild open.
      hostile("rebuild start pool 7", '{rebuild_beat(7, 0)}, '{1}, ST_BAD_COMMAND);
      hostile("rebuild end pool 7", '{rebuild_beat(7, 1)}, '{1}, ST_BAD_COMMAND);
      for (int p = 0; p <= ACL_POOL_RULE; p++)
        hostile($sformatf("rebuild end of pool %0d, none open", p), '{rebuild_beat(p, 1)}, '{1},
                ST_BAD_COMMAND);
      hostile("claim pool 7", '{claim_beat(7, 0, 0)}, '{1}, ST_BAD_COMMAND);
      hostile("claim order 7", '{claim_beat(0, 0, 7)}, '{1}, ST_BAD_COMMAND);
      hostile("claim with no rebuild open", '{claim_beat(ACL_POOL_RULE, 8, 3)}, '{1}, ST_BAD_BLOCK);
      // ACL_FREE of anything but an allocated block.
      hostile("free of a block never allocated", '{free_beat(ACL_POOL_RULE, 8, 3)}, '{1},
              ST_BAD_BLOCK);
      // Route commands with bad lengths and VRFs (the host predicts their status too).
      for (int i = 0; i < 3; i++) begin
        int unsigned len;
        len = (i == 0) ? 33 : (i == 1) ? 40 : 127;
        hostile($sformatf("IPv4 insert /%0d", len),
                '{
                    ilx_cmd_host::route_beat
                    (
                        OP_ROUTE_INSERT, '0, 0, 0, len, 64'h0A00_0000_0000_0000, 20'h5
                    )
                },
                '{1}, ST_BAD_LENGTH);
        hostile($sformatf("IPv4 delete /%0d", len),
                '{
                    ilx_cmd_host::route_beat
                    (
                        OP_ROUTE_DELETE, '0, 0, 0, len, 64'h0A00_0000_0000_0000, 20'h0
                    )
                },
                '{1}, ST_BAD_LENGTH);
      end
      hostile("IPv6 insert /65",
              '{
                  ilx_cmd_host::route_beat
                  (
                      OP_ROUTE_INSERT, '0, 0, 1, 65, 64'h2001_0DB8_0000_0000, 20'h5
                  )
              },
              '{1}, ST_BAD_LENGTH);
      hostile("IPv6 delete /100",
              '{
                  ilx_cmd_host::route_beat
                  (
                      OP_ROUTE_DELETE, '0, 0, 1, 100, 64'h2001_0DB8_0000_0000, 20'h5
                  )
              },
              '{1}, ST_BAD_LENGTH);
      for (int i = 0; i < 2; i++) begin
        logic [VRF_W-1:0] vrf;
        vrf = (i == 0) ? VRF_W'(TB_VRF_COUNT) : '1;
        hostile($sformatf("insert into VRF %0d", vrf),
                '{
                    ilx_cmd_host::route_beat
                    (
                        OP_ROUTE_INSERT, '0, vrf, 0, 8, 64'h0A00_0000_0000_0000, 20'h5
                    )
                },
                '{1}, ST_BAD_VRF);
        hostile($sformatf("delete from VRF %0d", vrf),
                '{ilx_cmd_host::route_beat(OP_ROUTE_DELETE, '0, vrf, 1, 0, 64'h0, 20'h0)}, '{1},
                ST_BAD_VRF);
        hostile($sformatf("flush of VRF %0d", vrf),
                '{ilx_cmd_host::flush_beat('0, vrf, 0, 1, 20'h5)}, '{1}, ST_BAD_VRF);
      end
      // The hostile insert's route and the flip never happened.
      if (env.model.has_route(0, 0, 16, 64'h0B0B_0000_0000_0000))
        tb_error("model holds a route from a hostile packet");
      env.keys.gen.add_target(0, 0, 16, 64'h0B0B_0000_0000_0000);
      env.wait_cycles(2000);
      tb_metric("hostile_cases", n_cases, "info");
    endtask
  endclass

  cmd_hostile_test cmd_hostile_inst = new();
endpackage
