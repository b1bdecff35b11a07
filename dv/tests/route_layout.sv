// Installs the layout model as the default FREE_WORDS predictor, so every route test
// compares the allocator's free words with it at its quiescent points.
package route_layout_pkg;
  import ilx_tb_pkg::*;
  import ilx_table_tb_pkg::*;

  function automatic bit install();
    ilx_layout_model lm = new();
    layout_model = lm;
    return 1;
  endfunction

  bit installed = install();
endpackage
