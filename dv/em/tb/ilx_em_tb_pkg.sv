// Top-level testbench of ilx_em_top: reference model, way bank monitor, agents, scoreboard,
// environment and test base. A test is a package in dv/em/tests/ with a class extending
// em_test, constructed once at package scope (the constructor registers it by name).
package ilx_em_tb_pkg;
  import ilx_pkg::*;
  import ilx_em_pkg::*;

  `include "ilx_em_tb_defs.svh"
  `include "ilx_em_tb_util.svh"
  `include "ilx_em_ref_model.svh"
  `include "ilx_em_tb_mon.svh"
  `include "ilx_em_tb_agents.svh"
  `include "ilx_em_tb_env.svh"
endpackage
