// Double-bit errors in the command FIFO (a queued command completes ECC_ERROR with its code
// and tag, not executed), the completion FIFO (the completion leaves with bit 88 set) and the
// result FIFO (the result keeps its place, ecc 1). FIFO words are found from write addresses.
package em_ecc_fifos_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_fifos_test extends em_test;
    function new();
      super.new("em_ecc_fifos");
      required   = '{"cmd_fifo_uncorr", "cpl_fifo_uncorr"};
      max_cycles = 3_000_000;
    endfunction

    function string fifo_path(string suffix);
      ilx_sram_fault_pkg::path_list_t paths = ilx_sram_fault_pkg::find_ram(suffix);
      if (paths.size() != 1) begin
        tb_error($sformatf("%0d RAM wrappers end in %s", paths.size(), suffix));
        return "";
      end
      return paths[0];
    endfunction

    // Last word written to `path` since the log was cleared, -1 if none; `read_after` says
    // whether that word was read after its write.
    function int last_write(string path, output bit read_after);
      int word = -1;
      read_after = 0;
      foreach (fifo_mon.accesses[i]) begin
        if (fifo_mon.accesses[i].ram_path != path) continue;
        if (fifo_mon.accesses[i].write) begin
          word = fifo_mon.accesses[i].word;
          read_after = 0;
        end else if (fifo_mon.accesses[i].word == word) read_after = 1;
      end
      return word;
    endfunction

    virtual task run();
      em_cmd c, rehash, damaged, queued[$];
      string cmd_path = fifo_path("u_cmd_fifo.u_ram");
      string cpl_path = fifo_path("u_cpl_fifo.u_ram");
      int word;
      bit was_read;
      logic [AXIS_W-1:0] beat;
      logic [31:0] value;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 40 / 100, -1, -1, 4, 0);
      env.wait_idle();
      env.keys.gap_pct = 0;
      // Command FIFO: a long rehash runs, three commands queue behind it, then the one to
      // damage.
      rehash = env.host.rehash(0, 64'hA5A5_1234_0000_0001);
      for (int i = 0; i < 3; i++) queued.push_back(env.host.row_cmd(0, 1, i));
      env.wait_cycles(200);
      fifo_mon.accesses.delete();
      fifo_mon.watching = 1;
      beat = em_cmd_host::header(EM_INSERT, 16'h0);
      beat[205:204] = EM_KIND_IPV4;
      beat[191:64] = 128'h0102_0304 << 96;
      damaged = env.host.fifo_damaged(EM_INSERT, beat, "INSERT 1.2.3.4");
      env.wait_cycles(30);
      word = last_write(cmd_path, was_read);
      if (word < 0 || was_read || rehash.done) begin
        tb_error($sformatf(
                 "command FIFO case not built: word %0d read %0d rehash done %0d",
                 word,
                 was_read,
                 rehash.done
                 ));
      end else begin
        ilx_sram_fault_pkg::flip(cmd_path, word, 100);
        ilx_sram_fault_pkg::flip(cmd_path, word, 101);
      end
      env.wait_done(damaged, 3_000_000);
      if (damaged.status() == EM_ST_ECC_ERROR) tb_cover("cmd_fifo_uncorr");
      // Completion FIFO: completions held, the last one written is damaged.
      env.host.cpl_hold = 1;
      fifo_mon.accesses.delete();
      for (int i = 0; i < 3; i++) queued.push_back(env.host.row_cmd(0, 2, i));
      env.wait_cycles(env.slot_ratio * 20);
      word = last_write(cpl_path, was_read);
      if (word < 0) tb_error("no completion FIFO write seen");
      else begin
        ilx_sram_fault_pkg::flip(cpl_path, word, 60);
        ilx_sram_fault_pkg::flip(cpl_path, word, 61);
        queued[$].cpl_ecc = 1;
      end
      env.wait_cycles(5);
      env.host.cpl_hold = 0;
      fifo_mon.watching = 0;
      env.wait_idle();
      // Result FIFO (flops): output held, the last entry written is damaged in two bits of
      // what the result's layout makes its next_hop field.
      begin
        string res_path = "";
        foreach (ilx_sram_fault_pkg::flop_rams[i])
        if (ilx_sram_fault_pkg::find_text(
                ilx_sram_fault_pkg::flop_rams[i].ram_path, "result", 0
            ) >= 0)
          res_path = ilx_sram_fault_pkg::flop_rams[i].ram_path;
        env.keys.bad_kind_pct = 0;
        env.wait_cycles(20);
        fifo_mon.accesses.delete();
        fifo_mon.watching = 1;
        env.sink.hold_low = 1;
        env.wait_cycles(40);
        word = res_path == "" ? -1 : last_write(res_path, was_read);
        if (word < 0) tb_error($sformatf("no result FIFO write seen (flop RAM '%s')", res_path));
        else begin
          ilx_sram_fault_pkg::flip(res_path, word, 25);
          ilx_sram_fault_pkg::flip(res_path, word, 26);
          env.sb.fifo_damaged = 1;
        end
        env.wait_cycles(5);
        env.sink.hold_low = 0;
        fifo_mon.watching = 0;
        env.wait_cycles(100);
        if (env.sb.fifo_damaged != 0) tb_error("the damaged result left without its ecc flag");
      end
      env.apb.rd(REG_ECC_UNCORR_COUNT, value);
      if (value < 3) tb_error($sformatf("ECC_UNCORR_COUNT %0d after three FIFO errors", value));
      env.drain();
    endtask
  endclass

  em_ecc_fifos_test em_ecc_fifos_inst = new();
endpackage
