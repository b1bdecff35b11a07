// Random mix on a fixed seed: inserts, replaces, deletes, flushes, row reads and clears,
// rehashes and bad commands, random key gaps and output stalls, one reset under traffic;
// single-bit flips in random rows at any time, double-bit flips made with no command
// outstanding (so the model's predictions see them) and repaired later; SLOT_RATIO
// changes under traffic; ENTRIES against the model with no command outstanding.
package em_random_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_random_test extends em_test;
    function new();
      super.new("em_random");
      required = '{
          "reset_under_traffic",
          "random_single_flip",
          "random_double_flip",
          "random_ratio_change",
          "entries_checked"
      };
      max_cycles = 4_000_000;
    endfunction

    function void one_command();
      ilx_em_hkey_t keys[$];
      int pick = tb_rand(0, 99);
      env.keys.refresh();
      keys = env.keys.present;
      if (pick < 45 || keys.size() < 20) begin
        ilx_em_hkey_t k = em_key_source::random_hkey(-1, tb_rand(0, 3));
        void'(env.host.insert(
            k.kind, k.table_id, k.value, 20'(tb_rand(0, 20'hFFFFF)), 12'(tb_rand(0, 4095))
        ));
      end else if (pick < 55) begin
        ilx_em_hkey_t k = keys[tb_rand(0, keys.size()-1)];
        void'(env.host.insert(
            k.kind, k.table_id, k.value, 20'(tb_rand(0, 20'hFFFFF)), 12'(tb_rand(0, 4095))
        ));
      end else if (pick < 80) begin
        ilx_em_hkey_t k = tb_chance(
            80
        ) ? keys[tb_rand(
            0, keys.size()-1
        )] : em_key_source::random_hkey();
        void'(env.host.delete_key(k.kind, k.table_id, k.value));
      end else if (pick < 83) begin
        void'(env.host.flush(ilx_em_kind_e'(tb_rand(0, 2)), 12'(tb_rand(0, 3))));
      end else if (pick < 91) begin
        void'(env.host.row_cmd(tb_chance(30), tb_rand(0, EM_WAYS - 1), tb_rand(0, TB_EM_ROWS - 1)));
      end else if (pick < 93) begin
        void'(env.host.rehash(tb_rand(0, EM_WAYS - 1), tb_rand64()));
      end else begin
        void'(env.host.rehash(tb_rand(0, 7), tb_chance(50) ? 64'h0 : tb_rand64()));
      end
    endfunction

    bit flipped[int];  // rows flipped once already (way * rows + row): never flipped again
    int damaged[$];  // rows with a double-bit error, for the repair

    // A row not flipped before; valid ones when `valid_only`.
    function int fresh_row(bit valid_only);
      for (int tries = 0; tries < 200; tries++) begin
        int w = tb_rand(0, EM_WAYS - 1);
        int r = tb_rand(0, TB_EM_ROWS - 1);
        if (flipped.exists(w * TB_EM_ROWS + r)) continue;
        if (valid_only && !env.model.img[w][r].valid) continue;
        return w * TB_EM_ROWS + r;
      end
      return -1;
    endfunction

    // ENTRIES[k] as the interface counts them (the model's count), with no command outstanding.
    task check_entries(string where);
      for (int k = 0; k < int'(EM_NUM_KINDS); k++)
        env.expect_reg(REG_ENTRIES0 + 12'(4 * k), 32'(env.model.entries[k]), $sformatf(
                       "%s: ENTRIES[%0d]", where, k));
      tb_cover("entries_checked");
    endtask

    virtual task run();
      int unsigned reset_at = tb_rand(300, 900);
      env.keys.enabled = 1;
      env.keys.gap_pct = tb_rand(0, 30);
      env.sink.stall_pct = tb_rand(0, 30);
      env.host.gap_pct = 20;
      env.host.cpl_stall_pct = 20;
      env.keys.bad_kind_pct = 3;
      for (int i = 0; i < 2000 && !tb_stop_request; i++) begin
        one_command();
        while (env.host.outstanding.size() > 6) env.wait_cycles(1);
        // Single-bit flips: corrected wherever they are met, so they may land at any time.
        if (tb_chance(5)) begin
          int key = fresh_row(0);
          if (key >= 0) begin
            flipped[key] = 1;
            env.flips.flip(key / TB_EM_ROWS, key % TB_EM_ROWS, tb_rand(0, EM_CODE_W - 1));
            tb_cover("random_single_flip");
          end
        end
        if (i % 100 == 40) begin
          int key;
          env.wait_idle();
          key = fresh_row(1);
          if (key >= 0) begin
            flipped[key] = 1;
            damaged.push_back(key);
            // Not the valid and kind bits: a cleared uncorrectable row counts against the kind
            // as read, which the ENTRIES check below then knows.
            env.flips.double_flip(key / TB_EM_ROWS, key % TB_EM_ROWS, 1, tb_rand(0, 90),
                                  tb_rand(91, 171));
            tb_cover("random_double_flip");
          end
        end
        // CONTROL.SLOT_RATIO changed under traffic: in force from the next slot cycle.
        if (i % 150 == 75) begin
          env.set_slot_ratio(tb_rand(16, 256));
          tb_cover("random_ratio_change");
        end
        if (i % 100 == 80) begin
          env.wait_idle();
          foreach (damaged[j]) env.repair_row(damaged[j] / TB_EM_ROWS, damaged[j] % TB_EM_ROWS);
          damaged.delete();
        end
        if (i == reset_at) begin
          env.wait_cycles(tb_rand(0, 500));
          env.reset();
          env.wait_init();
          damaged.delete();  // init writes every row
          tb_cover("reset_under_traffic");
        end
        if (i % 500 == 499) begin
          env.wait_idle();
          void'(env.compare_rows($sformatf("after %0d commands", i + 1)));
          check_entries($sformatf("after %0d commands", i + 1));
        end
      end
      env.drain();
      void'(env.compare_rows("at the end"));
      check_entries("at the end");
    endtask
  endclass

  em_random_test em_random_inst = new();
endpackage
