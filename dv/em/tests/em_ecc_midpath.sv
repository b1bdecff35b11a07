// Double-bit error met by a move's re-read: at the first re-read (nothing written), and
// after one copy (the copy's source row is cleared): ECC_ERROR, no key in two rows, every
// key found; then repair and re-insert. The flip is made between the search read and the
// re-read: the watched row's reads are seen at the macro, and no key looked up meanwhile
// has a candidate there.
package em_ecc_midpath_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_midpath_test extends em_test;
    function new();
      super.new("em_ecc_midpath");
      required = '{
          "midpath_uncorr_first",
          "midpath_uncorr_after_copy",
          "midpath_no_key_twice",
          "reinsert_ok"
      };
      max_cycles = 4_000_000;
    endfunction

    function int row_key(em_node_t n);
      return n.way * TB_EM_ROWS + n.row;
    endfunction

    // Flip `target` once `trigger` has been read `reads` times.
    task flip_after_reads(em_node_t trigger, int unsigned reads, em_node_t target, em_cmd c);
      int unsigned seen = 0;
      while (!c.done && !tb_stop_request) begin
        while (ram_mon.accesses.size() != 0) begin
          em_access_t a = ram_mon.accesses.pop_front();
          if (a.way == trigger.way && a.row == trigger.row && !a.write) seen++;
        end
        if (seen >= reads) begin
          env.flips.double_flip(target.way, target.row, 0);
          return;
        end
        @(posedge env.vif.clk);
      end
      tb_error($sformatf(
               "%s completed before the trigger row %0d.%0d was read %0d times",
               c.text,
               trigger.way,
               trigger.row,
               reads
               ));
    endtask

    // One case: `after_copy` 0 fails the first re-read, 1 the second. Expected outcomes are
    // the interface's ECC cases: before the first copy of a path ECC_ERROR with nothing
    // written; after a copy the copied entry's source cleared, then ECC_ERROR.
    task one_case(bit after_copy, output bit built);
      em_cmd c;
      ilx_em_hkey_t k;
      em_node_t path[$], nodes[$], trigger, target;
      built = 0;
      for (int tries = 0; tries < 20; tries++) begin
        if (!env.find_mover(after_copy ? 2 : 1, 5, 3000, k, path, nodes)) return;
        if (em_ref_model::node_count(
                nodes, path[1].way, path[1].row
            ) == 1 && (!after_copy || em_ref_model::node_count(
                nodes, path[2].way, path[2].row
            ) == 1)) begin
          built = 1;
          break;
        end
      end
      if (!built) return;
      trigger = path[1];
      target  = after_copy ? path[2] : path[1];
      ram_mon.watched.delete();
      ram_mon.watched[row_key(trigger)] = 1;
      env.keys.avoid.delete();
      env.keys.avoid[row_key(trigger)] = 1;
      env.keys.avoid[row_key(target)]  = 1;
      env.wait_cycles(30);  // keys that may read the rows have left
      ram_mon.accesses.delete();
      env.model.reread_uncorr[row_key(target)] = 1;
      c = env.host.insert(k.kind, k.table_id, k.value, 20'h4242, 12'h42);
      if (c.exp.status != EM_ST_ECC_ERROR)
        tb_error($sformatf("model: mid-path case predicts status %0d", c.exp.status));
      // First re-read case: the flip follows the search's (or probe's) read of the row;
      // after a copy: it follows the re-read of the row before it on the path.
      flip_after_reads(trigger, after_copy ? 2 : 1, target, c);
      env.wait_done(c);
      if (c.status() == EM_ST_ECC_ERROR)
        tb_cover(after_copy ? "midpath_uncorr_after_copy" : "midpath_uncorr_first");
      ram_mon.watched.delete();
      env.keys.avoid.delete();
      env.wait_cycles(100);
      if (env.compare_rows(
              after_copy ? "after the mid-path stop" : "after the first re-read stop"
          ) == 0)
        tb_cover("midpath_no_key_twice");
      env.model.self_check("after the mid-path case");
      env.lookup_all("after the mid-path case");
      env.repair_row(target.way, target.row);
      env.insert(k, 20'h4242, 12'h42, c);
    endtask

    virtual task run();
      bit built;
      int unsigned cases = 0;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.fill(EM_WAYS * TB_EM_ROWS * 90 / 100, -1, -1, 4, 0);
      env.wait_idle();
      env.keys.gap_pct = 0;  // update slots 64 cycles apart
      for (int i = 0; i < 4; i++) begin
        one_case(i % 2, built);
        if (built) cases++;
      end
      if (cases < 2) tb_error($sformatf("only %0d mid-path cases built", cases));
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_ecc_midpath_test em_ecc_midpath_inst = new();
endpackage
