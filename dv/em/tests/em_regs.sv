// Registers: the APB map (values, access rules, pslverr cases), CONTROL, STATUS, EPOCH,
// ENTRIES, SEED, the counters against the testbench's counts, and the interrupt.
package em_regs_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_regs_test extends em_test;
    function new();
      super.new("em_regs");
      required   = '{"irq_cmd_error"};
      max_cycles = 600_000;
    endfunction

    task expect_err(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb, string what);
      logic [31:0] rdata;
      bit err;
      env.apb.access(write, addr, data, strb, rdata, err);
      if (!err) tb_error($sformatf("no pslverr for %s (%03h)", what, addr));
      else tb_cover($sformatf("pslverr_%s", what));
    endtask

    virtual task run();
      em_cmd c;
      logic [31:0] value;
      longint unsigned st_count[EM_NUM_STATUS];
      env.expect_reg(REG_ID, EM_ID_VALUE, "ID");
      env.expect_reg(REG_VERSION, EM_VERSION_VALUE, "VERSION");
      env.expect_reg(REG_PARAM_ROWS, TB_EM_ROWS, "PARAM_ROWS");
      env.expect_reg(REG_PARAM_EM, {7'd0, 9'(TB_EM_SEARCH), 8'(TB_OUT_CREDITS), 8'(EM_WAYS)},
                     "PARAM_EM");
      env.expect_reg(REG_CONTROL, 32'(env.slot_ratio), "CONTROL after reset");
      env.expect_reg(REG_STATUS, 32'h9, "STATUS idle (init done, command path empty)", 32'hF);
      env.expect_reg(REG_EPOCH, 0, "EPOCH after reset");
      env.expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
      env.expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
      env.expect_seeds("after reset");
      // Access rules.
      expect_err(1, REG_ID, 32'h1, 4'hF, "write_ro");
      expect_err(0, REG_ECC_CE_POP, 0, 4'h0, "read_wo");
      expect_err(0, 12'h3F0, 0, 4'h0, "unmapped");
      expect_err(0, 12'h022, 0, 4'h0, "unaligned");
      expect_err(1, REG_CONTROL, 32'd64, 4'h3, "pstrb");
      expect_err(1, REG_CONTROL, 32'd15, 4'hF, "ratio_15");
      expect_err(1, REG_CONTROL, 32'd257, 4'hF, "ratio_257");
      env.expect_reg(REG_CONTROL, 32'(env.slot_ratio), "CONTROL after refused writes");
      env.apb.wr(REG_CONTROL, 32'd16);
      env.expect_reg(REG_CONTROL, 32'd16, "CONTROL = 16");
      env.apb.wr(REG_CONTROL, 32'd256);
      env.expect_reg(REG_CONTROL, 32'd256, "CONTROL = 256");
      env.apb.wr(REG_CONTROL, 32'(env.slot_ratio));
      // Traffic, then counters.
      env.keys.enabled = 1;
      env.keys.gap_pct = 20;
      env.keys.bad_kind_pct = 5;
      env.sink.stall_pct = 20;
      env.fill(400, -1, -1, 4, 0);
      for (int i = 0; i < 50; i++) begin
        ilx_em_hkey_t k = em_key_source::random_hkey();
        void'(env.host.delete_key(k.kind, k.table_id, k.value));  // mostly NOT_FOUND
      end
      void'(env.host.rehash(0, 0));  // BAD_COMMAND
      env.wait_idle();
      env.drain();
      env.wait_cycles(20);
      env.expect_reg(REG_EPOCH, 32'(env.model.epoch), "EPOCH");
      for (int k = 0; k < int'(EM_NUM_KINDS); k++)
        env.expect_reg(REG_ENTRIES0 + 12'(4 * k), 32'(env.model.entries[k]), $sformatf(
                       "ENTRIES[%0d]", k));
      env.expect_reg(REG_KEY_COUNT, 32'(env.n_accepted), "KEY_COUNT");
      env.expect_reg(REG_RESULT_COUNT, 32'(env.sb.n_results), "RESULT_COUNT");
      env.expect_reg(REG_CMD_COUNT, 32'(env.host.n_cpl), "CMD_COUNT");
      env.expect_reg(REG_CPL_COUNT, 32'(env.host.n_cpl), "CPL_COUNT");
      env.expect_reg(REG_HIT_COUNT, 32'(env.sb.n_hits), "HIT_COUNT");
      env.expect_reg(REG_LOOKUP_ERR_COUNT, 32'(env.sb.n_ecc + env.sb.n_bad_kind),
                     "LOOKUP_ERR_COUNT");
      foreach (st_count[s]) st_count[s] = 0;
      foreach (env.host.done_cmds[i]) st_count[env.host.done_cmds[i].status()]++;
      foreach (st_count[s])
        env.expect_reg(REG_STATUS_COUNT0 + 12'(4 * s), 32'(st_count[s]), $sformatf(
                       "STATUS_COUNT[%0d]", s));
      // Interrupt: command error.
      env.expect_reg(REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after NOT_FOUND and BAD_COMMAND", 32'h4);
      if (env.vif.irq !== 1'b0) tb_error("irq_o high with IRQ_ENABLE 0");
      env.apb.wr(REG_IRQ_ENABLE, 32'h4);
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with IRQ_STATUS[2] and its enable set");
      else tb_cover("irq_cmd_error");
      env.apb.wr(REG_IRQ_STATUS, 32'h4);  // W1C
      env.wait_cycles(2);
      env.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C", 32'h4);
      if (env.vif.irq !== 1'b0) tb_error("irq_o high after IRQ_STATUS[2] was cleared");
      env.apb.wr(REG_IRQ_ENABLE, 32'h0);
    endtask
  endclass

  em_regs_test em_regs_inst = new();
endpackage
