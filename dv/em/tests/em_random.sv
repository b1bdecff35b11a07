// Random mix on a fixed seed: inserts, replaces, deletes, flushes, row reads and clears,
// rehashes and bad commands, random key gaps and output stalls, one reset under traffic.
package em_random_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_random_test extends em_test;
    function new();
      super.new("em_random");
      required   = '{"reset_under_traffic"};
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
        if (i == reset_at) begin
          env.wait_cycles(tb_rand(0, 500));
          env.reset();
          env.wait_init();
          tb_cover("reset_under_traffic");
        end
        if (i % 500 == 499) begin
          env.wait_idle();
          void'(env.compare_rows($sformatf("after %0d commands", i + 1)));
        end
      end
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_random_test em_random_inst = new();
endpackage
