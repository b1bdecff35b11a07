// Registers at the top: reset values, read/write, W1C, pslverr cases (an erroring access
// changes nothing), the two ECC logs' registers, counters and the command-error interrupt.
package regs_access_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_acl_tb_pkg::*;

  class regs_access_test extends ilx_acl_test;
    function new();
      super.new("regs_access");
      max_cycles = 1_000_000;
    endfunction

    virtual function void configure();
      super.configure();
      env.keys.enabled   = 0;  // counters are checked from zero
      env.sink.stall_pct = 10;
    endfunction

    task expect_reg(logic [11:0] addr, logic [31:0] want, string what, logic [31:0] mask = '1);
      logic [31:0] v;
      bit err;
      env.apb.read(addr, v, err);
      if (err) tb_error($sformatf("%s (%03h): read returned pslverr", what, addr));
      else if ((v & mask) != (want & mask))
        tb_error($sformatf("%s (%03h) = %08h, expected %08h (mask %08h)", what, addr, v, want, mask
                 ));
    endtask

    task expect_err_read(logic [11:0] addr, string what);
      logic [31:0] v;
      bit err;
      env.apb.read(addr, v, err);
      if (!err) tb_error($sformatf("read of %s (%03h) gave no pslverr", what, addr));
    endtask

    task expect_err_write(logic [11:0] addr, logic [31:0] data, string what,
                          logic [3:0] strb = 4'hF);
      bit err;
      env.apb.write(addr, data, err, strb);
      if (!err) tb_error($sformatf("write of %s (%03h) gave no pslverr", what, addr));
    endtask

    task check_reset_values();
      expect_reg(REG_ID, 32'h494C_5850, "ID");
      expect_reg(REG_VERSION, 32'h0001_0000, "VERSION");
      expect_reg(REG_PARAM_VRF, TB_VRF_COUNT, "PARAM_VRF");
      expect_reg(REG_PARAM_NODE, TB_NODE_DEPTH, "PARAM_NODE");
      expect_reg(REG_PARAM_RESULT, TB_RESULT_DEPTH, "PARAM_RESULT");
      expect_reg(
          REG_PARAM_ACL, {
          8'(TB_OUT_CREDITS), 8'(TB_ACL_TABLES), 8'(TB_ACL_STAGE_DEPTH), 8'(TB_RULES_PER_BUCKET)},
          "PARAM_ACL");
      expect_reg(REG_PARAM_ACL_MEM, {16'(TB_RULE_ROWS), 16'(TB_CUT_DEPTH)}, "PARAM_ACL_MEM");
      expect_reg(REG_CTRL, TB_SLOT_RATIO, "CTRL", 32'h1FF);
      expect_reg(REG_STATUS, 32'h9, "STATUS (init done, idle, command FIFO empty)", 32'hF);
      expect_reg(REG_EPOCH, 0, "EPOCH");
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS", 32'h7);
      expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE", 32'h7);
      expect_reg(REG_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT");
      expect_reg(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT");
      expect_reg(ADDR_ECC_CE_STATUS, 0, "ECC_CE_STATUS", 32'h11F);
      expect_reg(ADDR_ECC_CE_HEAD0, 0, "ECC_CE_HEAD0 (no record)", 32'h8000_0000);
      expect_reg(ADDR_ECC_UE_STATUS, 0, "ECC_UE_STATUS", 32'h11F);
      expect_reg(ADDR_ECC_UE_HEAD0, 0, "ECC_UE_HEAD0 (no record)", 32'h8000_0000);
      expect_reg(REG_KEY_COUNT, 0, "KEY_COUNT");
      expect_reg(REG_RESULT_COUNT, 0, "RESULT_COUNT");
      expect_reg(REG_CMD_COUNT, 0, "CMD_COUNT");
      expect_reg(REG_CPL_COUNT, 0, "CPL_COUNT");
      for (int s = 0; s < NUM_STATUS; s++)
        expect_reg(REG_STATUS_COUNT0 + 12'(4 * s), 0, $sformatf("STATUS_COUNT[%0d]", s));
      for (int p = 0; p < NUM_POOLS; p++)
        expect_reg(reg_free_words(p), init_free_words(p), $sformatf("FREE_WORDS[%0d]", p));
      if (env.vif.irq !== 1'b0) tb_error("irq_o not low after reset");
    endtask

    task check_pslverr();
      logic [11:0] unmapped  [$];
      logic [11:0] read_only [$];
      logic [31:0] old_values[$];
      unmapped = '{
          12'h01C,
          ADDR_OLD_LOST_WORDS,
          12'h038,
          12'h03C,
          12'h070,
          12'h07C,
          12'h0A4,
          12'h0AC,
          12'h0C4,
          12'h0C8,
          12'h0FC,
          12'h14C,
          12'h200,
          12'h800,
          12'hFFC
      };
      foreach (unmapped[i]) begin
        expect_err_read(unmapped[i], "an unmapped word");
        expect_err_write(unmapped[i], '1, "an unmapped word");
      end
      read_only = '{
          REG_ID,
          REG_VERSION,
          REG_PARAM_VRF,
          REG_PARAM_ACL_MEM,
          REG_STATUS,
          REG_EPOCH,
          REG_ECC_CORR_COUNT,
          REG_ECC_UNCORR_COUNT,
          ADDR_ECC_CE_HEAD0,
          ADDR_ECC_CE_HEAD1,
          ADDR_ECC_CE_HEAD2,
          ADDR_ECC_UE_HEAD0,
          ADDR_ECC_UE_HEAD1,
          ADDR_ECC_UE_HEAD2,
          REG_KEY_COUNT,
          REG_CPL_COUNT,
          REG_STATUS_COUNT0 + 12'h8,
          reg_free_words(0),
          reg_free_words(18)
      };
      foreach (read_only[i]) begin
        logic [31:0] v;
        env.apb.rd(read_only[i], v);
        old_values.push_back(v);
      end
      foreach (read_only[i]) expect_err_write(read_only[i], 32'h5A5A_5A5A, "a read-only register");
      foreach (read_only[i])
        expect_reg(read_only[i], old_values[i], "read-only register after a write");
      expect_err_read(ADDR_ECC_CE_POP, "ECC_CE_POP");
      expect_err_read(ADDR_ECC_UE_POP, "ECC_UE_POP");
      expect_err_read(ADDR_ECC_FILTER_CLEAR, "ECC_FILTER_CLEAR");
      expect_err_write(ADDR_ECC_CE_POP, 0, "ECC_CE_POP with pstrb 0x1", 4'h1);
      expect_err_write(ADDR_ECC_FILTER_CLEAR, 3, "ECC_FILTER_CLEAR with pstrb 0x3", 4'h3);
      expect_err_write(ADDR_ECC_UE_STATUS, 32'h100, "ECC_UE_STATUS with pstrb 0x2", 4'h2);
      // CTRL: illegal ratios and partial strobes change nothing.
      env.apb.wr(REG_CTRL, 100);
      expect_err_write(REG_CTRL, 15, "CTRL = 15");
      expect_err_write(REG_CTRL, 257, "CTRL = 257");
      expect_err_write(REG_CTRL, 0, "CTRL = 0");
      expect_err_write(REG_CTRL, 32, "CTRL with pstrb 0x1", 4'h1);
      expect_err_write(REG_IRQ_ENABLE, 7, "IRQ_ENABLE with pstrb 0x3", 4'h3);
      expect_reg(REG_CTRL, 100, "CTRL after erroring writes", 32'h1FF);
      expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after an erroring write", 32'h7);
      foreach (unmapped[i]) expect_reg(REG_ID, 32'h494C_5850, "ID after unmapped writes");
    endtask

    // ECC log registers with both logs empty: the W1C status bits, pops and filter clears
    // are writable and change nothing.
    task check_ecc_log_regs();
      bit err;
      logic [11:0] writable[$];
      writable = '{
          ADDR_ECC_CE_STATUS,
          ADDR_ECC_UE_STATUS,
          ADDR_ECC_CE_POP,
          ADDR_ECC_UE_POP,
          ADDR_ECC_FILTER_CLEAR
      };
      foreach (writable[i]) begin
        env.apb.write(writable[i], '1, err);
        if (err) tb_error($sformatf("write of %03h returned pslverr", writable[i]));
        env.apb.write(writable[i], 32'h0, err);
        if (err) tb_error($sformatf("write of %03h returned pslverr", writable[i]));
      end
      expect_reg(ADDR_ECC_CE_STATUS, 0, "ECC_CE_STATUS after writes to the empty logs", 32'h11F);
      expect_reg(ADDR_ECC_UE_STATUS, 0, "ECC_UE_STATUS after writes to the empty logs", 32'h11F);
      expect_reg(ADDR_ECC_CE_HEAD0, 0, "ECC_CE_HEAD0 after a pop of the empty log", 32'h8000_0000);
      expect_reg(ADDR_ECC_UE_HEAD0, 0, "ECC_UE_HEAD0 after a pop of the empty log", 32'h8000_0000);
      expect_reg(REG_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT");
      expect_reg(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT");
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS with both logs empty", 32'h3);
    endtask

    task check_rw();
      int unsigned ratios[$];
      ratios = '{16, 17, 64, 255, 256, 128};
      foreach (ratios[i]) begin
        env.apb.wr(REG_CTRL, ratios[i]);
        expect_reg(REG_CTRL, ratios[i], $sformatf("CTRL after writing %0d", ratios[i]), 32'h1FF);
      end
      env.apb.wr(REG_CTRL, TB_SLOT_RATIO);
      env.apb.wr(REG_IRQ_ENABLE, 5);
      expect_reg(REG_IRQ_ENABLE, 5, "IRQ_ENABLE", 32'h7);
      env.apb.wr(REG_IRQ_ENABLE, 0);
      expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE", 32'h7);
    endtask

    // Command error: a completion with status >= OUT_OF_MEMORY sets IRQ_STATUS[2] (W1C).
    task check_cmd_irq();
      ilx_cmd c;
      logic [31:0] v;
      c = env.host.insert(0, 0, 40, '0, 20'h1);  // BAD_LENGTH
      env.host.wait_done(c);
      env.wait_cycles(4);
      expect_reg(REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after a BAD_LENGTH completion", 32'h7);
      if (env.vif.irq !== 1'b0) tb_error("irq_o high with IRQ_ENABLE 0");
      env.apb.wr(REG_IRQ_ENABLE, 4);
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b1) tb_error("irq_o low with a command error enabled");
      env.apb.wr(REG_IRQ_STATUS, 32'h3);  // other bits: no effect
      expect_reg(REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after writing 1 to other bits", 32'h7);
      env.apb.wr(REG_IRQ_STATUS, 32'h4);
      expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C", 32'h7);
      env.wait_cycles(2);
      if (env.vif.irq !== 1'b0) tb_error("irq_o high after the W1C");
      // NOT_FOUND (status 2) is not a command error.
      c = env.host.delete(0, 0, 8, 64'h0A00_0000_0000_0000);
      env.host.wait_done(c);
      env.wait_cycles(4);
      expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after NOT_FOUND", 32'h7);
      env.apb.wr(REG_IRQ_ENABLE, 0);
    endtask

    // Counters against what the testbench saw, at a quiet point.
    task check_counters();
      ilx_cmd c;
      int unsigned n_status[NUM_STATUS];
      logic [31:0] v;
      foreach (n_status[s]) n_status[s] = 0;
      env.insert(0, 0, 16, 64'h0A01_0000_0000_0000, 20'h11, c);
      env.insert(0, 0, 16, 64'h0A01_0000_0000_0000, 20'h12, c);
      env.delete(0, 1, 48, 64'h2001_0DB8_0000_0000, c);
      env.insert(VRF_W'(TB_VRF_COUNT), 0, 8, 64'h0B00_0000_0000_0000, 20'h1, c);
      env.keys.enabled = 1;
      env.wait_cycles(3000);
      env.keys.enabled = 0;
      wait_for_quiet(200);
      env.wait_cycles(100);
      foreach (env.host.accepted[i])
        if (env.host.accepted[i].done && !env.host.accepted[i].aborted)
          n_status[env.host.accepted[i].status]++;
      expect_reg(REG_KEY_COUNT, 32'(env.keys.n_accepted), "KEY_COUNT");
      expect_reg(REG_RESULT_COUNT, 32'(env.sb.n_results), "RESULT_COUNT");
      expect_reg(REG_CMD_COUNT, 32'(env.host.n_accepted()), "CMD_COUNT");
      expect_reg(REG_CPL_COUNT, 32'(env.host.n_cmds_done), "CPL_COUNT");
      for (int s = 0; s < NUM_STATUS; s++)
        expect_reg(REG_STATUS_COUNT0 + 12'(4 * s), n_status[s], $sformatf("STATUS_COUNT[%0d]", s));
      expect_reg(REG_EPOCH, 32'(env.host.epoch_lo), "EPOCH (the last completion's epoch)");
      if (env.keys.n_accepted < 1000) tb_error("too few keys for the counter check");
    endtask

    virtual task run();
      check_reset_values();
      check_pslverr();
      check_ecc_log_regs();
      check_rw();
      check_cmd_irq();
      check_counters();
    endtask
  endclass

  regs_access_test regs_access_inst = new();
endpackage
