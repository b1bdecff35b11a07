// Every BAD_COMMAND case of the interface: seed 0, kind 3 (insert, delete, flush), way 5..7,
// row >= EM_ROWS, every code that is no opcode, a stray continuation, beat counts other than
// 1, tlast 0 on the first beat; a good command between each keeps completion order.
package em_bad_command_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_bad_command_test extends em_test;
    function new();
      super.new("em_bad_command");
      max_cycles = 400_000;
      required   = '{"seed_0", "kind_3_insert", "kind_3_delete", "kind_3_flush", "way_ge_5_rehash",
                     "way_ge_5_clear_row", "way_ge_5_read_row", "bad_commands_nothing_done"};
      if (TB_EM_ROWS < 16384) begin
        required.push_back("row_ge_em_rows_clear");
        required.push_back("row_ge_em_rows_read");
      end
    endfunction

    // A good command between the bad ones: an insert of a fresh key.
    function void good();
      ilx_em_hkey_t k = em_key_source::random_hkey();
      void'(env.host.insert(k.kind, k.table_id, k.value, 20'(tb_rand(1, 1000)), 12'h1));
    endfunction

    // Each case's point counts when its BAD_COMMAND completion matches the model.
    function void raw(logic [AXIS_W-1:0] beats[$], bit lasts[$], string text);
      em_cmd c = env.host.packet(beats, lasts, text);
      c.cover_name = text;
      good();
    endfunction

    virtual task run();
      em_cmd c;
      logic [AXIS_W-1:0] beat;
      env.keys.enabled = 1;
      env.keys.gap_pct = 20;
      env.sink.stall_pct = 20;
      env.host.gap_pct = 30;
      env.host.cpl_stall_pct = 30;
      good();
      c = env.host.rehash(1, 64'h0);
      c.cover_name = "seed_0";
      good();
      c = env.host.insert(EM_KIND_RESERVED, 12'd1, 128'h1, 20'h1, 12'h1);
      c.cover_name = "kind_3_insert";
      good();
      c = env.host.delete_key(EM_KIND_RESERVED, 12'd1, 128'h1);
      c.cover_name = "kind_3_delete";
      good();
      c = env.host.flush(EM_KIND_RESERVED, 12'd1);
      c.cover_name = "kind_3_flush";
      good();
      for (int w = 5; w < 8; w++) begin
        c = env.host.rehash(w, 64'h1234);
        c.cover_name = "way_ge_5_rehash";
        c = env.host.row_cmd(1, w, 0);
        c.cover_name = "way_ge_5_clear_row";
        c = env.host.row_cmd(0, w, 0);
        c.cover_name = "way_ge_5_read_row";
        good();
      end
      c = env.host.row_cmd(1, 0, TB_EM_ROWS);
      c.cover_name = "row_ge_em_rows_clear";
      c = env.host.row_cmd(0, 4, 16383);
      if (TB_EM_ROWS < 16384) c.cover_name = "row_ge_em_rows_read";
      good();
      // Codes that are no opcode: 0, 7..14, and 15 (a stray continuation at a packet start).
      foreach (int_codes[i]) begin
        beat = em_cmd_host::header(4'(int_codes[i]), 16'h0);
        raw('{beat}, '{1'b1}, $sformatf("code_%0d", int_codes[i]));
      end
      // Beat counts other than 1: 0, 2 (two beats, tlast on the second), 3, and 2 with a
      // single beat.
      beat = em_cmd_host::header(EM_INSERT, 16'h0, 0);
      raw('{beat}, '{1'b1}, "beats_0");
      beat = em_cmd_host::header(EM_INSERT, 16'h0, 2);
      raw('{beat, em_cmd_host::header(4'hF, 16'h0, 0)}, '{1'b0, 1'b1}, "beats_2");
      beat = em_cmd_host::header(EM_DELETE, 16'h0, 3);
      raw('{beat}, '{1'b1}, "beats_3");
      beat = em_cmd_host::header(EM_FLUSH, 16'h0, 2);
      raw('{beat}, '{1'b1}, "beats_2_one_beat");
      // tlast 0 on the first beat: the packet runs through the beat with tlast.
      beat = em_cmd_host::header(EM_INSERT, 16'h0, 1);
      raw('{beat, em_cmd_host::header(EM_INSERT, 16'h0, 1), em_cmd_host::header(4'hF, 16'h0, 0)},
          '{1'b0, 1'b0, 1'b1}, "tlast_0");
      env.wait_idle();
      env.drain();
      env.expect_reg(REG_STATUS_COUNT0 + 12'(4 * EM_ST_BAD_COMMAND), 32'(env.host.n_bad_expected()),
                     "STATUS_COUNT[BAD_COMMAND]");
      // Nothing done by a refused command: the epoch counts the good inserts only, seeds and
      // rows are the model's.
      env.expect_reg(REG_EPOCH, 32'(env.model.epoch), "EPOCH after the bad commands");
      env.expect_seeds("after the bad commands");
      if (env.compare_rows("after the bad commands") == 0) tb_cover("bad_commands_nothing_done");
    endtask

    int int_codes[$] = '{0, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  endclass

  em_bad_command_test em_bad_command_inst = new();
endpackage
