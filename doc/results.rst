Ilex-LPM results
================

What was run on each block: the make target of every figure, and the commit of its run where
the run is on record. The README gives the summary and the known issues.

ilx_top
-------

Release 1.0
~~~~~~~~~~~

Release 1.0 of ``ilx_top`` is commit ac27da8: ``VERSION`` reads 1.0, and so does the VERSION
register (0x00010000). Its synthesized RTL (``rtl/ilx.f``) is unchanged since commit 13fd9b5,
so each step below ran on the release's RTL, on the commit named. After the release,
``ilx_top``'s RTL changed for the exact-match block (the slot generator, command framing and
command intake moved into shared units in ``rtl/common`` and ``slot_phase_o`` was added) and
for the mends of the faults found at its ports (Plan review, Faults found at the ports of
release 1.0); the later runs of this document name their commits.

+------------------------------+--------------+----------+-----------------------------------------+
| step                         | target       | commit   | result                                  |
+==============================+==============+==========+=========================================+
| lint, elaboration, unit and  | ``.ci/run``, | e561a34  | 100 runs pass; 11 of 11 proofs; 28 of   |
| top-level tests, proofs,     | held to two  |          | 30 mutants killed, 2 waived; lines /    |
| mutants, coverage            | cores        |          | branches 99.4% / 99.1%; 107 of 107      |
|                              |              |          | cover points                            |
+------------------------------+--------------+----------+-----------------------------------------+
| full-size synthesis and      | ``make       | 13fd9b5  | setup +727.5 / +1,442.6 ps, hold +54.4  |
| timing, WC / BC              | synth``      |          | / +0.5 ps                               |
+------------------------------+--------------+----------+-----------------------------------------+
| layout, unit by unit at the  | ``make pnr`` | 02e45e7, | 14 of the 18 units of ``PNR_UNITS``     |
| reduced sizes                |              | b512e5a, | pass; ``ilx_lpm_upd_ctrl``,             |
|                              |              | 2135b10, | ``ilx_acl_bucket``, ``ilx_commit`` and  |
|                              |              | 636868d, | ``ilx_regs_ecc_log`` have no passing    |
|                              |              | d5b1ea9  | run after two or more attempts each     |
+------------------------------+--------------+----------+-----------------------------------------+
| gate level, reduced netlist: | ``make gls`` | 85519e1  | both pass                               |
| smoke test and X check       |              |          |                                         |
+------------------------------+--------------+----------+-----------------------------------------+
| full-size table load and     | ``make -C dv | 2135b10  | ``route_perf`` passes; ``fit_full`` has |
| churn                        | perf``       |          | no result; ``param_regs_full`` has no   |
|                              |              |          | recorded run (all three are             |
|                              |              |          | ``PERF_TESTS``)                         |
+------------------------------+--------------+----------+-----------------------------------------+

The commits after e561a34 change the README, the layout unit list, utilizations and the ACL
bucket's hold margin (``Makefile``, ``syn/config.mk``), and add ``VERSION``. Not run: gate level
of the full-size netlist; layout of the whole block, of each parent's own glue logic (with
``ilx_regs``' FIFOs and command queues) and of more than one instance of a repeated unit;
timing across units with layout parasitics; ``fit_full`` to its end; ``param_regs_full``.

Tests and targets
~~~~~~~~~~~~~~~~~

Figures from ``make test`` (top-level suite, reduced build: 64 VRFs, NODE_DEPTH 1K, so node
banks of 512 to 2K words, 2K-word result bank; saturating lookups, random backpressure) unless
another target is named. Targets are the requirements', but for the bank fill's (Plan review,
R13); a test fails when a figure with a target misses it (``tb_metric``). The churn mix is that
of ``dv/tests/route_churn.sv`` (inserts, deletes, next-hop changes and flushes on a loaded
reduced table). The route command time is from the command's first beat accepted to its
completion accepted. The command times, the ACL replacement and ROUTE_RECLAIM times and the
mixed run's latency are from ``.ci/run`` on a clean clone of commit 0535f59, the mixed run's
acceptance and the 8,192-entry ROUTE_RECLAIM from one of commit 3f0622a; the other figures are
from earlier runs of ``make test`` whose commit is not on record. Every figure with a target is
checked in each run, and every run passed on e067665 (Coverage, proofs, mutants).

+-------------------------+---------------------------------------------+---------------+----------+
| run                     | figure                                      | measured      | target   |
+=========================+=============================================+===============+==========+
| ``route_churn``         | keys accepted per 64 cycles, route churn,   | 63            | ≥ 63     |
|                         | SLOT_RATIO 64 (min over windows)            |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_churn``         | same, churn with deep keys                  | 63            | ≥ 63     |
+-------------------------+---------------------------------------------+---------------+----------+
| ``acl_replace``,        | same, during ACL commits, 8 / 4 rules per   | 63 / 63       | ≥ 63     |
| ``acl_replace_rpb4``    | bucket                                      |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``acl_commit_churn``    | same, ACL commit with route churn           | 63            | ≥ 63     |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_reclaim_root``  | same, during ROUTE_RECLAIM                  | 63            | ≥ 63     |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_churn_r16``,    | keys per 64 cycles at SLOT_RATIO 16 / 256   | 60 / 63       | reported |
| ``_r256``               |                                             |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_latency``       | latency accept → result, IPv4 / IPv6,       | 40 / 40       | ≤ 48     |
|                         | output ready                                |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_latency``       | latency after a long output stall, output   | 45            | ≤ 48     |
|                         | ready again                                 |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_churn``         | route command time, churn mix, SLOT_RATIO   | 126 / 331     | ≤ 4,000  |
|                         | 64: mean / worst                            | cycles        | /        |
|                         |                                             |               | ≤ 40,000 |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_churn``         | same, churn with deep keys: mean / worst    | 152 / 465     | ≤ 4,000  |
|                         |                                             | cycles        | /        |
|                         |                                             |               | ≤ 40,000 |
+-------------------------+---------------------------------------------+---------------+----------+
| ``acl_commit_churn``    | same during an ACL commit: mean / worst     | 162 / 291     | ≤ 4,000  |
|                         |                                             | cycles        | /        |
|                         |                                             |               | ≤ 40,000 |
+-------------------------+---------------------------------------------+---------------+----------+
| ``dv/unit/lpm_upd``     | largest copy (63 → 64 children), one slot   | 8,231 cycles  | ≤ 40,000 |
|                         | in 64                                       |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``acl_replace``         | ACL replacement of a 2,048-rule table,      | 14,850 cycles | reported |
|                         | worst                                       |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``route_reclaim_*``     | ROUTE_RECLAIM of a reduced table (2,030 to  | 16,335–20,709 | reported |
|                         | 2,642 live words) under saturating lookups  | cycles        |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``dv/unit/lpm_upd``     | same, unit test at one slot in 64 (1,197    | 59,306 cycles | reported |
|                         | words, 128 VRF entries)                     |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``fit_layout``          | synthetic table fit, fullest node bank      | 76.4%         | ≤ 85%    |
|                         | (bank 5)                                    |               | every    |
|                         |                                             |               | bank     |
+-------------------------+---------------------------------------------+---------------+----------+
| ``sys_mix``             | keys per 64 cycles, mixed system run (route | 63            | ≥ 63     |
|                         | and ACL churn, ROUTE_RECLAIM, bit flips,    |               |          |
|                         | SLOT_RATIO changes, stalls, reset and       |               |          |
|                         | reload), three seeds                        |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``sys_mix``             | latency with the output ready, mixed system | 42 / 43       | ≤ 48     |
|                         | run: min / max                              |               |          |
+-------------------------+---------------------------------------------+---------------+----------+
| ``param_vrf_top_vrf4k`` | ROUTE_RECLAIM over 8,192 VRF entries        | 60,914 cycles | reported |
|                         | (VRF_COUNT 4096 build) under saturating     |               |          |
|                         | lookups                                     |               |          |
+-------------------------+---------------------------------------------+---------------+----------+

Per-bank fit of the synthetic table (``fit_layout``: layout model of the Synthetic route table,
default sizes, scratch included): node banks 0–10 at 6.4, 12.5, 53.5, 67.3, 65.1, 76.4, 59.9,
61.2, 16.1, 35.1, 29.3%; result bank 76.9%.

Full-size default build (4,096 VRFs), ``make -C dv perf``, ``route_perf``, commit 2135b10:

+--------------------------------------------------------+--------------------+--------------------+
| figure                                                 | measured           | target             |
+========================================================+====================+====================+
| synthetic table loaded through the command port,       | 150,000 / 0        | 150,000 / 0        |
| routes / OUT_OF_MEMORY                                 |                    |                    |
+--------------------------------------------------------+--------------------+--------------------+
| keys accepted per 64 cycles during route churn (min    | 63                 | ≥ 63               |
| over windows)                                          |                    |                    |
+--------------------------------------------------------+--------------------+--------------------+
| latency accept → result, IPv4 / IPv6, output ready     | 40 / 40            | ≤ 48               |
+--------------------------------------------------------+--------------------+--------------------+
| route command time, churn mix on the loaded table:     | 261 / 2,313 cycles | ≤ 4,000 / ≤ 40,000 |
| mean / worst                                           |                    |                    |
+--------------------------------------------------------+--------------------+--------------------+
| bank fill after the load (FREE_WORDS), fullest node    | 76.4% / 76.9%      | ≤ 85% every bank   |
| bank (bank 5) / result bank                            |                    |                    |
+--------------------------------------------------------+--------------------+--------------------+

``route_perf`` checked all 1,548,479 keys against the reference model; its bank fills equal the
layout model's figures above. Its -O2 build took 33 minutes and the run 175 minutes wall (8,170
CPU s; 14.6 M cycles) on a machine loaded by layout and other builds; commit 2135b10's RTL and
testbench are the release's but for the allocator pool checker's and SRAM models'
out-of-line helpers. ``fit_full``, a second full-size load (FREE_WORDS checked after every
10,000 routes; in ``PERF_TESTS``), run twice from that build's binary, has no result: the
first run was stopped before its end, the second by a 4-hour time-out (3 hours of CPU)
during its load, which prints nothing until it ends. ``param_regs_full``, the third run of
``PERF_TESTS`` (PARAM_* and FREE_WORDS after init, then a route at VRF 4,095 reaching the
deepest level of each family, on the full-size build), has no recorded run. The RTL of
``ilx_top`` has changed since 2135b10 (Release 1.0); ``make -C dv perf`` was not rerun.

Coverage, proofs, mutants
~~~~~~~~~~~~~~~~~~~~~~~~~

From ``.ci/run`` on a clean clone of commit e067665, on eight cores (CI time). Per-file figures
and the method are in Ilex-LPM code coverage (Figures), from the run of e2da5f2.

=================  ================================  ===========================  ==================
target             figure                            measured                     target
=================  ================================  ===========================  ==================
``make coverage``  ilx_top: line / branch coverage   99.4% / 99.1%                ≥ 90%
                   of ``rtl/ilx.f`` (branches
                   merged over instances)
``make coverage``  ilx_top: branch coverage per      84.8%                        reported
                   instance (printed, not gated)
``make coverage``  ilx_top: test-plan cover points   107 of 107                   all
                   hit
``make coverage``  ilx_em_top: line / branch         99.2% / 97.2%                ≥ 90%
                   coverage of ``rtl/ilx_em.f``
``make coverage``  ilx_em_top: test-plan cover       107 of 111, 4 known misses   all
                   points hit
``make mutants``   deliberate one-line RTL faults    28 of 30 (m05, m30 waived);  30, at most 2
                   killed                            ilx_em_top m31–m40 10 of 10  waived
``make formal``    allocator, pending ACL frees,     14 of 14 pass (7 unbounded,  all
                   reclamation and scratch proofs;   4 bounded, 3 cover); em_upd
                   exact-match update engine         3 of 3, 2 witnesses reached
=================  ================================  ===========================  ==================

Mutants (``make mutants``, ``dv/mutants/``; deliberate test bugs, each applied to a copy): 30
one-line faults on lines drawn once by ``dv/mutants/draw.sh``, shared among the units by their
logic lines: ilx_lpm_upd 9, ilx_alloc 5, ilx_regs 5, ilx_lpm_pipe 3, ilx_top with the shared
RAM, FIFO and SECDED files 3, ilx_acl_pipe 2, ilx_commit 2, ilx_key 1; 15 in control logic.
Each runs against its unit's own test, except the one in ilx_top, which has no unit test and
runs ``route_cases_v4``. Every unit's tests pass, so no unit's share is still to come. The
runner prints the counts per unit and fails on a mutant that is neither killed nor waived, or
on more than two waived. A mutant's copy is built with the flags of ``make test``'s build of
its unit, so ccache serves every object that its one-line change leaves alone.

Proof bounds: free-word conservation is proved to 24 cycles from reset, and to 18 with claims,
map errors and rebuilds; the ACL pool repair (claims only under an open repair, repair counts,
conservation) to 20 cycles, which is short of a whole error-open-claim-end sequence (the cover
task reaches one); deferred-free release progress to 28. The other proofs are unbounded
(k-induction). The allocator proofs use two superblocks. A claim into a superblock left out of
the repair (``a_acl_claim_ecc``) lies past the 20-cycle bound; the cover task reaches it at step
34.

CI time
~~~~~~~

Limits: 30 minutes on eight cores, 100 minutes held to two (CI's own limit is 120 minutes).

Both blocks on eight cores, commit e067665 (``.ci/run`` with an empty environment on a clean
clone, nothing else running): passed, 181 runs, 19 formal tasks (14 proofs of ``ilx_top``, 3
of the exact-match engine, 2 witnesses), 40 mutants (38 killed, m05 and m30 waived), both
coverage gates; 825 s (14 minutes) from the clone, of which the test step 814 s wall and
6,007 CPU s (``ilx_top``'s three builds 821 and 127 runs 2,217; the exact-match block's three
builds 283 and 34 runs 160; twenty unit builds 550 and their runs 186; proofs 738; mutants
919; lint, elaboration and make 129) and coverage 6 s; 6.7 GB in ``build/`` at the end; the
largest job 1.9 GB resident. On commit 7750ef2 (174 runs, the same proofs and mutants) on
another machine of the same kind the same took 1,277 s (21 minutes), test step 9,351 CPU s.

Both blocks held to two cores (``taskset -c 0,1`` on ``.ci/run`` with an empty environment,
clean clone of commit c9cf3b3, whose tests are e067665's; the other six cores ran layout runs
of ``ilx_em_upd_ctrl`` and ``ilx_em_regs``): passed, 181 runs, 19 formal tasks, 40 mutants (38
killed, 2 waived), both coverage gates; 3,380 s (56 minutes) from the clone, of which the test
step 3,367 s wall and 6,683 CPU s (``ilx_top``'s builds 881 and runs 2,479; the exact-match
block's builds 254 and runs 189; unit builds 585 and runs 208; proofs 912; mutants 1,017; the
rest 154) and coverage 8 s; the largest job 1.9 GB resident. On commit eddc9a0 (174 runs) on
another machine of the same kind, beside a layout run and ``make gls``, the same took 4,837 s
(81 minutes).

The same held to two cores on commit 8b5d3c3, before the cuts below (the other six cores ran
two layout runs, synthesis and simulations at load 10 to 20): passed, 167 runs, 7,700 s (128 minutes), over
both limits; the test step 7,679 s wall and 13,146 CPU s, coverage 13 s. About 600 s of it
was lost to a job slot that a killed mutant's make kept (the mutants from about m23 on ran one
at a time), which the mutant runner no longer loses.

Cuts since, each measured alone, outside CI, on its commit against the tree before it (CPU s
before and after, side by side under the same load, ``taskset -c 2-7 nice -n 5``, make -j1 or
-j2, machine at load 9 to 20 from layout runs): ``ilx_top``'s C++ in 8 groups, not 24 (071bd98),
small build 700 to 573 (mutant m25 112 to 137, its larger groups missing the cache); the
exact-match block's in 6, not 16 (6a8e768), 1K build 321 to 216 (m38 26 to 21, m39 232 to 155);
the unit tests' in 4 (d3084eb), allocator 139 to 102, regs 96 to 79, lpm_pipe full 113 to 93
(m11 186 to 134); the ``em_upd`` unit test calling its test runner once (90517f2; Verilator had
inlined the whole suite twice into one 272K-line function), rows1k build 171 to 98 and 3.6 to
1.9 GB (m31 188 to 111); the ACL pipeline's unit test at -O1 (3172971), builds and runs 230 to
157; the mutant runner making a unit's builds one at a time and its runs outside the job server
(f35d169), m20-m22, m28 and m29 288 to 137, no job slot lost (before it, a killed make kept one:
``make: INTERNAL: Exiting with 1 jobserver tokens available; should be 2!``). Tried and not
kept (commits not on record): -O2 for the small build's per-cycle code (build 524 to 1,002,
runs no faster); -O0 for the ``search16`` build's (build 176 to 123, ``em_params_search16`` 4.6
to 41.5); -O1 for the ``em_upd`` rows1k build (87 to 792).

Build settings behind these times: the top-level builds compile their per-cycle code at -O1
(-O2 in the full-size build of ``make -C dv perf``) with GCC's alias queries in value numbering
capped at 100 an access (without the cap, those queries take most of the compile time on
Verilator's long functions; with it a per-cycle file compiles in a third of the time, to the same
code size and run time); every build's C++ goes to the compiler in a few groups (8 for ``ilx_top``'s builds, 6
for the exact-match block's, 4 for the unit tests'), as each C++ file loads the model's
precompiled header (about 170 MB for ``ilx_top``'s, some 2 CPU s a load); unit builds are
unoptimised, as their runs take seconds, except the route engine's (-Os) and the ACL pipeline's
(-O1); the runtime library is at -O2 in the top-level builds (its assertion control is called on
every assertion: 15% of ``route_exhaust``'s time at -O0), the same in each so that ccache
compiles it once. A unit mutant makes its unit's builds one at a time in the job slots and runs
each outside the job server, so that stopping a run at its first failure report costs make -jN
no job slot.

Synthesis and timing
~~~~~~~~~~~~~~~~~~~~

``make synth``: Yosys with read_slang onto ASAP7 RVT cells, hierarchy kept and each unit mapped
by ABC alone, SRAM macros as blackboxes; then OpenROAD at 2,500 ps at the WC and BC corners with
the port delays of ``syn/constraints.sdc`` (late 500 ps, early 35 ps in and −50 ps out, BUFx2
drive, 3.9 fF load), ideal clock, no wires. ``make synth SYNTH_TOP=ilx_top`` (the first half of
plain ``make synth``) on commit ae85f2a (the RTL as it stands: the deferred ACL free with its
pending slots in their own module, the slot-phase reset mended): 52 minutes of Yosys and 12 of
OpenROAD timing, 7.1 GB peak, beside a layout run and simulations.

+--------------------------------------------------------+----------------------+------------------+
| figure (full-size default build)                       | measured             | target           |
+========================================================+======================+==================+
| cells / SRAM macros                                    | 1,053,065 / 1,045    | reported         |
+--------------------------------------------------------+----------------------+------------------+
| area, cells and macros (before buffering)              | 2,825,522 µm²        | reported         |
+--------------------------------------------------------+----------------------+------------------+
| worst setup slack WC / BC, after gain buffering        | +822.4 / +1,459.8 ps | ≥ 0              |
+--------------------------------------------------------+----------------------+------------------+
| worst hold slack WC / BC, after gain buffering         | +2.6 / −6.4 ps       | ≥ 0 after repair |
+--------------------------------------------------------+----------------------+------------------+
| worst setup slack WC / BC, after hold repair           | +822.4 / +1,459.8 ps | ≥ 0              |
+--------------------------------------------------------+----------------------+------------------+
| worst hold slack WC / BC, after hold repair            | +30.5 / +0.5 ps      | ≥ 0              |
+--------------------------------------------------------+----------------------+------------------+
| worst setup slack WC / BC, as mapped (high-fanout nets | −103,815.7 /         | reported         |
| unbuffered, ports driven by a BUFx2)                   | −42,358.6 ps         |                  |
+--------------------------------------------------------+----------------------+------------------+
| worst hold slack WC / BC, as mapped                    | +2.6 / −6.4 ps       | ≥ 0 after repair |
+--------------------------------------------------------+----------------------+------------------+

Gain buffering put 227,750 buffers on 160,682 nets; hold repair put in 404 hold buffers, on
paths from the block's input ports straight into macros (the worst at WC after repair:
``cmd_tdata_i[35]`` into the command FIFO's register file, +30.5 ps). The worst hold path at BC
is the result stage's flop into the result FIFO's register-file write data (+0.5 ps).
The worst setup path at WC runs from ``ilx_regs``' ACL command queue into the superblock logic
of ACL pool 18 (``u_alloc/g_pool[18].u_pool/u_sb``, +822.4 ps).
The cell counts by unit below are of the earlier run on commit 13fd9b5 (1,049,692 cells).

Where the cells go (commit 13fd9b5, cells of each top-level unit with everything below it, from
the hierarchy section of ``build/synth/stat.txt``; area with its SRAM macros):

================  ==============================  =======  ==============================  =========
unit              instances                       cells    of which                        area µm²
================  ==============================  =======  ==============================  =========
``ilx_lpm_pipe``  VRF stage, 11 node stages,      403,156  node stages 388,518; result     2,440,000
                  result stage                             stage 10,443; VRF stage 1,775
``ilx_alloc``     19 buddy pools, 2               373,661  pools 333,740; their map RAM    84,800
                  deferred-free lists                      wrappers 23,588; lists 15,104
``ilx_acl_pipe``  6 cut stages, bucket with 8     127,441  bucket 77,190; cut stages       274,000
                  rule banks                               38,051
``ilx_lpm_upd``   control, walk, node and result  71,721   control 20,596; walk 9,418      9,730
                  copy, scratch
``ilx_regs``      APB, queues, framer, ECC logs,  35,888   ECC logs 16,226; queues 6,951   6,440
                  counters
``ilx_commit``    slot arbiter, ACL staging,      34,523   rule staging 23,965; stage      5,510
                  root flips                               queues 8,568
result FIFO       48 entries, register file       1,819                                    723
``ilx_key``       intake, credits, epochs         1,410                                    222
================  ==============================  =======  ==============================  =========

``ilx_commit`` alone at the default sizes
(``make synth SYNTH_TOP=ilx_commit``) went from 71,674 cells with its rule staging queues in
flops to 34,527 with them in one register file (8 macros); setup slack at WC after hold repair
+876 ps.

Layout
~~~~~~

``make pnr``: the stock OpenROAD flow on ASAP7, ``syn/config.mk`` with the unit chosen by
``ILX_UNIT``, the reduced parameters of ``syn/reduced.mk`` where a unit has them, one SDC
``syn/constraints.sdc``, WC and BC corners. The SDC gives every port a late delay of 500 ps
and an early one (inputs 35 ps, a DFFHQNx1's clock-to-Q at BC; outputs −50 ps, minus the
macros' 50 ps hold time, the largest of any receiver in the block), a BUFx2 driving each input
and a 3.9 fF load on each output. A unit's ports face flops of its neighbours on the block's
one clock tree, so the port delays count from the clock's arrival at one of the unit's own
registers (``-reference_pin``), at each corner: without that, a unit laid out alone has its whole
insertion delay at WC charged to every port path (``ilx_key``'s hold repair stopped at the
resizer's buffer limit, 496 buffers for 361 endpoints up to 83 ps short). Hold at a port is
then checked against the skew between that register and the endpoint, plus the early delay. The
register is the first that the synthesized netlist lists; OpenSTA counts SRAM macros among
registers, so it can be a macro's clock pin, and a unit with no register would be timed from
the ideal edge.

The whole reduced block is far past 40,000 cells (648,657 after synthesis), so it goes unit by
unit; ``ilx_acl_pipe``, ``ilx_lpm_pipe``, ``ilx_lpm_upd`` and ``ilx_alloc`` go by their sub-units
(the list is ``PNR_UNITS`` in the Makefile). ``ilx_commit`` goes whole at its reduced sizes
(RULES_PER_BUCKET 4, CUT_DEPTH 512, RULE_ROWS 256 from ``syn/reduced.mk``; ACL_STAGE_DEPTH 4 and
ACL_TABLES 64 at their defaults): 23,818 cells and 8 ``fakeregfile_32x46`` macros (``make synth
SYNTH_TOP=ilx_commit SYNTH_PARAMS="CUT_DEPTH=512 RULE_ROWS=256 RULES_PER_BUCKET=4"``), since its
rule staging queues share one register file; with them in flops it was 41,074 cells, 30,636 of
them the four rule queues. ``ilx_regs`` (35,930 cells and 11 macros at the reduced sizes, 56,098
before its ECC logs and completion FIFO moved into register files; 4,130 port bits) goes by its
sub-units: the ECC logs, the framer, the APB registers, the counters and the completion merge,
each at a utilization whose die edge holds its pins; of its own glue only the completion FIFO
is laid out (in the harness below), not the command FIFO or the three command queues. ``ilx_result_stage_fifo`` (``syn/``) is a
layout harness that joins the result stage to the result FIFO, whose write data the stage's
flops drive directly; ``ilx_regs_cpl_fifo`` joins the completion merge to the completion FIFO
as ``ilx_regs`` does, whose write data passes only the merge and the ECC encoder. The route
engine control runs at 18% core utilization so that its 5,084 pins fit the die edge, the result
stage and its harness at 30% so that the 166.6 µm result-bank macros fit the core. The ACL
bucket's rule-bank macros are clocked from leaf buffers shared with the flops beside their
clock pins (CTS without its separate macro tree, sink clusters of at most 30 sinks and 20 µm),
and its hold is repaired right after CTS with a 30 ps margin (``syn/pnr_post_cts_hold.tcl``).

Passing runs with this SDC, ``make pnr PNR_UNITS=<unit>``, two at a time with three or four
cores each beside simulations and synthesis (load 9 to 20 on 8 cores): the first eleven rows on
commit d28c3dd (before the deferred ACL free and the slot-phase reset were mended; neither mend
touches these units' RTL), the deferred-free list on 600c288, the completion FIFO harness on
aefc679, the ECC logs on a9770cd, the node stage and pool 0 on c08a572 (the allocator's
pending-slot module, added since, is in ``ilx_alloc``'s glue, in neither sub-unit). Those
sixteen were judged before ``make pnr`` counted ports without delays and endpoints with no check
(their reports hold no such count). The last three rows ran one at a time with six cores,
beside simulations and synthesis: ``ilx_commit`` and ``ilx_lpm_upd_ctrl`` on commit b085539 with
the check of 9325c14, ``ilx_acl_bucket`` on 213ec4d (counts of ports without delays and of
endpoints with no check all 0). Hold WNS is the worst over every path of the unit, port paths
and reset removal included:

+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| unit                        | cells  | setup WNS WC | hold WNS WC / | router | unrouted | run    |
|                             |        | / BC         | BC            | DRC    | nets     | time   |
+=============================+========+==============+===============+========+==========+========+
| ``ilx_key``                 | 2,112  | +1,010.0 /   | +28.9 / +12.2 | 0      | 0        | 27 min |
|                             |        | +1,277.8 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_lpm_vrf_stage`` (64   | 2,173  | +1,162.7 /   | +27.7 / +7.7  | 0      | 0        | 38 min |
| VRFs, 1 macro)              |        | +1,344.9 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_lpm_upd_node_copy``   | 2,391  | +1,464.9 /   | +36.3 / +10.7 | 0      | 0        | 32 min |
|                             |        | +1,757.3 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_lpm_upd_result_copy`` | 2,333  | +1,168.0 /   | +49.0 / +13.1 | 0      | 0        | 13 min |
|                             |        | +1,611.8 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_lpm_result_stage``    | 2,802  | +1,147.0 /   | +27.3 / +4.4  | 0      | 0        | 32 min |
| (RESULT_DEPTH 2048, 3       |        | +1,353.3 ps  | ps            |        |          |        |
| macros)                     |        |              |               |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_acl_cut_stage``       | 7,115  | +1,179.0 /   | +55.2 / +5.1  | 0      | 0        | 37 min |
| (level 0, CUT_DEPTH 512, 4  |        | +1,370.0 ps  | ps            |        |          |        |
| macros)                     |        |              |               |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_regs_apb`` (25%)      | 3,025  | +1,021.3 /   | +57.0 / +12.6 | 0      | 0        | 28 min |
|                             |        | +1,381.4 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_regs_framer`` (25%)   | 2,725  | +1,016.6 /   | +43.2 / +12.0 | 0      | 0        | 32 min |
|                             |        | +1,271.8 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_regs_cpl_merge``      | 478    | +1,081.6 /   | +28.9 / +28.8 | 0      | 0        | 10 min |
| (15%)                       |        | +1,298.2 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_regs_counters`` (30%) | 2,700  | +1,429.1 /   | +35.9 / +13.5 | 0      | 0        | 27 min |
|                             |        | +1,740.8 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_result_stage_fifo``   | 5,388  | +1,190.6 /   | +26.0 / +9.3  | 0      | 0        | 32 min |
| (harness: result stage,     |        | +1,362.3 ps  | ps            |        |          |        |
| RESULT_DEPTH 2048, into the |        |              |               |        |          |        |
| result FIFO; 5 macros)      |        |              |               |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_alloc_dfl``           | 11,584 | +609.5 /     | +18.3 / +23.3 | 0      | 0        | 40 min |
| (deferred-free lists)       |        | +1,239.8 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_regs_cpl_fifo``       | 2,732  | +1,067.0 /   | +45.1 / +18.1 | 0      | 0        | 20 min |
| (harness: completion merge  |        | +1,361.4 ps  | ps            |        |          |        |
| into the completion FIFO; 3 |        |              |               |        |          |        |
| macros; hold margin 20 ps)  |        |              |               |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_regs_ecc_log`` (25%,  | 18,836 | +868.5 /     | +57.3 / +15.4 | 0      | 0        | 89 min |
| 2 macros; hold margin 40    |        | +1,589.7 ps  | ps            |        |          |        |
| ps)                         |        |              |               |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_lpm_node_stage``      | 11,555 | +746.1 /     | +33.4 / +0.9  | 0      | 0        | 54 min |
| (level 0, BANK_DEPTH 1024,  |        | +1,295.6 ps  | ps            |        |          |        |
| 4 macros; hold margin 20    |        |              |               |        |          |        |
| ps)                         |        |              |               |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_alloc_pool`` (pool 0, | 8,510  | +1,040.3 /   | +30.7 / +11.9 | 0      | 0        | 32 min |
| 1,024 words, scratch block) |        | +1,290.0 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_commit`` (30%, 8      | 25,620 | +251.4 /     | +22.5 / +2.7  | 0      | 0        | 28 min |
| macros)                     |        | +942.3 ps    | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_lpm_upd_ctrl`` (18%)  | 25,860 | +520.1 /     | +24.8 / +12.5 | 0      | 0        | 27 min |
|                             |        | +1,271.8 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_acl_bucket`` (35%, 8  | 37,174 | +572.3 /     | +55.4 / +9.0  | 0      | 0        | 98 min |
| macros; hold margin 30 ps   |        | +1,024.0 ps  | ps            |        |          |        |
| after CTS)                  |        |              |               |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+

In ``ilx_acl_cut_stage`` the cut bank's address, write enable and write data come from input
ports through a mux and the SECDED encoder into the macros (in the block, flops of the previous
stage and of ``ilx_commit`` drive them); those paths are among the unit's, whose worst hold at
BC is +5.1 ps (an output, ``key_o[58]``). The harness ``ilx_result_stage_fifo`` holds the
path with the least hold margin before placement (``make synth``: the result stage's flop into
the result FIFO's register-file write data, against the macro's 50 ps hold time); after layout
every path of the harness meets hold at BC by at least +9.3 ps (an ECC event output).
The hold margins are the flow's own repairs (``HOLD_SLACK_MARGIN``, ``syn/config.mk``): the
paths they are for go from a flop, or an input port, through one or two cells into a macro whose
clock detailed routing makes later than global routing estimates. The node stage's least margin
is such a path, an input of its bank's write data through two buffers into a macro, +0.9 ps at
BC; without the margin it missed by 9.6 ps (TNS −69.6 ps, aefc679). The ECC
logs' is a read pointer into its register file, +15.4 ps; with a 20 ps margin its write pointer
missed by 1.3 ps (8b5d3c3). The completion FIFO harness's least is an output (``count_o``,
+18.1 ps); its register file's write data and address meet hold with more.
``ilx_commit``'s least hold margin at BC is a port-to-port path, a command input through one
hold buffer to the ACL root write output (``regs_commit_cmd_i[22]`` to
``commit_acl_root_wr_o[22]``, +2.7 ps against the 35 ps and −50 ps early delays); the route
engine control's is a request output from its flop (``alloc_req_o[123]``, +12.5 ps). Their
detailed routing took 18 and 16 minutes (6,692 and 7,366 violations after the first
iteration, 0 after the last; 12.2 and 13.1 GB peak). The ACL bucket's least is a rule-bank
macro's write data from its flop (+9.0 ps at BC); CTS clocks the macros from leaf buffers
shared with the flops beside their clock pins and its hold repair after CTS put in 811 hold
buffers. Its detailed routing went from 13,389 violations after the first iteration to 39 after
the fifth, all in one spot of about 2 by 3 µm where port buffers crowd the die edge beside a
macro's pin side, and to 0 after the fourteenth; it took 57 minutes of routing (it was held
stopped for 21 more while a full-size synthesis used the memory) and 19.2 GB at the peak.

The detailed router needs 8 to 19 GB for units of 11,000 to 37,000 cells at these low
utilizations (its memory grows with the die), so at most two run at a time on this machine's
23 GB, and the ACL bucket alone; a third job's memory (a simulation build, a mutant) can still
push the router out (the first node-stage run on aefc679 was killed by the out-of-memory killer
in its second detailed-routing iteration). With three or four cores on a loaded machine the
larger units did not finish detailed routing in two hours; with six cores each of them did.
``ilx_regs`` whole (34,742 cells, 4,130 port bits) met setup and hold after global route in two
runs and did not finish detailed routing (14.3 and 10.5 GB); it goes by its sub-units.

Gate level
~~~~~~~~~~

``make gls`` (its ``gls_top`` half), commit a9084a9 (the RTL as it stands: the deferred ACL free
with its pending slots in their own module, the slot-phase reset mended), beside a layout run
and ``.ci/run``: the reduced netlist (625,462 cells, 110 macros) in Icarus with zero-delay cell
models and the SRAM macro models without bit flips; both checks pass. Its synthesis and
OpenROAD timing (the first step of ``make gls``), for the reduced netlist before placement and
with the SDC's early port delays: hold BC −6.4 ps as mapped; after buffering and hold repair
setup WC +796.9 ps, BC +1,459.8 ps, hold WC +30.5 ps, BC +0.5 ps
(``build/gls/synth/report.txt``). Synthesis, timing and the smoke test's build and run took
3,508 s wall together, 7.1 GB at the peak; the X check 375 s.

* ``dv/gls/ilx_gls_smoke_tb.sv``, driving only the top's ports: reset and init; nine
  ROUTE_INSERTs (VRF 1: IPv4 /8, /24, /32 nested, IPv6 /32 and /64 nested; VRF 2: IPv4 /16 and
  the IPv4 default, IPv6 /48; one REPLACED), each completion checked whole (status, tag, epoch 1
  to 9); 14 lookups with stated results (every prefix, the VRF default, a miss with and without
  a default, an empty VRF, bad_vrf); a ROUTE_DELETE (OK) and its repeat (NOT_FOUND), then 5
  lookups under result backpressure; EPOCH, STATUS and the key, result and completion counters
  read back. The RTL run (``make gls_rtl``, Verilator, random initial
  state) gives the same cycle counts: init done 131 cycles after reset release, first result 40
  cycles after its key.
* ``dv/gls/ilx_gls_xcheck_tb.sv``: started from X with reset asserted and released, every
  control output stays known (key_ready, result_valid, cmd_tready, cpl_tvalid, pready, pslverr,
  irq, slot_phase) over 341 cycles, and STATUS reads 0x9 with no unknown bit.

The suite's class testbench (``route_smoke`` with its reference model and random traffic) did
not fit on the netlist: its Verilator build with the ASAP7 cell models needed over 7 GB and had
not finished Verilating after 21 minutes.

ilx_em_top
----------

Block tests
~~~~~~~~~~~

``make -C dv/em run`` on commit 3940c18 (the block's RTL as merged): reduced build ``small``,
EM_ROWS 1K (5 ways of 1,024 rows), EM_SEARCH 128, SLOT_RATIO 64, assertions on, random initial
state, fixed seeds; saturating keys unless a gap is named. 27 runs: 26 pass, ``em_ecc_fifos``
failed then (it passes since, e.g. on e2da5f2). Each figure is a METRIC line of the run named
(the 1K load, then ``em_load_targets``, is now ``em_load_targets_1k``); targets are those of the
Exact-match table architecture (Default build, targets), a run fails when a figure with a target
misses it. The builds ``rows16k``, ``search16``, ``search256``, ``ratio16`` and ``ratio256``
(``em_params_*``) had no result then; ``make -C dv/em perf`` is under Full size below.

========================  ============================================  =================  ===========
run                       figure                                        measured           target
========================  ============================================  =================  ===========
``em_intake``             keys accepted per 64 cycles (min over         63 / 63 / 63 / 63  ≥ 63
                          windows) during 200 inserts / 200 deletes /
                          a flush / a rehash, table at 60% of the rows
``em_intake``             windows of 64 cycles checked: inserts /       27,568 / 25,535 /  reported
                          deletes / flush / rehash                      68,164 / 216,877
``em_intake``             EM_REHASH of way 1 at 60%                     216,940 cycles     reported
``em_intake``             insert time of the 200 inserts sent back to   2,492.37 / 3,200   reported
                          back (each waits behind those in the command  cycles
                          FIFO): mean / worst
``em_flush_lookups``      keys accepted per 64 cycles during the flush  63                 ≥ 63
                          of 800 IPv4 keys of one table (4,400 keys
                          loaded in three tables)
``em_flush_lookups``      windows checked; flush time                   100,362; 100,425   reported
                                                                        cycles
``em_latency``            latency with the output ready, every kind:    7 / 7              7
                          min / max
every run                 latency with the output ready, after output   9                  ≤ 12
                          stalls: max over the 27 runs
``em_load_targets_1k``    synthetic table (IPv4 : IPv6 : labels = 32 :  0                  0
                          12 : 10) to 67.5% of the rows: TABLE_FULL
``em_load_targets_1k``    insert time at that fill, output ready: mean  127.13 / 448       ≤ 500 /
                          / worst                                       cycles             ≤ 4,000
``em_load_targets_1k``    fill at the first TABLE_FULL, random keys     93.93%             reported
                                                                                           (aim ≥ 95%)
``em_table_full``         fill at the first TABLE_FULL, random keys     94.32%             reported
``em_rehash_each_way``    EM_REHASH of ways 0 / 1 / 2 / 3 / 4 in turn   83,099 / 77,609 /  reported,
                          at 67.5%, random output stalls                78,400 / 79,637 /  all OK
                                                                        74,327 cycles
``em_rehash_each_way``    entries moved out of ways 0 / 1 / 2 / 3 / 4   987 / 986 / 968 /  reported
                                                                        948 / 894
``em_rehash_fail``        entries moved before TABLE_FULL, rehash at    469                reported
                          86%
``em_insert_moves``       inserts at 90% whose path moved 1 / 2 / 3 /   3 / 3 / 3 / 0      reported
                          4 to 7 keys, each of seeds 1 and 2
========================  ============================================  =================  ===========

``make -C dv/em run`` on commit c9af16f: 34 runs, 33 on the 1K builds and
``em_params_rows16k`` on ``rows16k_cov`` (16K rows, line coverage); all 34 pass (1,725 CPU s
with the four builds, at load 20). ``em_params_rows16k`` has since moved to ``make -C dv/em
perf`` (build ``rows16k``, no coverage), for CI time, and has not run there yet. The figures
above are unchanged on it; the runs and checks added since for items of the Exact-match block
microarchitecture's test plan:

=======================  ===========================================  =================  ===========
run                      figure or check                              measured           target
=======================  ===========================================  =================  ===========
``em_insert_moves``      lookups of a moved key while it sat in two   9                  > 0
                         rows (path keys offered in turn), seed 1
``em_table_full``        rows read back with EM_READ_ROW after the    5,120 of 5,120     all
                         first TABLE_FULL, equal to the model's
``em_ecc_drain_path``    drain stopped at a re-read after a copy /    ECC_ERROR after    as the
                         at a first re-read (way 0, 70% fill)         841 / 5 moves      model
``em_ecc_drain_path``    drained entry's own row uncorrectable after  OK, 153 moved      as the
                         its scan: copied as scanned                                     model
``em_reset_rehash``      EM_REHASH of an empty way, no keys (resets   2,615 cycles       reported
                         placed 40, 25 and 8 cycles before its end)
``em_params_rows16k``    EM_REHASH of way 4, 4,096 keys in the table  52,171 cycles      reported
                         (16K rows, every other cycle free)
``em_random``            seeds 1 / 2 / 3: single-bit flips,           92, 19, 13 /       reported
                         double-bit flips repaired, SLOT_RATIO        101, 19, 13 /
                         changes                                      84, 20, 13
=======================  ===========================================  =================  ===========

Every ``em_ecc_*`` run but ``em_ecc_fifos`` ends by looking up every key of S
(``lookup_all``), as do ``em_rehash_fail`` and each stop of ``em_ecc_drain_path`` and
``em_ecc_midpath``. On commit 42c3b1f ``em_random`` also checks ENTRIES against the model
with no command outstanding: ``make -C dv/em run.em_random@1 run.em_random@2
run.em_random@3``, 3 of 3 pass; the other runs were not repeated on it. Not run:
``make -C dv/em perf``, ``dv/em/joint`` and the unit tests.

The reference model alone (``em_model``, 1K rows, in the run on 3940c18): first TABLE_FULL at
93.83% fill; inserts that moved 0 / 1 / 2 / 3 / 4 to 7 entries: 4,372 / 365 / 65 / 2 / 0;
entries moved by the rehash of ways 0 to 4: 714, 905, 942, 942, 935; flush cleared 159.

The hash unit alone, synthesized at 16K rows, is in the Exact-match block microarchitecture
(Hash unit).

Exact-match proofs
~~~~~~~~~~~~~~~~~~

``make -C formal em_upd.insert em_upd.drain em_upd.stalls em_upd.witness_move
em_upd.witness_drain`` (``formal/em_upd.sby``, abc bmc3) on commit d56a876: ilx_em_upd with a hash
model and a bank model, 3 ways x 4 rows, EM_SEARCH 8, 4-bit keys, from any table with each
entry at a candidate row and no key twice, the engine's flops without reset free at the start,
reads free to come back uncorrectable. The hash model gives the reset seeds' rows (and any
fixed rows for a loaded seed) without the seed expansion, so init is done in cycle 6 and the
command is accepted in cycle 7. Properties each cycle (``ilx_em_set_chk``): E1 and E2 for an
arbitrary tracked key, no stale copy, path order (a valid write lands on an empty row, a copy's
source or its own key; while a copy is open every write lands on its source; one open copy; a
copy keeps its payload), no completion with an open copy, the changed bit equal to the epoch
step, one command at a time. Uncorrectable reads come within the bounds on the probe, the
search, the drain scan and a move's first re-read. No task is k-induction; each bound is its
depth.

=========================  ==========================================  ===========  ========
task                       covers                                      result       CPU s
=========================  ==========================================  ===========  ========
``em_upd.insert``          one EM_INSERT or EM_DELETE, cycles 0-38:    PASS         195
                           the shortest insert with a move copies in
                           36 and overwrites the source in 38
``em_upd.drain``           one EM_REHASH, cycles 0-28: the shortest    PASS         93
                           drain's move copies in 26, clears in 28
``em_upd.stalls``          up to two EM_INSERT or EM_DELETE, free      PASS         102
                           update slots and completion backpressure,
                           cycles 0-19
``em_upd.witness_move``    an insert that moved an entry completes OK  reached 41   66
``em_upd.witness_drain``   a drain that moved an entry completes OK    reached 40   73
                           (seed load and quiet window included)
=========================  ==========================================  ===========  ========

Not reached by the proofs: an insert's completion after a move (cycle 41) and a drain's seed
load, quiet window and completion (40), which only the witnesses show; paths of two or more
moves, a mid-path stop and command sequences. The last cycles cost the most: ``em_upd.insert``
reached cycle 35 after 174 s and cycle 38 after 318 s of abc wall time on the shared machine.

``em_upd.insert`` at depth 42 (cycles 0-41, through that insert's completion), run alone from a
copy of the .sby with the depth raised: PASS in 350 CPU s, over the per-task budget of
about 300 CPU s, so ``make formal`` keeps depth 39.

A one-line fault applied to a copy (outside ``make mutants``; ``ilx_em_upd_move.sv:223``, the
new key written into ``path[1]`` instead of ``path[0]``) fails ``em_upd.insert`` at cycle 38 on
``a_order_legal`` and ``a_order_on_source``; it is not in the mutant table.

Full size
~~~~~~~~~

``make -C dv/em perf -j2`` on commit 3236c90 (the block's RTL as it stands), held to two cores
beside a layout run on the other six: build ``rows16k`` (EM_ROWS 16K, EM_SEARCH 128,
SLOT_RATIO 64; -O2, no coverage, assertions on, random initial state), seed 1, saturating keys
with the output ready unless a gap is named. Every figure below is the same as in the run on
commit e82829c, before the command FIFO moved into the shared ``ilx_cmd_intake`` and the slot
generator's phase flop changed.

===================  ============================================  ====================  ===========
run                  figure                                        measured              target
===================  ============================================  ====================  ===========
``em_perf``          fixed-seed synthetic table (32,768 IPv4,      0                     0
                     12,288 IPv6, 10,240 labels; digest
                     2ad8f51eb3887224; 67.50% of the rows), 8
                     commands queued: TABLE_FULL
``em_perf``          load time                                     7,170,946 cycles      reported
``em_perf``          insert time at that fill, 1,000 inserts each  147.15 / 448 cycles   ≤ 500 /
                     followed by a delete: mean / worst                                  ≤ 4,000
``em_perf``          EM_REHASH of ways 0 to 4 in turn at that      all OK; 0 each        all OK;
                     fill: status; keys of the table not looked                          0
                     up during each drain
``em_perf``          EM_REHASH time of way 0 / 1 / 2 / 3 / 4       4,807,869 /           reported
                                                                   4,496,874 /
                                                                   4,372,778 /
                                                                   4,590,890 /
                                                                   4,426,538 cycles
``em_perf``          entries moved out of way 0 / 1 / 2 / 3 / 4    15,482 / 15,631 /     reported
                                                                   15,642 / 15,133 /
                                                                   14,597
``em_perf``          fill at the first TABLE_FULL, random keys     92.79%                reported
                     one at a time after the rehashes                                    (aim ≥ 95%)
``em_perf``          keys accepted per 64 cycles (min over         63                    ≥ 63
                     windows with a command in progress)
``em_load_targets``  random keys (32 : 12 : 10) one at a time to   0                     0
                     67.5%: TABLE_FULL
``em_load_targets``  insert time of that load: mean / worst        127.57 / 448 cycles   ≤ 500 /
                                                                                         ≤ 4,000
``em_load_targets``  fill at the first TABLE_FULL, random keys     91.31%                reported
                     (40% key gaps)                                                      (aim ≥ 95%)
``em_load_targets``  latency with the output ready                 7                     ≤ 12
``em_params_16k``    the load of ``em_load_targets`` again, then   the same figures      as there
                     back to 67.5% by deletes
``em_params_16k``    EM_REHASH of way 0 at 67.5%, 40% key gaps:    489,320 cycles;       reported
                     time; entries moved                           12,004
===================  ============================================  ====================  ===========

All four runs passed, 18 minutes wall in all with the build: ``em_perf`` 34.7 M cycles (1,012
CPU s; 34.1 M keys, each result checked by the scoreboard), ``em_load_targets`` 7.7 M (291 CPU
s), ``em_params_16k`` 8.4 M (311 CPU s), ``em_params_rows16k`` 135 K (8 CPU s: the 16K build's
rows and matrices through collision chains of one to three moves and a full cluster, latency
at most 9 with 10% output stalls); latency with the output ready 7 in each of the others. A drain at 16K rows moves some 15,000 entries at about 4.6 update slots each, one
slot in 64 cycles under saturating keys; with 40% key gaps (free cycles are update slots) the
same drain takes a tenth of the time.


Joint test
~~~~~~~~~~

``make -C dv/em/joint run`` on commit d922704: ``ilx_top`` at the reduced ``make test`` build
(64 VRFs, NODE_DEPTH 1K) and ``ilx_em_top`` at 1K rows, one key stream, route churn on
``ilx_top`` and exact-match inserts, deletes and one EM_REHASH together; figures over windows
in which a key was offered in every cycle and both outputs were ready.

======================  ============================================  ===============  ===========
run                     figure                                        measured         target
======================  ============================================  ===============  ===========
``em_joint_ilx_top``    keys taken by each block per 64 cycles (min   63               ≥ 63
                        over windows), PHASE_EXT 1
``em_joint_ilx_top``    cycles both blocks refused a key / only the   278 / 822 / 0    reported
                        exact-match block / only ``ilx_top``
``em_joint_own_phase``  keys taken by each block per 64 cycles,       62               reported
                        PHASE_EXT 0                                                    (62
                                                                                       expected)
``em_joint_own_phase``  cycles both refused / exact-match only /      0 / 1,653 / 224  reported
                        ``ilx_top`` only
both runs               exact-match latency with the output ready,    9                ≤ 12
                        after output stalls: max
======================  ============================================  ===============  ===========

``em_joint_top_reset`` resets ``ilx_top`` alone three times under keys (``rst_ni`` falling
833, 1 and 2,083 ps after a clock edge, held 40, 80 and 20 cycles) while ``ilx_em_top`` runs
with PHASE_EXT 1 and inserts queued; it requires at most one key refused by ``ilx_em_top`` per
reset and at least 63 keys in every 64-cycle window. All three runs pass on commit d922704
(``make -C dv/em/joint run``).

``em_joint_reset_random`` (seeds 1 and 2) resets ``ilx_top`` alone about 50 times per seed
(``rst_ni`` falling at a random point inside a cycle, at random phases of the slot counter,
seven times per seed inside the ``slot_phase_o`` pulse; held 1 to 100 cycles) and
``ilx_em_top`` alone 9 and 12 times, with saturating keys on both streams, both outputs ready
and commands on both blocks. At every edge: ``slot_phase_o`` as Ilex-LPM interface (Timing)
gives it, its first pulse at edge SLOT_RATIO + 2 after each release, no change off a clock
edge; each block refuses a key only in the cycle after a pulse; no result or command taken by
a block in reset. ``ilx_em_top``'s EPOCH read twice in each reset of ``ilx_top`` does not
change (a reset window runs from the fall of ``rst_ni`` to the first pulse after its release).
Both runs pass on commit 79a4b35, with the three above (5 passed, 0 failed):

====================================================================  =============  ========
figure (seed 1 / seed 2)                                              measured       target
====================================================================  =============  ========
``slot_phase_o`` errors; its changes off a clock edge                 0 / 0; 0 / 0   0
keys refused after no pulse: ``ilx_top``; ``ilx_em_top``              0 / 0; 0 / 0   0
exact-match keys refused in ``ilx_top``'s reset windows               11 / 10        reported
exact-match keys offered in those windows                             6,032 / 6,075  reported
exact-match keys per 64 cycles in ``ilx_top``'s reset (min)           63 / 63        ≥ 63
``ilx_em_top`` EPOCH checks in ``ilx_top``'s reset, all unchanged     51 / 48        all
``ilx_top`` results left unchecked, resets with no command in flight  0 / 0          reported
the same, resets that cut route commands off                          7,655 / 8,648  reported
====================================================================  =============  ========

The parser feeds ``ilx_top`` directly and ``ilx_em_top`` through a two-key queue: ``ilx_top``
takes a key only while the queue has room, so each block sees a stream that keeps valid and
data until its transfer (Ilex-LPM interface, Ports), and both blocks' key-hold checks are on.
Both blocks leave the first reset together, so in ``em_joint_own_phase`` the exact-match block
is reset again 24 cycles after a phase pulse of ``ilx_top`` to put its own counter out of step;
that run gives 62, with no cycle refused by both.

Gate level
~~~~~~~~~~

``make gls`` (its ``gls_em`` half), commit b26fada, on a machine shared with layout runs and
simulations (load 9 to 15 on 8 cores): the reduced netlist (EM_REDUCED_PARAMS of
``syn/reduced.mk``: EM_ROWS 1K, EM_SEARCH 64) in Icarus with zero-delay ASAP7 cell models and
the SRAM macro models without bit flips; both checks pass. Synthesis and OpenROAD timing, the
first step: 171,313 cells and 34 macros (20 ``fakeram7_256x256`` for the ways, 12
``fakeregfile_32x46`` and 2 ``fakeregfile_64x64`` for the FIFOs and ECC logs). Before
placement, with the SDC's early port delays, as mapped, setup WC -6,382.9 ps from unbuffered
high-fanout nets and hold BC -6.4 ps; after buffering and hold repair setup WC +844.4 ps, BC
+1,462.0 ps, hold WC +30.5 ps, BC +0.2 ps (``build/gls_em/synth/report.txt``). Synthesis,
timing and the smoke test's build and run took 3,476 s wall together, the X check 201 s.

* ``dv/gls/ilx_em_gls_smoke_tb.sv``, driving only the block's ports: reset and init; seven
  EM_INSERTs, each completion checked whole (status, tag, epoch, way and row, changed): keys A,
  B and C of the interface's hash vectors (IPv4, IPv6, label) to way 0 at their stated rows, an
  IPv4 key D whose way-0 row is A's to way 1 (row 461 by the interface's vector script), A with
  its ignored value bits set and a new payload (REPLACED, changed), C with the same payload
  (REPLACED, no change), kind 3 (BAD_COMMAND); 12 lookups with stated results (a hit and misses
  of each kind, ignored value bits, another table, bad_kind), the first at latency 7; an
  EM_DELETE (OK) and its repeat (NOT_FOUND), an EM_READ_ROW of D's row; 5 lookups under result
  backpressure; EPOCH, STATUS, ENTRIES and the key, result, hit, lookup-error, command and
  completion counters read back. Passes: init done 1,027 cycles after reset release, the test
  ends at cycle 1,168. The RTL run (``make gls_rtl``, Verilator,
  random initial state) gives the same cycle counts.
* ``dv/gls/ilx_em_gls_xcheck_tb.sv``: started from X with reset asserted and released, every
  control output (key_ready, result_valid, cmd_tready, cpl_tvalid, pready, pslverr, irq) stays
  known over the 1,237 cycles checked through init and 200 idle cycles after it, and STATUS reads
  0x9.

Not run at gate level: the full-size netlist, the block's class testbench, timing after layout.

Synthesis and timing
~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_TOP=ilx_em_top`` (the second half of plain ``make synth``) on commit 8b5d3c3
(the slot generator's mended phase flop, the command FIFO in ``ilx_cmd_intake``): full size
(EM_ROWS 16K, EM_SEARCH 128), 400 MHz, the port delays of ``syn/constraints.sdc`` (late 500 ps,
early 35 ps in and −50 ps out, BUFx2 drive, 3.9 fF load), before placement (hierarchical
mapping, ideal clock, no wires). 225,358 cells, 214 macros, 702,824 µm². As mapped, setup WC
−6,621.4 ps and BC −1,399.3 ps from unbuffered high-fanout nets, hold BC −6.4 ps; after
``repair_design`` (28,447 buffers) and hold repair (561 hold buffers) setup WC +824.3 ps, BC
+1,462.0 ps, hold WC +30.5 ps, BC +0.2 ps. The worst setup path runs inside the search unit
(``u_upd/u_search``); the least hold margins are on ports: at WC a command-data input through
one hold buffer into the command FIFO's register file (against the macro's 50 ps hold time), at
BC the APB read-data output from its flop through an inverter (against the −50 ps early output
delay). 1,732 s wall, 1.5 GB peak, beside two layout runs and simulations.

Layout
~~~~~~

``make pnr`` takes the block unit by unit (``EM_PNR_UNITS`` in the Makefile) from the same
``syn/config.mk`` and ``syn/constraints.sdc`` as ``ilx_top``'s units (early and late port
delays, driving cell and load; ``ilx_top`` Layout), WC and BC corners, at
``EM_REDUCED_PARAMS`` (``syn/reduced.mk``: EM_ROWS 1K, EM_SEARCH 64; the hash unit at 64 rows).
No unit is past 40,000 cells at these sizes, so none needed a smaller size. Cells after the
flow's synthesis (its ``synth`` goal alone, commit e82829c, the hash unit after 6efdc9e;
``synth_stat.txt``):

==========================  ======  ======  =========  =========  ===========
unit                        cells   macros  area µm²   port bits  utilization
==========================  ======  ======  =========  =========  ===========
``ilx_em_upd_ctrl``         21,963  0       3,081      5,090      18%
``ilx_em_regs``             22,269  14      4,686      1,870      40%
``ilx_em_pipe``             27,237  20      59,020     2,583      40%
``ilx_em_upd_search``       33,733  0       4,307      3,260      20%
``ilx_em_hash`` (64 rows)   37,260  0       5,286      838        40%
==========================  ======  ======  =========  =========  ===========

Runs on commit c9cf3b3 (the block's RTL as it stands), ``make pnr PNR_UNITS=
EM_PNR_UNITS=<unit>``, one at a time with six cores, beside ``.ci/run`` held to two cores and
simulations; the check counts ports without delays and endpoints with no check (all 0):

+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| unit                        | cells  | setup WNS WC | hold WNS WC / | router | unrouted | run    |
|                             |        | / BC         | BC            | DRC    | nets     | time   |
+=============================+========+==============+===============+========+==========+========+
| ``ilx_em_upd_ctrl`` (18%)   | 26,886 | +785.9 /     | +41.9 / +13.8 | 0      | 0        | 37 min |
|                             |        | +1,104.7 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_em_regs`` (14 macros; | 27,571 | +706.5 /     | +47.2 / +30.9 | 0      | 0        | 29 min |
| hold margin 40 ps)          |        | +1,396.2 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_em_upd_search`` (20%) | 35,241 | +140.6 /     | +44.7 / +16.4 | 0      | 0        | 46 min |
|                             |        | +1,260.2 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+
| ``ilx_em_hash`` (64 rows)   | 37,921 | +1,100.9 /   | +24.6 / +10.2 | 0      | 0        | 36 min |
|                             |        | +1,551.1 ps  | ps            |        |          |        |
+-----------------------------+--------+--------------+---------------+--------+----------+--------+

Least hold margins at BC, each an output from its flop: the update control's completion
(+13.8 ps), the search unit's read count (+16.4 ps), the hash unit's response to the update
engine (+10.2 ps); the registers' is the completion FIFO's read pointer into its register file
(+30.9 ps, with the 40 ps margin that ``ilx_regs_ecc_log`` needs for the same kind of path). The
search unit's worst setup path is inside it, from its process state into the stored entries
(+140.6 ps at WC). Detailed routing took 17 to 28 minutes, 10.7 to 15.5 GB at the peak.

``ilx_em_pipe`` (20 way macros, 5 µm halo) has no passing run. At 40% (c9cf3b3; core 387 µm
wide) the power grid was built; after global route setup at WC was −59.6 ps (16 endpoints the
flow's repair left: a way request input, ``upd_pipe_way_req_i``, through about 1 ns of wire and
buffers across the core into a way macro) and hold at BC −0.9 ps (an ECC event output); its
detailed router was killed by the out-of-memory killer at 23.7 GB after 11 minutes.
A second run with the pipe at 50% (c9cf3b3's tree with ``ILX_CORE_UTILIZATION_ilx_em_pipe =
50``, not kept in the configuration; core 344 µm wide) was left at −21.7 ps setup at WC and
−10.4 ps hold at BC after global route (two setup endpoints; the same kind of path, way
request inputs into way macros, whose clock the macro tree brings late), and its detailed
router, with four threads and nothing else on the machine, reached 23 GB within its first
iteration (9,808 violations at 60% of it), the machine's limit, made no progress there for
14 minutes and was stopped.

Not laid out: ``ilx_em_top``'s own glue (reset synchronizer, slot generator, result FIFO)
and ``ilx_em_upd``'s (45,489 cells whole even at EM_SEARCH 16; it goes by its search and
control units).

Mutants
~~~~~~~

m31–m40 of ``dv/mutants/mutants.tsv``, drawn once with ``draw.sh 10 dv/mutants/units_em.tsv``
(the units' shares by logic lines: ilx_em_upd with its search, move, drain and flush files 7,
ilx_em_regs 1, ilx_em_pipe 1, ilx_em_hash 1, ilx_em_top with ilx_slot_gen 0; 5 control).
Each runs the cheapest test that kills it: one build and one test of a unit test, or
``em_smoke`` for the pipe and the registers, which have no unit test. Run with
``dv/mutants/run_mutant.sh`` on commit 569b0b5 (m38–m40 on 311cabc, before ilx_em_upd's
control moved into ilx_em_upd_ctrl), at most three at once on the shared machine, without
ccache; CPU seconds (user + system) are nearly all the build. m35 was drawn as
``ilx_em_upd.sv:228``; its mux has since moved into the way-port unit. m38's line was 259 in
those runs and is 232 since the command intake moved out of ilx_em_regs.

===  ============================  ========  =================================  ======  =====
id   line                          class     test                               result  CPU s
===  ============================  ========  =================================  ======  =====
m31  ``ilx_em_upd_move.sv:115``    control   ``unit:em_upd:rows1k:midpath``     killed  214
m32  ``ilx_em_upd_search.sv:412``  control   ``unit:em_upd:rows1k:statuses``    killed  207
m33  ``ilx_em_upd_move.sv:95``     control   ``unit:em_upd:rows1k:placement``   killed  209
m34  ``ilx_em_upd_search.sv:240``  control   ``unit:em_upd:rows1k:drain_fail``  killed  184
m35  ``ilx_em_upd_ports.sv:102``   datapath  ``unit:em_upd:rows1k:drain``       killed  184
m36  ``ilx_em_upd_search.sv:279``  datapath  ``unit:em_upd:rows1k:table_full``  killed  184
m37  ``ilx_em_upd_flush.sv:141``   datapath  ``unit:em_upd:rows1k:flush``       killed  181
m38  ``ilx_em_regs.sv:232``        datapath  ``top_em:em_smoke``                killed  287
m39  ``ilx_em_pipe.sv:302``        control   ``top_em:em_smoke``                killed  272
m40  ``ilx_em_hash.sv:263``        datapath  ``unit:em_hash:rows1k``            killed  60
===  ============================  ========  =================================  ======  =====

m31 survived the ``em_upd`` midpath test, whose damage flipped key bits so that the re-hash
missed as well; its last two cases now damage the payload. m38 survived ``em_smoke`` until it
read each entry back with EM_READ_ROW. ``make mutants`` in CI's run of commit e2da5f2 on eight
cores kills all ten, with ccache: 17 to 133 s each (m31-m33, the first ``em_upd`` builds, 119 to
133 s; m39 53 s).
