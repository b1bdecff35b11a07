// TABLE_FULL: random inserts until the first one; the table is unchanged by it (every row
// compared with the model through the macro models and read back with EM_READ_ROW).
package em_table_full_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_table_full_test extends em_test;
    function new(string name = "em_table_full");
      super.new(name);
      required   = '{"table_full_unchanged", "table_full", "read_row_every_row"};
      max_cycles = 3_000_000;
    endfunction

    virtual task run();
      em_cmd c;
      int unsigned fulls = 0;
      longint unsigned writes_before;
      env.sink.stall_pct = 10;
      env.keys.enabled   = 1;
      env.keys.gap_pct   = 40;
      env.fill(EM_WAYS * TB_EM_ROWS, -1, -1, 1, 1);
      env.wait_idle();
      // The fill stops at its first TABLE_FULL, the last command it sent.
      if (env.host.done_cmds.size() == 0 || env.host.done_cmds[$].exp.status != EM_ST_TABLE_FULL)
        tb_error("the fill ended without a TABLE_FULL");
      tb_metric("em_first_full_fill_pct", 100.0 * env.model.set_size() / (EM_WAYS * TB_EM_ROWS),
                "info");
      if (env.compare_rows("after the first TABLE_FULL") == 0) tb_cover("table_full_unchanged");
      // Every row read back with EM_READ_ROW, keys stopped so that every cycle is an update
      // slot: each completion's row state and fields checked against the model's row.
      env.keys.enabled = 0;
      for (int w = 0; w < EM_WAYS; w++)
      for (int r = 0; r < int'(TB_EM_ROWS) && !tb_stop_request; r++) begin
        void'(env.host.row_cmd(0, w, r));
        while (env.host.outstanding.size() > 8 && !tb_stop_request) env.wait_cycles(1);
      end
      env.wait_idle();
      env.keys.enabled = 1;
      tb_cover("read_row_every_row");
      // More inserts, one at a time: each TABLE_FULL writes nothing.
      for (int i = 0; i < 40; i++) begin
        ilx_em_hkey_t k = em_key_source::random_hkey();
        writes_before = ram_mon.way_writes[0] + ram_mon.way_writes[1] + ram_mon.way_writes[2] +
            ram_mon.way_writes[3] + ram_mon.way_writes[4];
        env.insert(k, 20'(i + 1), 12'(i), c);
        if (c.exp.status == EM_ST_TABLE_FULL) begin
          fulls++;
          if (ram_mon.way_writes[0] + ram_mon.way_writes[1] + ram_mon.way_writes[2] +
              ram_mon.way_writes[3] + ram_mon.way_writes[4] != writes_before)
            tb_error($sformatf("TABLE_FULL insert of %s wrote a way", em_ref_model::key_str(k)));
        end
      end
      tb_metric("em_table_full_count", fulls, "info");
      for (int i = 0; i < 32; i++) begin
        c = env.host.row_cmd(0, tb_rand(0, EM_WAYS - 1), tb_rand(0, TB_EM_ROWS - 1));
        env.wait_done(c);
      end
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_table_full_test em_table_full_inst = new();
endpackage
