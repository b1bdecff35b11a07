// Reset of ilx_top under saturating keys and route commands, rst_ni falling at several points
// between clock edges and held 20 to 80 cycles; each re-init must give an empty table, epoch 0,
// CTRL at reset, and working lookups and commands. slot_phase_o is checked by the top's monitor.
package sys_reset_phase_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class sys_reset_phase_test extends ilx_route_test;
    // rst_ni falls this many ps after a rising edge (period 2500 ps) and is held for this many
    // edges. In the last three rounds that edge is the one that raised slot_phase_o, so rst_ni
    // falls inside the pulse, from just after its start to just before its end.
    localparam int unsigned ROUNDS = 10;
    localparam int unsigned ASSERT_PS[ROUNDS] = '{
        833,
        1,
        417,
        1250,
        1667,
        2083,
        2499,
        833,
        1,
        2499
    };
    localparam int unsigned HOLD_CYCLES[ROUNDS] = '{20, 80, 37, 53, 64, 29, 71, 45, 24, 58};
    localparam bit IN_PULSE[ROUNDS] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1};
    // SLOT_RATIO written before the reset: the reset must bring back the reset value.
    localparam int unsigned RATIO_BEFORE[ROUNDS] = '{64, 16, 64, 200, 64, 256, 31, 64, 16, 64};
    logic [VRF_W-1:0] vrfs[$];

    function new();
      super.new("sys_reset_phase");
      max_cycles = 1_000_000;
      vrfs = '{0, 1, 6};
    endfunction

    // One command of a churn mix, not waited for: a new route, a next-hop change or a delete.
    function ilx_cmd churn_cmd();
      bit af = tb_chance(30);
      logic [VRF_W-1:0] vrf = vrfs[tb_rand(0, vrfs.size()-1)];
      int unsigned r = tb_rand(0, 99);
      ilx_cmd c;
      c = churn_route(vrf, af, r, 50, 65);
      c.allow_oom = 1;
      return c;
    endfunction

    // After init: what the interface gives after reset (Reset and init, Registers).
    task check_after_reset(int unsigned round);
      logic [31:0] v;
      env.apb.rd(REG_EPOCH, v);
      if (v != 0) tb_error($sformatf("round %0d: EPOCH %0d after reset", round, v));
      env.apb.rd(REG_CTRL, v);
      if (v[8:0] != 9'(TB_SLOT_RATIO))
        tb_error($sformatf(
                 "round %0d: CTRL.SLOT_RATIO %0d after reset, reset value %0d",
                 round,
                 v[8:0],
                 TB_SLOT_RATIO
                 ));
    endtask

    virtual task run();
      ilx_cmd q[$];
      string which_edge;
      env.keys.gen.vrfs = vrfs;
      env.keys.gap_pct  = 0;  // a key offered in every cycle, throughout
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        load_table(24, 8, vrfs);
        if (RATIO_BEFORE[round] != TB_SLOT_RATIO) set_slot_ratio(RATIO_BEFORE[round]);
        settle(200);
        // Commands in flight when the reset hits; in round 2 a flush walk among them.
        if (round == 2) void'(env.host.flush(vrfs[0], 0, 1, 20'h0A0A0));
        for (int i = 0; i < 10; i++) void'(churn_cmd());
        env.wait_cycles(tb_rand(1, 400));
        if (IN_PULSE[round]) begin
          @(posedge env.vif.slot_phase);
          which_edge = "the rising edge that raised slot_phase_o";
        end else begin
          @(posedge env.vif.clk);
          which_edge = "a rising edge";
        end
        tb_info($sformatf(
                "round %0d: rst_ni falls %0d ps after %s, held %0d cycles",
                round,
                ASSERT_PS[round],
                which_edge,
                HOLD_CYCLES[round]
                ));
        env.reset(HOLD_CYCLES[round], ASSERT_PS[round]);
        env.wait_init();
        check_after_reset(round);
        // Keys keep coming against the empty table, then commands and lookups work again.
        settle(300);
        for (int i = 0; i < 12; i++) begin
          q.push_back(churn_cmd());
          if (q.size() >= 4) env.host.wait_done(q.pop_front());
        end
        foreach (q[i]) env.host.wait_done(q[i]);
        q.delete();
        settle(200);
      end
      // The allocator after the last round: flushed, every pool back to its free size.
      flush_tables(vrfs);
      settle(200);
      expect_init_free_words("after the last reset and flush", 0, NUM_POOLS - 1);
    endtask
  endclass

  sys_reset_phase_test sys_reset_phase_inst = new();
endpackage
