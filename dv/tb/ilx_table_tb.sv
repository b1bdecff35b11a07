// Layout model installed as the testbench's FREE_WORDS predictor: route pools from the
// route model's live set, ACL pools from the rows the ACL host holds.
package ilx_table_tb_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;
  import ilx_table_pkg::*;
  import ilx_acl_tb_pkg::*;

  class ilx_layout_model extends ilx_layout_predictor;
    ilx_acl_host acl;  // null: no ACL rows held
    int unsigned words[NUM_LPM_POOLS];

    // Words per route pool for the live route set.
    function void recompute(ilx_ref_route model);
      ilx_table_layout layout;
      layout = new();
      foreach (model.live[t])
      foreach (model.live[t].nh[k]) layout.add(k[83:72], k[71], int'(k[70:64]), k[63:0]);
      layout.words(words);
    endfunction

    // The environment asks for pools 0..18 in order; pool 0 refreshes the route words.
    virtual function int unsigned free_words(int unsigned pool, ilx_ref_route model);
      if (pool >= NUM_LPM_POOLS)
        return init_free_words(pool) - ((acl != null) ? acl.held_rows[pool-POOL_CUT0] : 0);
      if (pool == 0) recompute(model);
      return init_free_words(pool) - words[pool];
    endfunction
  endclass

  // Fill of every route bank ((words + scratch) / depth, percent) at the given depths.
  function automatic void bank_fill(int unsigned words[NUM_LPM_POOLS], int unsigned node_depth,
                                    int unsigned result_depth, output real pct[NUM_LPM_POOLS]);
    foreach (words[p]) begin
      int unsigned depth;
      depth  = route_pool_depth(p, node_depth, result_depth);
      pct[p] = 100.0 * real'(words[p] + scratch_words(p)) / real'(depth);
    end
  endfunction

endpackage
