// ilx_em_upd unit test: the exact-match testbench's helpers and reference model, reused as
// they are, and the per-command record the environment keeps.
package tb_em_upd_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;

  `include "../../em/tb/ilx_em_tb_defs.svh"
  `include "../../em/tb/ilx_em_tb_util.svh"
  `include "../../em/tb/ilx_em_ref_model.svh"

  // A command as driven, its expected completion and what the model's search did.
  class cmd_rec;
    ilx_em_cmd_t cmd;
    em_cpl_exp_t exp;
    em_node_t nodes[$];  // insert: the reference search list (empty without a search)
    em_node_t path[$];  // insert: the reference path, empty end first
    int model_reads;
    int model_moves;
    bit searched;
    longint unsigned accept_cycle;
    int way_reads;  // engine reads performed for this command
    int way_writes;
    int bad_reads;  // reads of rows outside the reference search list
    int stray_clears;  // writes over a word that is not at its key's candidate row
    bit cpl_seen;  // completion valid: the command makes no more accesses
    bit flush_acked;  // a flush's first access has been acked
    bit filter_seen;  // the filter has risen in this flush
    // Rows damaged after their first read in this command (way * rows + row): two bit
    // flips (uncorrectable) or a replacement by another entry.
    bit arm_uncorr[int];
    ilx_em_entry_t arm_replace[int];
  endclass

  // Copy of a model's table and seeds, for planning a case without touching the model.
  function automatic em_ref_model clone_model(em_ref_model src);
    em_ref_model c = new(src.rows_n, src.search_max);
    foreach (src.img[w]) begin
      foreach (src.img[w][r]) begin
        c.img[w][r]   = src.img[w][r];
        c.flips[w][r] = src.flips[w][r];
      end
      c.seeds[w] = src.seeds[w];
    end
    c.matrices = src.matrices;
    return c;
  endfunction

endpackage
