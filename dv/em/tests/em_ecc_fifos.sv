// Double-bit errors in the command FIFO (a queued command completes ECC_ERROR with its code
// and tag, not executed), the completion FIFO (bit 88 set), the result FIFO (the result keeps
// its place, ecc 1) and the uncorrectable log's RAM (HEAD0[23]). FIFO words are found from
// write addresses; a case whose word is not in the RAM unread is retargeted or fails.
package em_ecc_fifos_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_fifos_test extends em_test;
    localparam int unsigned CMD_CANDIDATES = 8;  // READ_ROWs tried as the damaged command

    function new();
      super.new("em_ecc_fifos");
      required = '{"cmd_fifo_uncorr", "cpl_fifo_uncorr", "result_fifo_uncorr", "log_damaged"};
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

    // Last word written to `path` from cycle `since` on, -1 if none; `read_after` says
    // whether that word was read after its write (macro RAMs only: flop reads are not seen).
    function int last_write(string path, longint unsigned since, output bit read_after);
      int word = -1;
      read_after = 0;
      foreach (fifo_mon.accesses[i]) begin
        if (fifo_mon.accesses[i].ram_path != path || fifo_mon.accesses[i].cycle < since) continue;
        if (fifo_mon.accesses[i].write) begin
          word = fifo_mon.accesses[i].word;
          read_after = 0;
        end else if (fifo_mon.accesses[i].word == word) read_after = 1;
      end
      return word;
    endfunction

    // RAMs written from `since` on whose path names a log (the ECC log RAMs).
    function void log_rams(longint unsigned since, ref string paths[$]);
      bit seen[string];
      paths.delete();
      foreach (fifo_mon.accesses[i]) begin
        string p = fifo_mon.accesses[i].ram_path;
        if (!fifo_mon.accesses[i].write || fifo_mon.accesses[i].cycle < since) continue;
        if (ilx_sram_fault_pkg::find_text(p, "log", 0) < 0 || seen.exists(p)) continue;
        seen[p] = 1;
        paths.push_back(p);
      end
    endfunction

    // Damaged command: READ_ROWs queued behind a running rehash, one at a time; the first
    // whose beat sits in the FIFO's RAM unread takes the flip (a FIFO or the framer may hold
    // the next command in registers outside the RAM). A READ_ROW changes nothing, so the
    // others complete as the model said.
    task cmd_fifo_case(string cmd_path);
      em_cmd rehash, c, damaged;
      logic [63:0] seed = 64'hA5A5_1234_0000_0001;
      rehash = env.host.rehash(0, seed);
      for (int i = 0; i < 3; i++) void'(env.host.row_cmd(0, 1, i));
      env.wait_cycles(200);
      damaged = null;
      for (int i = 0; i < CMD_CANDIDATES && damaged == null && !rehash.done; i++) begin
        longint unsigned since = tb_cycle;
        int word;
        bit was_read;
        c = env.host.row_cmd(0, 3, i);
        while (!c.sent && !rehash.done) env.wait_cycles(1);
        env.wait_cycles(20);
        word = last_write(cmd_path, since, was_read);
        if (word < 0 || was_read || rehash.done) continue;
        ilx_sram_fault_pkg::flip(cmd_path, word, 100);
        ilx_sram_fault_pkg::flip(cmd_path, word, 101);
        c.exp = env.model.base_cpl(EM_READ_ROW, c.exp.tag);
        c.exp.status = EM_ST_ECC_ERROR;
        c.text = {c.text, " (damaged in the command FIFO)"};
        damaged = c;
        tb_info($sformatf("command FIFO word %0d damaged: %s", word, c.text));
      end
      if (damaged == null) begin
        tb_error($sformatf(
                 "command FIFO case not built: no candidate beat held unread in the RAM (rehash done %0d)",
                 rehash.done));
        tb_stop_request = 1;
        return;
      end
      env.wait_done(damaged, 3_000_000);
      if (damaged.status() == EM_ST_ECC_ERROR) tb_cover("cmd_fifo_uncorr");
      env.wait_idle();
    endtask

    // Completions held: the last one written, behind the head, is damaged.
    task cpl_fifo_case(string cpl_path);
      em_cmd queued[$];
      longint unsigned since = tb_cycle;
      int word;
      bit was_read;
      logic [31:0] st;
      env.host.cpl_hold = 1;
      for (int i = 0; i < 3; i++) queued.push_back(env.host.row_cmd(0, 2, i));
      env.wait_cycles(env.slot_ratio * 20);
      env.apb.rd(REG_STATUS, st);
      word = last_write(cpl_path, since, was_read);
      if (st[3] !== 1'b1 || word < 0 || was_read) begin
        tb_error($sformatf(
                 "completion FIFO case not built: STATUS %08h, word %0d read %0d", st, word, was_read
                 ));
        tb_stop_request = 1;
        return;
      end
      ilx_sram_fault_pkg::flip(cpl_path, word, 60);
      ilx_sram_fault_pkg::flip(cpl_path, word, 61);
      queued[$].cpl_ecc = 1;
      env.wait_cycles(5);
      env.host.cpl_hold = 0;
      env.wait_idle();
    endtask

    // Result FIFO (flops): output held, the last entry written is damaged in two bits.
    task result_fifo_case();
      string res_path = "";
      longint unsigned since;
      int word;
      bit was_read;
      foreach (ilx_sram_fault_pkg::flop_rams[i])
      if (ilx_sram_fault_pkg::find_text(ilx_sram_fault_pkg::flop_rams[i].ram_path, "result", 0) >= 0)
        res_path = ilx_sram_fault_pkg::flop_rams[i].ram_path;
      env.keys.bad_kind_pct = 0;
      env.wait_cycles(20);
      since = tb_cycle;
      env.sink.hold_low = 1;
      env.wait_cycles(40);
      word = res_path == "" ? -1 : last_write(res_path, since, was_read);
      if (word < 0) begin
        tb_error($sformatf("no result FIFO write seen (flop RAM '%s')", res_path));
        env.sink.hold_low = 0;
        return;
      end
      ilx_sram_fault_pkg::flip(res_path, word, 25);
      ilx_sram_fault_pkg::flip(res_path, word, 26);
      env.sb.fifo_damaged = 1;
      env.wait_cycles(5);
      env.sink.hold_low = 0;
      env.wait_cycles(100);
      if (env.sb.fifo_damaged != 0) tb_error("the damaged result left without its ecc flag");
    endtask

    // The uncorrectable log holds the FIFO cases' records; the last one written, still in
    // the log's RAM behind the head, is damaged: it reads with HEAD0[23] set, and the log
    // RAM's own error is logged (RAM id 9).
    task log_ram_case(longint unsigned since);
      string paths[$];
      logic [31:0] st, head0;
      int word;
      bit was_read;
      env.apb.rd(REG_ECC_UE_STATUS, st);
      log_rams(since, paths);
      if (paths.size() != 1 || st[4:0] < 2) begin
        tb_error($sformatf(
                 "log RAM case not built: %0d log RAMs written, %0d uncorrectable records",
                 paths.size(),
                 st[4:0]
                 ));
        return;
      end
      word = last_write(paths[0], since, was_read);
      ilx_sram_fault_pkg::flip(paths[0], word, 3);
      ilx_sram_fault_pkg::flip(paths[0], word, 4);
      env.wait_cycles(2);
      for (int i = 0; i < 24; i++) begin
        env.apb.rd(REG_ECC_UE_STATUS, st);
        if (st[4:0] == 0) break;
        env.apb.rd(REG_ECC_UE_HEAD0, head0);
        if (head0[31] !== 1'b1 || head0[30] !== 1'b1)
          tb_error($sformatf("uncorrectable log head HEAD0 %08h: valid or uncorrectable bit wrong",
                             head0));
        if (head0[23] === 1'b1) tb_cover("log_damaged");
        else if (head0[29:24] == EM_RAM_ID_UE_LOG) tb_cover("log_ram_error_logged");
        env.apb.wr(REG_ECC_UE_POP, 32'h1);
      end
    endtask

    virtual task run();
      string cmd_path = fifo_path("u_cmd_fifo.u_ram");
      string cpl_path = fifo_path("u_cpl_fifo.u_ram");
      longint unsigned start;
      logic [31:0] value;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 40 / 100, -1, -1, 4, 0);
      env.wait_idle();
      env.keys.gap_pct = 0;
      if (cmd_path == "" || cpl_path == "") return;
      start = tb_cycle;
      fifo_mon.accesses.delete();
      fifo_mon.watching = 1;
      cmd_fifo_case(cmd_path);
      if (!tb_stop_request) cpl_fifo_case(cpl_path);
      if (!tb_stop_request) result_fifo_case();
      env.wait_cycles(50);
      env.apb.rd(REG_ECC_UNCORR_COUNT, value);
      if (value < 3) tb_error($sformatf("ECC_UNCORR_COUNT %0d after three FIFO errors", value));
      if (!tb_stop_request) log_ram_case(start);
      fifo_mon.watching = 0;
      fifo_mon.accesses.delete();
      env.apb.rd(REG_ECC_UNCORR_COUNT, value);
      if (value < 4) tb_error($sformatf("ECC_UNCORR_COUNT %0d after four errors", value));
      env.drain();
    endtask
  endclass

  em_ecc_fifos_test em_ecc_fifos_inst = new();
endpackage
