// Reset under traffic and in the middle of commands: the tables come back empty, epoch 0 and
// every pool free; nothing from before the reset reaches the result port.
package route_reset_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class route_reset_test extends ilx_route_test;
    function new();
      super.new("route_reset");
      max_cycles = 600_000;
    endfunction

    task check_clean();
      logic [31:0] v;
      env.apb.rd(REG_EPOCH, v);
      if (v != 0) tb_error($sformatf("EPOCH %0d after reset", v));
      expect_init_free_words("after reset", 0, NUM_POOLS - 1);
    endtask

    virtual task run();
      ilx_cmd q[$];
      env.keys.gen.vrfs = '{0, 1};
      for (int round = 0; round < 4; round++) begin
        env.keys.gap_pct = 40;
        load_table(40, 20, '{0, 1});
        env.keys.gap_pct = round == 2 ? 0 : 10;
        settle(300);
        if (round == 3) env.sink.hold = 1;  // reset with a full result FIFO
        // Commands in flight when the reset hits; in round 2 a flush walk is among them.
        if (round == 2) begin
          void'(env.host.flush(0, 0, 1, 20'h0F0F0));
          void'(env.host.flush(1, 1, 0, 20'h0));
        end
        for (int i = 0; i < 6; i++) begin
          int unsigned len = pick_len(i[0]);
          void'(env.host.insert(tb_rand(0, 1), i[0], len, pick_prefix(i[0], len), 20'h77));
        end
        env.wait_cycles(tb_rand(1, round == 1 ? 40 : 1500));
        env.reset(tb_rand(1, 20));
        env.sink.hold = 0;
        env.wait_init();
        // Keys keep coming: the tables must read empty now.
        settle(500);
        check_clean();
      end
    endtask
  endclass

  route_reset_test route_reset_inst = new();
endpackage
