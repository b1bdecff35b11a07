// Top-level testbench for ilx_top: agents, route reference model, scoreboard, test base.
//
// Adding a test
//   Put a package in dv/tests/<area>_<name>.sv that imports ilx_tb_pkg, declare a class
//   extending ilx_test, and construct one instance at package scope; the constructor
//   registers it by name:
//       class route_example_test extends ilx_test;
//         function new(); super.new("route_example"); endfunction
//         virtual task run(); ... endtask
//       endclass
//       route_example_test route_example_inst = new();
//   Route tests (dv/tests/route_*.sv) are picked up by dv/Makefile; other areas list their
//   sources and names in a dv/tests/<area>_suite.mk (EXTRA_TB_SRCS, EXTRA_TEST_SRCS,
//   EXTRA_TESTS, BUILD_<test>). A run is <test> or <test>@<seed>; the simulator runs one
//   test per process, selected by +TEST=<name>; +verilator+seed+<n> seeds every random
//   choice (+VERBOSE logs every command, +LIST_RAMS the macro models). The top calls
//   configure(), resets the block, waits for STATUS.init_done, calls run(), drains, and
//   prints "TEST <name> PASSED" only when no check failed and the watchdog (max_cycles)
//   did not fire.
//
// Sending a command and awaiting it
//   env.host.insert/delete/flush(...) queue a route command and return its ilx_cmd record at
//   once; env.host.wait_done(c) blocks until its completion arrives (c.status, c.epoch,
//   c.data, c.duration()). env.insert/delete/flush(..., c) do both. Other packets go through
//   env.host.packet(beats, lasts, raw): the host writes a fresh tag into beat 0; raw packets
//   (hostile framing) are not checked by the host, so the test checks c.status. Completions
//   of every command reach each ilx_cpl_listener in env.host.listeners.
//
// How results are checked
//   env.keys offers keys (saturating when gap_pct = 0); env.keys.gen chooses them
//   (add_target() steers keys under a prefix). env.sink applies backpressure (stall_pct,
//   burst_max, hold). Every accepted key is queued with a lower bound of its entry epoch;
//   every result must carry the next tag in order. Once the completions of all commands
//   accepted before the result left have arrived, the 32-bit entry epoch is rebuilt from the
//   result's 8 low bits, and the result must equal the route model's answer (and, when
//   env.sb.acl is set, the ACL checker's) at one single epoch between entry and exit.
//   The rebuilt entry epoch must also equal the top's epoch register in the accept cycle.
//   Route statuses are predicted by the model from the specification; the model learns each
//   change's epoch from its completion. Route tests (ilx_route_test) also require the ACL
//   half to read as an invalid table.
//
// Invariants
//   env.mem watches every write at the SRAM macro ports: a VRF, node or result word that a
//   key in flight can reach (walked from the shadow of the tables after each visible write)
//   may only be rewritten by the visible write, which the epoch increment follows.
//   env.check_free_words() waits for a quiescent point (STATUS busy bits clear) and compares
//   FREE_WORDS with env.layout (layout_model by default).
//   Any mismatch calls tb_error(); the run fails if tb_errors is non-zero. Measured figures
//   are printed with tb_metric() as "METRIC name value target".
package ilx_tb_pkg;
  import ilx_pkg::*;

  `include "ilx_tb_defs.svh"
  `include "ilx_tb_util.svh"
  `include "ilx_ref_route.svh"
  `include "ilx_tb_cmd.svh"
  `include "ilx_tb_keys.svh"
  `include "ilx_tb_sb.svh"
  `include "ilx_tb_mem.svh"
  `include "ilx_tb_env.svh"
  `include "ilx_tb_route.svh"

endpackage
