// Double-bit errors on a drain's paths: a row one of its searches reads (skipped, as the
// model says), the first re-read of a drained entry's path (nothing written), a re-read
// after a copy (the copied entry's source cleared), and a drained entry's own row after its
// scan (copied as scanned); each rehash ends as the model predicts, every key is found
// after it, then repair and the rehash again.
package em_ecc_drain_path_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_tb_pkg::*;

  class em_ecc_drain_path_test extends em_test;
    function new();
      super.new("em_ecc_drain_path");
      required = '{
          "drain_search_skip",
          "drain_first_reread_uncorr",
          "drain_midpath_uncorr",
          "drain_scanned_row_uncorr",
          "lookup_all",
          "rehash_after_repair_ok"
      };
      max_cycles = 6_000_000;
    endfunction

    function int row_key(em_node_t n);
      return n.way * TB_EM_ROWS + n.row;
    endfunction

    // The drain of `way` as the model would run it now, on a copy of the model.
    function void plan_drain(int way, ref em_drain_step_t steps[$], output ilx_em_status_e status);
      em_ref_model m = env.model.clone();
      em_cpl_exp_t c;
      m.log_drain = 1;
      c = m.rehash(0, way, 64'h1);
      steps = m.drain_steps;
      status = c.status;
    endfunction

    // Nodes at (way, row) in step s's search list (own) and in every other step's (others).
    function void count_nodes(ref em_drain_step_t steps[$], input int s, input em_node_t n,
                              output int own, output int others);
      own = 0;
      others = 0;
      foreach (steps[i]) begin
        int c = em_ref_model::node_count(steps[i].nodes, n.way, n.row);
        if (i == s) own = c;
        else others += c;
      end
    endfunction

    // A drained entry whose path copies at least `copies` entries before its own, with the
    // rows it re-reads read once by its own search and by no other search of the drain.
    function int pick_step(ref em_drain_step_t steps[$], input int copies);
      foreach (steps[s]) begin
        bit ok = 1;
        if (steps[s].chain.size() < copies + 2) continue;
        for (int i = 1; i <= copies && ok; i++) begin
          int own, others;
          count_nodes(steps, s, steps[s].chain[i], own, others);
          if (own != 1 || others != 0) ok = 0;
        end
        if (ok) return s;
      end
      return -1;
    endfunction

    // Flip `target` once `trigger` has been read `reads` times at its macro.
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
      tb_error($sformatf("%s completed before row %0d.%0d was read %0d times", c.text, trigger.way,
                         trigger.row, reads));
    endtask

    // A re-read case: `copies` 1 fails the first re-read of the path (chain[1]), 2 the
    // re-read after one copy (chain[2], once chain[1] was read by the search and again).
    task reread_case(int copies, output bit built, output int way);
      em_drain_step_t steps[$];
      ilx_em_status_e planned;
      em_node_t trigger, target;
      em_cmd c;
      int s = -1;
      built = 0;
      for (way = 0; way < EM_WAYS && s < 0; way++) begin
        plan_drain(way, steps, planned);
        s = pick_step(steps, copies);
        if (s >= 0) break;
      end
      if (s < 0) return;
      built = 1;
      trigger = steps[s].chain[1];
      target = steps[s].chain[copies];
      tb_info($sformatf("drain of way %0d: entry %0d of %0d (row %0d), %0d copies before it", way,
                        s, steps.size(), steps[s].row, steps[s].chain.size() - 2));
      ram_mon.watched.delete();
      ram_mon.watched[row_key(trigger)] = 1;
      env.keys.avoid.delete();
      env.keys.avoid[row_key(trigger)] = 1;
      env.keys.avoid[row_key(target)] = 1;
      env.wait_cycles(30);  // keys that may read the rows have left
      ram_mon.accesses.delete();
      env.model.reread_uncorr[row_key(target)] = 1;
      c = env.host.rehash(way, tb_rand64() | 64'h1);
      if (c.exp.status != EM_ST_ECC_ERROR || c.exp.data != 32'(s))
        tb_error($sformatf("model: drain re-read case gives status %0d after %0d moves",
                           c.exp.status, c.exp.data));
      flip_after_reads(trigger, copies, target, c);
      env.wait_done(c, 3_000_000);
      if (c.status() == EM_ST_ECC_ERROR)
        tb_cover(copies == 1 ? "drain_first_reread_uncorr" : "drain_midpath_uncorr");
      ram_mon.watched.delete();
      env.keys.avoid.delete();
      env.expect_seeds("after the drain's re-read stop");
      void'(env.compare_rows("after the drain's re-read stop"));
      env.model.self_check("after the drain's re-read stop");
      env.lookup_all("after the drain's re-read stop");
      env.repair_row(target.way, target.row);
    endtask

    // A row a drained entry's search reads (depth 2 or more, before its empty node, valid,
    // on no path of the drain) made uncorrectable before the rehash.
    task search_case(output bit built, output int way);
      em_drain_step_t steps[$];
      ilx_em_status_e planned;
      em_cmd c;
      int uncorr_reads;
      em_node_t pick;
      built = 0;
      for (way = 0; way < EM_WAYS; way++) begin
        plan_drain(way, steps, planned);
        foreach (steps[s]) if (steps[s].nodes.size() > EM_WAYS - 1) built = 1;
        if (built) break;
      end
      if (!built) return;
      built = 0;
      foreach (steps[s]) begin
        foreach (steps[s].nodes[i]) begin
          em_node_t n = steps[s].nodes[i];
          bit on_path = 0;
          if (n == steps[s].chain[0]) break;
          if (n.depth < 2 || !env.model.img[n.way][n.row].valid) continue;
          foreach (steps[t]) foreach (steps[t].chain[j])
            if (steps[t].chain[j].way == n.way && steps[t].chain[j].row == n.row) on_path = 1;
          if (on_path) continue;
          pick = n;
          built = 1;
          break;
        end
        if (built) break;
      end
      if (!built) return;
      env.flips.double_flip(pick.way, pick.row);
      env.wait_cycles(10);
      uncorr_reads = env.model.search_uncorr_reads;
      c = env.host.rehash(way, tb_rand64() | 64'h1);
      if (env.model.search_uncorr_reads > uncorr_reads) tb_cover("drain_search_skip");
      env.wait_done(c, 3_000_000);
      env.expect_seeds("after the drain over a bad search row");
      env.lookup_all("after the drain over a bad search row");
      env.repair_row(pick.way, pick.row);
    endtask

    // A drained entry's own row made uncorrectable after the scan read it: the entry is
    // copied as scanned and the row cleared (only clears write the drained way), so the
    // rehash goes on as without the error.
    task scanned_case(output bit built, output int way);
      em_drain_step_t steps[$];
      ilx_em_status_e planned;
      em_node_t row_d;
      em_cmd c;
      built = 0;
      for (way = 0; way < EM_WAYS; way++) begin
        plan_drain(way, steps, planned);
        if (steps.size() >= 2) break;
      end
      if (steps.size() < 2) return;
      built = 1;
      row_d = steps[steps.size() / 2].chain[$];
      // The model's rows for way d are those of the new seed from the command on: keys are
      // kept off the row under the old matrix as well.
      env.keys.avoid_model = env.model.clone();
      env.keys.avoid.delete();
      env.keys.avoid[row_key(row_d)] = 1;
      ram_mon.watched.delete();
      ram_mon.watched[row_key(row_d)] = 1;
      env.wait_cycles(30);
      ram_mon.accesses.delete();
      env.model.reread_uncorr[row_key(row_d)] = 1;
      c = env.host.rehash(way, tb_rand64() | 64'h1);
      flip_after_reads(row_d, 1, row_d, c);
      env.wait_done(c, 3_000_000);
      begin
        int unsigned reads = 0, writes = 0;
        foreach (ram_mon.accesses[j])
        if (ram_mon.accesses[j].cycle <= c.t_done) begin
          if (ram_mon.accesses[j].write) writes++;
          else reads++;
        end
        tb_info($sformatf(
                "row %0d.%0d, entry %0d of %0d of the drain: after the flip %0d reads, %0d writes",
                row_d.way, row_d.row, steps.size() / 2, steps.size(), reads, writes));
      end
      if (c.status() == c.exp.status && c.exp.data > 32'(steps.size() / 2))
        tb_cover("drain_scanned_row_uncorr");
      env.keys.avoid.delete();
      env.keys.avoid_model = null;
      ram_mon.watched.delete();
      env.expect_seeds("after the drain over a row flipped after its scan");
      void'(env.compare_rows("after the drain over a row flipped after its scan"));
      env.lookup_all("after the drain over a row flipped after its scan");
    endtask

    virtual task run();
      em_cmd c;
      bit built;
      int way = -1;
      env.keys.enabled = 1;
      env.keys.gap_pct = 40;
      env.sink.stall_pct = 10;
      env.fill(EM_WAYS * TB_EM_ROWS * 70 / 100, -1, -1, 4, 0);
      env.wait_idle();
      env.keys.gap_pct = 0;
      // The rarest case first: a stopped drain leaves its way partly drained.
      reread_case(2, built, way);
      if (!built) tb_error("no drain path with two copies before the drained entry's own");
      reread_case(1, built, way);
      if (!built) tb_error("no drain path for the first re-read case");
      scanned_case(built, way);
      if (!built) tb_error("no drain for the scanned-row case");
      search_case(built, way);
      if (!built) tb_error("no drain search row to make uncorrectable");
      c = env.host.rehash(way, tb_rand64() | 64'h1);
      env.wait_done(c, 3_000_000);
      if (c.status() == EM_ST_OK) tb_cover("rehash_after_repair_ok");
      env.expect_seeds("after the last rehash");
      env.lookup_all("after the repair");
      env.drain();
      void'(env.compare_rows("at the end"));
    endtask
  endclass

  em_ecc_drain_path_test em_ecc_drain_path_inst = new();
endpackage
