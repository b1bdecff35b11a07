# Ilex-LPM

Route and ACL lookup engine for a provider-edge routing ASIC, in SystemVerilog. One key per
clock at 400 MHz; longest-prefix match over 4,096 VRFs of IPv4 and IPv6 routes (to /64) and a
2,048-rule five-tuple ACL; route inserts and deletes and ACL replacements applied hitlessly while
lookups run at full rate.

```
 cmd AXI4-S 256 ──►┌──────────────┐──► cpl AXI4-S 256
 APB4 32 ─────────►│ ilx_regs     │──► irq
                   │ framing, ECC │◄── ECC events from every RAM
                   │ logs, counter│
                   └──┬────────┬──┘
          route cmds  │        │  ACL cmds
          ┌───────────▼──┐  ┌──▼───────────┐
          │ ilx_lpm_upd  │◄─┤ ilx_commit   │ slots, epoch, visible-write grant,
          │ probe, COW,  │  │              │ ACL staging and root flips
          │ collapse     │  └──┬────────┬──┘
          └──┬─────▲──┬──┘     │        │
   alloc/free│ probe  │ bank   │ slot,  │ cut, rule,
             │ words  │ ports  │ epoch  │ root writes
       ┌─────▼────┐   │   ▼    ▼        ▼
       │ ilx_alloc│  ilx_lpm_pipe: VRF ─ node 0..10 ─ result ─┐
       │ buddy per│                                           ├─► merge ─► FIFO 48 ─► result
       │ bank, def│  ilx_acl_pipe: root ─ cut 0..5 ─ bucket ─ 8 cmp ─ priority ─ delay ─┘
       │ free list│        ▲
       └────▲─────┘  ┌─────┴───┐
   release  └────────┤ ilx_key │◄── key 320 b          credits ◄── result leaves FIFO
   when no older key │ credits,│
                     │ epochs  │
                     └─────────┘
```

## Features

- Stride-6 tree bitmap, one SRAM bank per level: VRF table, 11 node stages of three cycles
  (read and syndrome; correct and match; popcount and pointer OR), result read. Node bank depths
  follow the prefix-length mix: 16K, 12K, 12K, 32K, 24K, 16K, 12K, 24K, 8K, 8K, 8K words at the
  default NODE_DEPTH of 16K (fixed quarters of NODE_DEPTH per level). IPv4 keys ride
  levels 6–10 without reads, so both families have the same fixed latency.
- ACL decision tree compiled by the control plane: table roots in flops, six cut levels of up to
  6 bits across two fields (a level-5 cut names its bucket), buckets of 4 or 8 rules read in one
  cycle, parallel prefix, range and masked comparators, priority select; node words range-checked
  when written.
- Hitless update: every change becomes visible through one word write. Inserts and deletes build
  new arrays copy-on-write, one visible write is granted at a time only while no key older than
  the current epoch is in flight, superseded blocks wait on deferred-free lists until no older key
  is in flight. Deletes never fail for memory (a delete-only scratch block per bank).
- Hardware route engine: insert, replace, path creation, delete with collapse to the VRF root,
  default routes, flush with a walk that frees what it can read, and ROUTE_RECLAIM, which
  rebuilds the node and result allocator maps from the live tries under full-rate lookups (so
  blocks under unreadable words come back without a reset).
- Buddy allocator per bank (orders 0–6) in bitmap form with best fit, exact-block free check,
  free-word counters over the superblocks in use, retry while deferred blocks are pending; a
  superblock whose map word is unreadable is taken out of use and allocation goes elsewhere;
  ACL_REBUILD and ACL_CLAIM give ACL pools such superblocks back with the live blocks the host
  names.
- SECDED (Hsiao) on every RAM; correctable errors corrected, uncorrectable ones flagged in the
  result (an uncorrectable word in the command, completion or result FIFO marks its packet,
  completion or result instead of passing on), and every event counted and logged: separate 16-record logs for corrected and
  uncorrectable errors, records of route RAMs naming the VRF and family, and a filter per log
  that logs a repeating word once until software clears it. The logs and the completion FIFO
  are register-file macros with SECDED like the other RAMs (a log's own errors are logged as
  RAM ids 50 and 51; an unreadable record shows as read, marked damaged).
- Update slots: every idle cycle plus one reserved cycle in SLOT_RATIO (16–256, default 64).
- Streams: keys and results valid/ready with packed structs; commands and completions on
  256-bit AXI4-Stream; APB4 registers; C register header `sw/ilx_regs.h`.

Specification: `doc/interface.rst` (ports, formats, timing, commands, registers),
`doc/microarchitecture.rst` (units, contracts, cycle plan), `doc/design_review.rst` (plan
review findings and the tests that cover them), `doc/table_model.rst` (synthetic table).

## Release 1.0

Release 1.0 of `ilx_top` is the commit tagged `v1.0`: `VERSION` reads 1.0, and so does the
VERSION register (0x00010000). Its synthesized RTL (`rtl/ilx.f`) is unchanged since commit
13fd9b5, so each step below ran on the release's RTL, on the commit named:

| step | target | commit | result |
|---|---|---|---|
| lint, elaboration, unit and top-level tests, proofs, mutants, coverage | `.ci/run`, held to two cores | e561a34 | 100 runs pass; 11 of 11 proofs; 28 of 30 mutants killed, 2 waived; lines / branches 99.4% / 99.1%; 107 of 107 cover points |
| full-size synthesis and timing, WC / BC | `make synth` | 13fd9b5 | setup +727.5 / +1,442.6 ps, hold +54.4 / +0.5 ps |
| layout, unit by unit at the reduced sizes | `make pnr` | 02e45e7, b512e5a, 2135b10, 636868d, d5b1ea9 | 14 of the 18 units of `PNR_UNITS` pass; `ilx_lpm_upd_ctrl`, `ilx_acl_bucket`, `ilx_commit` and `ilx_regs_ecc_log` have no passing run after two or more attempts each (known issues) |
| gate level, reduced netlist: smoke test and X check | `make gls` | 85519e1 | both pass |
| full-size table load and churn | `make -C dv perf` | 2135b10 | `route_perf` passes; `fit_full` (not in `PERF_TESTS`) has no result |

The commits after e561a34 change the README, the layout unit list, utilizations and the ACL
bucket's hold margin (`Makefile`, `syn/config.mk`), and add `VERSION`. Not run: gate level of the
full-size netlist; layout of the whole block, of each parent's own glue logic (with
`ilx_regs`' FIFOs and command queues) and of more than one instance of a repeated unit; timing
across units with layout parasitics; `fit_full` to its end.

## Layout

| path | content |
|---|---|
| `rtl/` | RTL, `rtl/ilx.f` file list, `rtl/checkers/` bound assertion modules |
| `dv/models/` | SRAM macro models with bit-flip control (`ilx_sram_fault_pkg`) |
| `dv/unit/*/` | unit testbenches (SECDED, FIFO, RAM wrapper, key intake credits, lookup pipe, route engine, allocator, commit and its slot-ratio clamp, ACL pipe, registers, command framer under queue stalls) |
| `dv/mutants/` | deliberate test bugs: the table of one-line RTL faults, the script that drew their lines, the runner, the quick form of the ACL pipe unit test |
| `dv/tb/`, `dv/tests/` | top-level testbench: agents, reference model, scoreboard, tests |
| `formal/` | SymbiYosys proofs of the allocator, the deferred-free release, the scratch-block release and the exact-match update engine's set invariants |
| `syn/` | synthesis and timing scripts, SDC, reduced-size parameters, the one ORFS config of `make pnr` and its layout harness (`ilx_result_stage_fifo`: the result stage feeding the result FIFO) |
| `dv/gls/` | Icarus testbenches of the synthesized netlist: a smoke test at the ports, and from X through reset |
| `sw/ilx_regs.h` | register header |
| `doc/em_*.rst`, `rtl/em/ilx_em_pkg.sv`, `sw/ilx_em_regs.h`, `dv/em/`, `dv/unit/em_hash/` | the exact-match companion block: interface and microarchitecture (with test plan), its type package, register header, reference model, testbench and tests; its RTL is not in this repository yet (known issues) |

## Build and test

Needs Verilator 5, slang, Yosys with read_slang, SymbiYosys with the yices and bitwuzla solvers,
OpenROAD and the ASAP7 platform of
OpenROAD-flow-scripts (`/opt/orfs/flow/platforms/asap7`).

```
make -j$(nproc) lint elab test   # the test command; .ci/run adds formal and mutants to it, then coverage
make -j$(nproc) formal           # allocator, reclamation and scratch proofs (SymbiYosys)
make coverage                    # lines and branches (fails under 90%), cover points: make test's data
make -j$(nproc) mutants          # deliberate one-line RTL faults, each on a copy, behind its unmutated test
make synth                       # full-size synthesis (hierarchical) and OpenROAD timing at WC and BC
make pnr                         # stock OpenROAD flow, unit by unit at the reduced sizes (not in CI)
make gls                         # reduced netlist in Icarus: smoke test, and from X through reset (not in CI)
make gls_rtl                     # the same smoke test on the RTL (Verilator)
make -C dv perf                  # full-size table load and churn (long; not in CI)
```

`make test` runs every unit testbench and the top-level suite (`dv/Makefile`) with assertions on,
random initial state (two exceptions under known issues) and fixed seeds, and ends with an "N passed, M failed" line over the runs.
It is one job list for `make -jN` (`dv/test.mk`): every unit and top-level build, then every
run, longest first by `dv/run_times.txt` (written by `make run-times` from the last run); with
`formal` among the goals, the proofs join the runs in that list, by time with them, and
with `mutants`, each mutant joins it behind the unmutated runs of its test. The
builds carry line and user coverage (in the unit builds for `rtl/*.sv` only,
`dv/unit/coverage_off.vlt`, as only those lines count), and each run writes its data beside its
log, which `make coverage` merges without building or running anything. Testbench checks called
from many places are class methods or functions kept out of line, since Verilator otherwise
copies a module task into every call site. Verilator's C++ goes through
ccache where it is installed, so a mutant's copy recompiles only the objects its one-line
change touches. Every job count follows `make -j` (and `nproc` in `.ci/run`). C++ levels:
the top-level builds compile their per-cycle code at -O1 (-O2 in the full-size `make perf`
build) with GCC's alias queries in value numbering capped at 100 an access (without the cap,
those queries take most of the compile time on Verilator's long functions; with it a
per-cycle file compiles in a third of the time, to the same code size and run time), and the
testbench's several hundred small class files in 24 groups, as each C++ file loads the
model's precompiled header (about 170 MB); unit builds are unoptimised, as their runs take
seconds, except the route engine's (-Os); the runtime library is at -O2 in the top-level
builds (its assertion control is called on every assertion: 15% of `route_exhaust`'s time at
-O0), the same in each so that ccache compiles it once. `.ci/run` runs `make -k -jN test
formal lint elab mutants` (the longest builds start first), then `make coverage`, and prints each
step's wall and CPU seconds, the compiler cache's hits and misses and the ten slowest jobs.

CI time (limits: 30 minutes on eight cores, 100 minutes held to two). Held to two cores
(`taskset -c 0,1 bash .ci/run`, clean clone of commit e561a34, the other six cores running two
layout runs and other builds at load 16 to 23): 5,002 s (83 minutes), passed; the test step
4,976 s wall and 9,410 CPU s (five top-level builds 3,247, fifteen unit builds 864, 85
top-level runs 2,622, unit runs 282, eleven proofs 926, 30 mutants 1,300), coverage 19 s,
6.0 GB in `build/` at the end. On eight cores, CI's run of commit 2135b10 on a clean clone of
this machine passed in 1,579 s (26 minutes); the commits after it change only the testbench's
SRAM models and the allocator pool's checker (each compiles a helper once instead of at every
call: the small build's C++ from 91.8 to 82.8 MB) and the README.

## Measured results

Figures from `make test` (top-level suite, reduced build: 64 VRFs, NODE_DEPTH 1K, so node banks
of 512 to 2K words, 2K-word result bank; saturating lookups, random backpressure) unless another
target is named. Targets are the requirements'; a test fails when a figure with a target
misses it (`tb_metric`).

| figure | measured | target | run |
|---|---|---|---|
| keys accepted per 64 cycles, route churn, SLOT_RATIO 64 (min over windows) | 63 | ≥ 63 | `make test`: `route_churn` |
| same, churn with deep keys | 63 | ≥ 63 | `make test`: `route_churn` |
| same, during ACL commits, 8 / 4 rules per bucket | 63 / 63 | ≥ 63 | `make test`: `acl_replace`, `acl_replace_rpb4` |
| same, ACL commit with route churn | 63 | ≥ 63 | `make test`: `acl_commit_churn` |
| same, during ROUTE_RECLAIM | 63 | ≥ 63 | `make test`: `route_reclaim_root` |
| keys per 64 cycles at SLOT_RATIO 16 / 256 | 60 / 63 | reported | `make test`: `route_churn_r16`, `_r256` |
| latency accept → result, IPv4 / IPv6, output ready | 40 / 40 | ≤ 48 | `make test`: `route_latency` |
| latency after a long output stall, output ready again | 45 | ≤ 48 | `make test`: `route_latency` |
| route command time, churn mix, SLOT_RATIO 64: mean / worst | 126 / 331 cycles | ≤ 4,000 / ≤ 40,000 | `make test`: `route_churn` |
| same, churn with deep keys: mean / worst | 152 / 465 cycles | ≤ 4,000 / ≤ 40,000 | `make test`: `route_churn` |
| same during an ACL commit: mean / worst | 162 / 291 cycles | reported | `make test`: `acl_commit_churn` |
| largest copy (63 → 64 children), one slot in 64 | 8,231 cycles | ≤ 40,000 | `make test`: `dv/unit/lpm_upd` |
| ACL replacement of a 2,048-rule table, worst | 14,850 cycles | reported | `make test`: `acl_replace` |
| ROUTE_RECLAIM of a reduced table (2,030 to 2,642 live words) under saturating lookups | 16,335–20,709 cycles | reported | `make test`: `route_reclaim_*` |
| same, unit test at one slot in 64 (1,197 words, 128 VRF entries) | 59,306 cycles | reported | `make test`: `dv/unit/lpm_upd` |
| synthetic table fit, fullest node bank (bank 5) | 76.4% | ≤ 85% every bank | `make test`: `fit_layout` |
| same, mixed system run (route and ACL churn, ROUTE_RECLAIM, bit flips, SLOT_RATIO changes, stalls, reset and reload), three seeds | 63 | ≥ 63 | `make test`: `sys_mix` |
| latency with the output ready, mixed system run: min / max | 42 / 43 | ≤ 48 | `make test`: `sys_mix` |
| ROUTE_RECLAIM over 8,192 VRF entries (VRF_COUNT 4096 build) under saturating lookups | 60,914 cycles | reported | `make test`: `param_vrf_top_vrf4k` |
| full-size default build (4,096 VRFs): synthetic table loaded through the command port, routes / OUT_OF_MEMORY | 150,000 / 0 | 150,000 / 0 | `make -C dv perf`: `route_perf` |
| same, keys accepted per 64 cycles during route churn (min over windows) | 63 | ≥ 63 | `make -C dv perf`: `route_perf` |
| same, latency accept → result, IPv4 / IPv6, output ready | 40 / 40 | ≤ 48 | `make -C dv perf`: `route_perf` |
| same, route command time, churn mix on the loaded table: mean / worst | 261 / 2,313 cycles | ≤ 4,000 / ≤ 40,000 | `make -C dv perf`: `route_perf` |
| same, bank fill after the load (FREE_WORDS), fullest node bank (bank 5) / result bank | 76.4% / 76.9% | ≤ 85% every bank | `make -C dv perf`: `route_perf` |
| RTL line / branch coverage (branches merged over instances) | 99.4% / 99.1% | ≥ 90% | `make coverage` |
| test-plan cover points hit | 107 of 107 | all | `make coverage` |
| deliberate one-line RTL faults killed | 28 of 30 (m05, m30 waived) | 30, at most 2 waived | `make mutants` |
| allocator, reclamation and scratch proofs | 11 of 11 pass (5 unbounded, 4 bounded, 2 cover) | all | `make formal` |

Mutants (`make mutants`, `dv/mutants/`; deliberate test bugs, each applied to a copy): 30
one-line faults on lines drawn once by `dv/mutants/draw.sh`, shared among the units by their
logic lines: ilx_lpm_upd 9, ilx_alloc 5, ilx_regs 5, ilx_lpm_pipe 3, ilx_top with the shared RAM,
FIFO and SECDED files 3, ilx_acl_pipe 2, ilx_commit 2, ilx_key 1; 15 in control logic. Each runs
against its unit's own test, except the one in ilx_top, which has no unit test and runs
`route_cases_v4`. Every unit's tests pass, so no unit's share is still to come. The runner prints
the counts per unit and fails on a mutant that is neither killed nor waived, or on more than two
waived. A mutant's copy is built with the flags of `make test`'s build of its unit, so ccache
serves every object that its one-line change leaves alone.

Test, coverage, proof and mutant figures are from `.ci/run` on a clean clone of commit e561a34,
held to two cores (`taskset -c 0,1 bash .ci/run`).
The churn mix is that of
`dv/tests/route_churn.sv` (inserts, deletes, next-hop changes and
flushes on a loaded reduced table). The route command time is from the command's first beat
accepted to its completion accepted. Per-bank fit of the synthetic table (layout model,
`doc/table_model.rst`, default sizes, scratch included): node banks 0–10 at 6.4, 12.5, 53.5,
67.3, 65.1, 76.4, 59.9, 61.2, 16.1, 35.1, 29.3%; result bank 76.9%.

Synthesis and timing (`make synth`: Yosys with read_slang onto ASAP7 RVT cells, hierarchy kept
and each unit mapped by ABC alone, SRAM macros as blackboxes; then OpenROAD at 2,500 ps at the WC
and BC corners with 500 ps port delays, ideal clock, no wires), run on commit 13fd9b5, whose
ilx_top RTL is that of this commit: 87 minutes of Yosys (3.0 GB peak) on a shared machine; its
OpenROAD timing step was stopped once for memory and run again alone on the same netlist (the
command of the synth target's timing step). `ilx_commit` alone at the default sizes (`make synth
SYNTH_TOP=ilx_commit`) went from 71,674 cells with its rule staging queues in flops to 34,527
with them in one register file (8 macros); setup slack at WC after hold repair +876 ps.

| figure (full-size default build) | measured | target | run |
|---|---|---|---|
| cells / SRAM macros | 1,049,692 / 1,045 | reported | `make synth` |
| area, cells and macros (before buffering) | 2,825,097 µm² | reported | `make synth` |
| worst setup slack WC / BC, after gain buffering | +727.5 / +1,442.6 ps | ≥ 0 | `make synth` |
| worst hold slack WC / BC, after gain buffering | +54.4 / +0.5 ps | ≥ 0 | `make synth` |
| worst setup slack WC / BC, after hold repair | +727.5 / +1,442.6 ps | ≥ 0 | `make synth` |
| worst hold slack WC / BC, after hold repair | +54.4 / +0.5 ps | ≥ 0 | `make synth` |
| worst setup slack WC / BC, as mapped (high-fanout nets unbuffered) | −4,677.3 / −38.8 ps | reported | `make synth` |
| worst hold slack WC / BC, as mapped | +49.1 / −1.2 ps | ≥ 0 after repair | `make synth` |

Where the cells go (`make synth`, commit 13fd9b5, cells of each top-level unit with everything
below it, from the hierarchy section of `build/synth/stat.txt`; area with its SRAM macros):

| unit | instances | cells | of which | area µm² |
|---|---|---|---|---|
| `ilx_lpm_pipe` | VRF stage, 11 node stages, result stage | 403,156 | node stages 388,518; result stage 10,443; VRF stage 1,775 | 2,440,000 |
| `ilx_alloc` | 19 buddy pools, 2 deferred-free lists | 373,661 | pools 333,740; their map RAM wrappers 23,588; lists 15,104 | 84,800 |
| `ilx_acl_pipe` | 6 cut stages, bucket with 8 rule banks | 127,441 | bucket 77,190; cut stages 38,051 | 274,000 |
| `ilx_lpm_upd` | control, walk, node and result copy, scratch | 71,721 | control 20,596; walk 9,418 | 9,730 |
| `ilx_regs` | APB, queues, framer, ECC logs, counters | 35,888 | ECC logs 16,226; queues 6,951 | 6,440 |
| `ilx_commit` | slot arbiter, ACL staging, root flips | 34,523 | rule staging 23,965; stage queues 8,568 | 5,510 |
| result FIFO | 48 entries, register file | 1,819 | | 723 |
| `ilx_key` | intake, credits, epochs | 1,410 | | 222 |

Gain buffering put 227,887 buffers on 161,039 nets; hold repair found nothing to fix (31 minutes
of OpenROAD timing, beside other builds). The worst hold path is again the result stage's flop
into the result FIFO's register-file write data. On commit 7acc492 the worst
setup path at WC ran from the ACL command queue in ilx_regs through ilx_commit's command decode
and an ACL pool's request arbitration back into ilx_commit's next state. Earlier runs
and their worst paths: commit f2b72e7 missed setup by 239 ps (flush/reclaim walk state through
the allocator port into the walk's claim-word sum, which now starts from registered claim
responses); 4d72b8e met it at +717 ps; 4e1df5b missed it by 545 ps (walk request through the
allocator port into a pool's ready and back; the allocator ports now take requests into a
register). Units alone (`make synth SYNTH_TOP=<unit>`, commit 7acc492, default sizes) all meet
setup at WC, from +933 ps (a level-3 node stage, 32K words) to +1,357 ps (`ilx_lpm_vrf_stage`). On
commit 3a17fe1 the node stage alone at its defaults (level 0, 16K words, 35,745 cells, 64
macros) meets setup at WC by +937 ps and hold at BC by +31 ps (`make synth
SYNTH_TOP=ilx_lpm_node_stage`).

Layout (`make pnr`: the stock OpenROAD flow on ASAP7, `syn/config.mk` with the unit chosen by
`ILX_UNIT`, the reduced parameters of `syn/reduced.mk` where a unit has them, one SDC
`syn/constraints.sdc`: 400 MHz, 500 ps delays on every port, WC and BC corners). The whole
reduced block is far past 40,000 cells (648,657 after synthesis), so it goes unit by unit;
`ilx_acl_pipe`, `ilx_lpm_pipe`, `ilx_lpm_upd` and `ilx_alloc` go by their sub-units (the list is
`PNR_UNITS` in the Makefile). `ilx_commit` goes whole at its reduced sizes (RULES_PER_BUCKET 4,
CUT_DEPTH 512, RULE_ROWS 256 from `syn/reduced.mk`; ACL_STAGE_DEPTH 4 and ACL_TABLES 64 at their
defaults): 23,818 cells and 8 `fakeregfile_32x46` macros (`make synth SYNTH_TOP=ilx_commit
SYNTH_PARAMS="CUT_DEPTH=512 RULE_ROWS=256 RULES_PER_BUCKET=4"`), since its rule staging queues
share one register file; with them in flops it was 41,074 cells, 30,636 of them the four rule
queues. `ilx_regs` (35,930 cells and 11 macros at the reduced sizes, 56,098 before its ECC logs
and completion FIFO moved into register files; 4,130 port bits) goes by its sub-units: the ECC
logs, the framer, the APB registers, the counters and the completion merge, each at a
utilization whose die edge holds its pins; its own glue (the command and completion FIFOs, the
three command queues) is not laid out. `ilx_result_stage_fifo`
(`syn/`) is a layout harness that joins the result stage to the result FIFO, whose write data
the stage's flops drive directly. The route engine control runs at 18% core utilization so
that its 5,084 pins fit the die edge, the result stage and the harness at 30% so that the
166.6 µm result-bank macros fit the core. The ACL bucket's hold is repaired right after CTS with
a 60 ps margin (`syn/pnr_post_cts_hold.tcl`): its rule-bank macros take their clock from one
leaf buffer over a long wire, which global routing makes slower still, so the flow's own repair
after CTS left 989 write-data endpoints up to 67 ps short after global route, and its repair
there had not finished after more than an hour; with the margin, global route finds 87, fixed
by 103 buffers.

Runs that stand for this commit: `make pnr PNR_UNITS=<unit>` on commit 02e45e7 (`ilx_key`,
`ilx_alloc_dfl`), b512e5a, or 636868d (the `ilx_regs` sub-units), whose RTL and layout settings
for these units are this commit's (the RTL is unchanged since 13fd9b5; since 02e45e7
`syn/config.mk` changed only `ilx_regs`' utilization, the ACL bucket's hold margin and the
`ilx_regs` sub-units' utilizations), two or three units at a time on a machine shared with
other builds:

| unit (`make pnr PNR_UNITS=...`) | cells | setup WNS WC / BC | hold WNS WC / BC | router DRC | unrouted nets | run time |
|---|---|---|---|---|---|---|
| `ilx_key` | 2,115 | +1,221.3 / +1,372.9 ps | +85.4 / +38.1 ps | 0 | 0 | 10 min |
| `ilx_alloc_dfl` | 11,578 | +479.7 / +1,241.0 ps | +111.3 / +51.1 ps | 0 | 0 | 109 min |
| `ilx_lpm_upd_result_copy` | 2,334 | +1,073.2 / +1,553.6 ps | +97.3 / +42.5 ps | 0 | 0 | 43 min |
| `ilx_lpm_upd_node_copy` | 2,393 | +1,327.6 / +1,688.8 ps | +97.9 / +42.9 ps | 0 | 0 | 16 min |
| `ilx_lpm_vrf_stage` (64 VRFs, 1 macro) | 2,173 | +1,181.2 / +1,353.6 ps | +54.8 / +24.7 ps | 0 | 0 | 15 min |
| `ilx_result_stage_fifo` (harness: result stage, RESULT_DEPTH 2048, into the result FIFO; 5 macros) | 4,911 | +1,024.3 / +1,379.8 ps | +57.5 / +22.9 ps | 0 | 0 | 47 min |
| `ilx_acl_cut_stage` (level 0, CUT_DEPTH 512, 4 macros) | 7,098 | +1,189.2 / +1,379.2 ps | +70.9 / +32.5 ps | 0 | 0 | 36 min |
| `ilx_lpm_result_stage` (RESULT_DEPTH 2048, 3 macros) | 2,602 | +1,063.3 / +1,366.2 ps | +60.7 / +25.1 ps | 0 | 0 | 36 min |
| `ilx_alloc_pool` (pool 0: 1,024 words, scratch block) | 8,514 | +1,067.7 / +1,305.4 ps | +81.4 / +36.3 ps | 0 | 0 | 115 min |
| `ilx_lpm_node_stage` (level 0, BANK_DEPTH 1024, 4 macros) | 10,903 | +597.3 / +1,308.0 ps | +49.1 / +16.2 ps | 0 | 0 | 94 min |
| `ilx_regs_apb` (25%) | 2,855 | +1,251.4 / +1,387.1 ps | +84.5 / +37.7 ps | 0 | 0 | 18 min |
| `ilx_regs_framer` (25%) | 2,706 | +964.3 / +1,234.0 ps | +81.6 / +36.2 ps | 0 | 0 | 14 min |
| `ilx_regs_cpl_merge` (15%) | 478 | +1,081.6 / +1,285.5 ps | +110.7 / +50.3 ps | 0 | 0 | 7 min |
| `ilx_regs_counters` (30%) | 2,739 | +1,619.7 / +1,829.4 ps | +92.9 / +41.7 ps | 0 | 0 | 16 min |

The harness `ilx_result_stage_fifo` holds the path with the least hold margin before placement
(`make synth`: +0.5 ps at BC, the result stage's flop into the result FIFO's register-file write
data, against the macro's 50 ps hold time). After layout, with the propagated clock and the
flow's hold repair, every path of the harness meets hold at BC by at least +22.9 ps (its worst,
`res_c2` to `res_o` inside the stage, `6_ilx_worst_hold_BC.rpt`), so that path does too.

`ilx_alloc_dfl`'s flow lost its parent make during detailed routing (the router went on); the
flow's remaining stages ran from the routed database by the flow's own Makefile (its `finish`
goal), and `syn/pnr_check.sh` checked them as `make pnr` does.

Earlier runs: each row below is one run, alone, on the commit named. `ilx_pkg` has changed since every one of
them (RAM ids 49 to 51 of the rule staging and ECC log RAMs), so none of them stands for the
current commit; units without a row have no passing run on a recent commit (known issues).

| unit (`make pnr PNR_UNITS=...`) | commit | cells | setup WNS WC / BC | hold WNS WC / BC | router DRC | unrouted nets |
|---|---|---|---|---|---|---|
| `ilx_key` | earlier than acebb04 | 2,115 | +1,221 / +1,373 ps | +85 / +38 ps | 0 | 0 |
| `ilx_acl_cut_stage` (level 0, CUT_DEPTH 512, 4 macros) | earlier than acebb04 | 7,098 | +1,189 / +1,379 ps | +71 / +33 ps | 0 | 0 |
| `ilx_lpm_result_stage` (RESULT_DEPTH 2048, 3 macros) | acebb04 | 2,592 | +1,170 / +1,368 ps | +59 / +25 ps | 0 | 0 |
| `ilx_alloc_dfl` | f7c346f | 11,578 | +480 / +1,241 ps | +111 / +51 ps | 0 | 0 |
| `ilx_lpm_upd_node_copy` | f7c346f | 2,393 | +1,328 / +1,689 ps | +98 / +43 ps | 0 | 0 |
| `ilx_lpm_upd_result_copy` | f7c346f | 2,334 | +1,073 / +1,554 ps | +97 / +43 ps | 0 | 0 |

Runs on commit 13fd9b5 (whose ilx_top RTL is that of this commit), two at a time on a machine
shared with other builds that held its memory (load 15 to 27 on 8 cores): none reached the end of
detailed routing. Their figures after global route (estimated parasitics, from
`5_global_route.rpt`):

| unit | cells after synthesis | setup WNS WC | hold WNS WC / BC | how the run ended |
|---|---|---|---|---|
| `ilx_regs` (reduced, 20% utilization) | 34,742 | +773 ps | +107 / +33 ps | CTS hold repair fixed 20 endpoints with 32 buffers; detailed routing stopped in its first iteration (70%, 4,523 violations, 14.3 GB, 80 minutes) to free the machine |
| `ilx_lpm_upd_ctrl` (18% utilization) | 23,024 | +448 ps | +277 / +41 ps | pins placed at 18%; detailed routing killed by the kernel's out-of-memory killer at 10 GB (first iteration, 50%, 1,447 violations) |
| `ilx_commit` (reduced) | 22,928 | +445 ps | +181 / +38 ps | detailed routing stopped at its start to free memory |

A third run of `ilx_lpm_upd_ctrl` (18%, commit 02e45e7) met setup and hold after global route
again; its detailed routing ended iteration 0 with 7,103 violations after 82 minutes (11.1 GB),
and was stopped at 40% of iteration 1 (5,577 violations, 11.7 GB) for time: on
the shared machine the router got about one core of its four.

Second runs of `ilx_commit` (30%) and `ilx_regs` whole (35%) on commit 2135b10 (this RTL and
these settings, but for `ilx_regs` going by sub-units since), two at a time beside other builds
(load 16 to 30 on 8 cores), from `5_global_route.rpt` and the router's log:

| unit | cells after synthesis | setup WNS WC | hold WNS WC / BC | how the run ended |
|---|---|---|---|---|
| `ilx_commit` (reduced, 30%) | 22,928 | +445.4 ps | +181.5 / +38.4 ps | no hold violation at CTS or global route; detailed routing ended iteration 0 with 6,813 violations after 90 minutes (9.8 GB peak) and was stopped at 40% of iteration 1 (5,316 violations), 144 minutes in, for time |
| `ilx_regs` (reduced, 35%) | 34,742 | +698.3 ps | +177.3 / +28.7 ps | CTS hold repair fixed 9 endpoints with 16 buffers; detailed routing stopped at 30% of iteration 0 (2,498 violations, 10.5 GB and growing) to keep the machine's memory for the other router |

Gate level (`make gls`, commit 85519e1, whose ilx_top RTL is that of this commit; 97 minutes
wall on one core of a machine shared with layout runs, about 6 GB while Icarus compiles the
netlist): the reduced netlist (621,412 cells, 110 macros) in Icarus with zero-delay cell models
and the SRAM macro models without bit flips; both checks pass. Its synthesis and OpenROAD timing
(the first step of `make gls`, 69 minutes) give, for the reduced netlist before placement: setup
WC +683.2 ps and hold BC +0.5 ps after buffering and hold repair (`build/gls/synth/report.txt`;
the same result-FIFO write-data path as at full size, shown after layout above). The smoke test
took 16 minutes to compile and run, the X check 11.

- `dv/gls/ilx_gls_smoke_tb.sv`, driving only the top's ports: reset and init; nine ROUTE_INSERTs
  (VRF 1: IPv4 /8, /24, /32 nested, IPv6 /32 and /64 nested; VRF 2: IPv4 /16 and the IPv4
  default, IPv6 /48; one REPLACED), each completion checked whole (status, tag, epoch 1 to 9);
  14 lookups with stated results (every prefix, the VRF default, a miss with and without a
  default, an empty VRF, bad_vrf); a ROUTE_DELETE (OK) and its repeat (NOT_FOUND), then 5
  lookups under result backpressure; EPOCH, STATUS and the key, result and completion counters
  read back. Passes in 720 cycles. The RTL run
  (`make gls_rtl`, Verilator, random initial state) gives the same cycle counts: init done 131
  cycles after reset release, first result 40 cycles after its key.
- `dv/gls/ilx_gls_xcheck_tb.sv`: started from X with reset asserted and released, every control
  output stays known (key_ready, result_valid, cmd_tready, cpl_tvalid, pready, pslverr, irq)
  over 341 cycles, and STATUS reads 0x9 with no unknown bit.

## Known issues

A line and a reason each. A failing top-level test is listed in `dv/known_failures.txt`, so it
reports without failing `make test`.

- **make pnr misses four units**: 14 of the 18 units of `PNR_UNITS` pass on the release's RTL
  (layout table); `ilx_lpm_upd_ctrl`, `ilx_acl_bucket`, `ilx_commit` and `ilx_regs_ecc_log` have
  no passing run after two or more attempts each, and are listed with their best figures.
  - `ilx_regs_ecc_log` (18,459 cells after layout, 2 macros, 25%), two runs (636868d; d5b1ea9
    with a 25 ps hold margin after CTS), each routed with no DRC violation, no unrouted net and
    setup met (+654.0 / +1,635.6 ps), and each missed hold at BC by 4.9 ps (TNS −19.5 ps):
    an ECC log's write pointer flop through one inverter into its register file's `waddr_in`,
    whose clock arrives 21.6 ps later, against the macro's 50 ps hold time
    (`6_ilx_worst_hold_BC.rpt`). The margin changed nothing (after CTS no endpoint was within
    it; routing made the macro's clock later), so the config no longer sets it. Next: hold
    repair after global route with a margin, or the write address from a flop beside the macro.
  - `ilx_lpm_upd_ctrl` (22,355 to 23,024 cells), three runs: the first stopped at pin placement
    at 30% (5,084 pins for 4,084 places), the second was killed by the out-of-memory killer in
    detailed routing, the third met setup and hold after global route and was stopped in the
    router's second iteration (7,103 violations after the first) for time. Best figures, after
    global route: setup +448 ps WC, hold +277 / +41 ps.
  - `ilx_acl_bucket`, three runs on this RTL (b512e5a, bba2a06, d5b1ea9). The first left 989 write-data
    endpoints up to 67 ps short of hold at BC after global route and was stopped after 76
    minutes of the flow's repair there. The second, with the 60 ps hold margin after CTS,
    reached detailed routing with setup +636.9 ps WC and one endpoint 5.8 ps short of hold at
    BC after global route (`5_global_route.rpt`), and was stopped at 30% of the router's first
    iteration (3,558 violations, 14.4 GB) for time and memory. A third (d5b1ea9) with a 75 ps
    margin stopped in CTS: its hold repair reached the resizer's buffer limit (7,439 hold
    buffers, `RSZ-0060`), so the margin is back at 60 ps. Next: clock the rule-bank macros
    from buffers beside them (CTS sink clustering), so that their clock is not late.
  - `ilx_commit` (22,928 cells), two runs (13fd9b5 at the default utilization, 2135b10 at 30%):
    both met setup and hold after global route; the first was stopped at the start of detailed
    routing for memory, the second after 144 minutes of it, at 40% of iteration 1 (6,813
    violations after iteration 0, 5,316 then, 9.8 GB), for time. Best figures, after global
    route: setup +445.4 ps WC, hold +181.5 / +38.4 ps.
  - `ilx_regs` whole (34,742 cells, 4,130 port bits) had two runs that met setup and hold after
    global route and did not finish routing (20% and 35% utilization, the router at 14.3 and
    10.5 GB); it now goes by its sub-units, which leaves its FIFOs and command queues out of
    layout.
  - Going by sub-units leaves each parent's own glue logic out of layout, and one instance
    (level 0, pool 0) stands for its copies. The detailed router needs 9 to 14 GB for units of
    11,000 to 35,000 cells at these low utilizations (its memory grows with the die), and about
    1 to 2 hours of three or four cores for the larger ones, so two run at a time at most.
- **Completion FIFO write data may miss hold in layout** (`ilx_regs`' own glue, not laid out): like the ACL
  bucket's rule writes before they were registered, it passes only the completion merge and the
  ECC encoder between a flop and the register-file macros.
- **A staged rule that reads back uncorrectable is written as no rule** and its ACL_WRITE_RULE
  completes ECC_ERROR; a host that flips the table without rewriting that row puts the table in
  service without that rule. The status and the `HEAD0` damaged bit of an unreadable ECC log
  record are interface additions that no plan review has worked through.
- **`rtl/ilx_lpm_upd_ctrl.sv` has 628 lines of logic**, past the split at about 600.
- **The harness `syn/ilx_result_stage_fifo.sv` repeats ilx_top's 12-line result merge**; a change
  there must be made in both.
- **The exact-match companion block (`ilx_em_top`) has no RTL here yet**: the repository holds
  its interface and microarchitecture (`doc/em_interface.rst`, `doc/em_microarchitecture.rst`,
  plan review rows X1 to X8), its type package `rtl/em/ilx_em_pkg.sv` (no module of the block),
  its register header, and its reference model, testbench and tests (`dv/em/`, the hash unit
  test `dv/unit/em_hash/`, the joint test with ilx_top `dv/em/joint/`). The tests build only
  with the block's RTL, so `make test` leaves them out (`dv/test.mk`) and none has run in this
  repository. Known faults in the tests themselves: `em_ecc_fifos` goes on when the command it
  damages was held outside the command FIFO's RAM (it should stop), and `em_table_full`
  requires a cover point that its 40 extra inserts need not reach; `em_ecc_midpath`'s expected
  outcome (ECC_ERROR with nothing written for a re-read made uncorrectable after its first
  read) is unconfirmed. The joint test needs `slot_phase_o` on ilx_top, which it does not have
  yet. The interface also leaves open: which way and row an ECC_ERROR names when several
  candidates are uncorrectable, the fields a row command returns for an empty row, whether a
  drain's count includes the entry it was moving when an ECC stop came, and the ENTRIES counts
  after clearing an uncorrectable row.
- **Gate-level test is a directed smoke test** (`make gls`): the suite's class testbench
  (`route_smoke` with its reference model and random traffic) did not fit on the netlist: its
  Verilator build with the ASAP7 cell models needed over 7 GB and had not finished Verilating
  after 21 minutes. The netlist runs the port-level `dv/gls/ilx_gls_smoke_tb.sv` in Icarus
  instead, zero delay (timing is left to STA) and without bit-flip models.
- **Full-size timing is pre-placement only** (`make synth`): hierarchical mapping (no
  optimization across unit boundaries), ideal clock, no wires, gain buffering and hold repair by
  OpenROAD without placement. The as-mapped netlist misses setup by 4.7 ns on unbuffered
  high-fanout nets; the figures after buffering are in the table above.
- **Full-size run is long** (`make -C dv perf`, commit 2135b10, whose RTL and testbench are this
  commit's but for the allocator pool checker's and SRAM models' out-of-line helpers): its -O2
  build took 33 minutes and `route_perf` 175 minutes wall (8,170 CPU s; 14.6 M cycles) on a
  machine loaded by layout and other builds. `fit_full`, a second full-size load (FREE_WORDS
  checked after every 10,000 routes; not in `PERF_TESTS`), run twice from that build's binary,
  has no result: the first run was stopped at the end of a session, the second by a 4-hour
  time-out (3 hours of CPU) during its load, which prints nothing until it ends. `route_perf` checked all 1,548,479 keys
  against the reference model; its bank fills equal the layout model's figures below.
- **Parameter range at the top level**: the corners run on reduced builds
  (`dv/tests/param_suite.mk`): VRF_COUNT 64 with 1K-word node banks (`small`), VRF_COUNT 4096
  (`vrf4k`, 1K-word node banks) and 16K-word node banks (`node16k`, 64 VRFs), the last two with
  reduced ACL memories; 4 and 8 rules per bucket. A node bank is filled to OUT_OF_MEMORY only at
  1K words; at 16K one is filled past half. The full-size build runs only in `make -C dv perf`.
- **ACL cut levels take three cycles**, not the two of the architecture; the ACL result still
  meets the route result at the merge with cycles to spare.
- **Flush and reclaim walks are sequential**: one VRF entry or node read per update slot, so a
  large table takes millions of cycles at one slot in 64; a second flush waits for the walk, and
  route commands wait behind a ROUTE_RECLAIM.
- **ROUTE_RECLAIM data** counts the arrays it marked; an array left in a retired scratch block is
  live but not counted.
- **Scratch block after a double-bit error**: if a scratch word goes bad before its move-out, the
  delete completes and that bank's scratch is retired until its array is superseded or flushed; a
  delete in that bank that then finds the bank full completes OUT_OF_MEMORY.
- **FREE_WORDS after a map error** drops the superblock's free words by a recount scan of the
  pool's map words (up to the pool's superblock count + 7 cycles, 1,543 in the full result bank);
  for those cycles the register still shows the old count, though the answer of the operation
  that found the error waits for the scan.
- **route_scratch_reuse** also passes on the RTL from before the scratch review (the design already
  held scratch busy); the rule is shown by the route engine unit test and the `upd_scratch` proof.
- **Bounded proofs**: free-word conservation is proved to 24 cycles from reset, and to 18 with
  claims, map errors and rebuilds; the ACL pool repair (claims only under an open repair, repair
  counts, conservation) to 20 cycles, which is short of a whole error-open-claim-end sequence
  (the cover task reaches one); deferred-free release progress to 28. The other proofs are
  unbounded (k-induction). The allocator proofs use two superblocks. A claim into a superblock
  left out of the repair (`a_acl_claim_ecc`) lies past the 20-cycle bound; the cover task
  reaches it at step 34, and the allocator unit test and `ecc_acl_claim_again` show it.
- **Exact-match engine proofs** (`em_upd.insert`, `em_upd.drain`, `em_upd.stalls`; 3 ways x 4
  rows) start from any table with each entry at a candidate row, after the 55-cycle init: 30
  cycles of one insert or delete, which is short of an insert that moves an entry (none by
  cycle 88); a drain's first move (copy at cycle 75, its source cleared at 77); 12 cycles of
  two commands under update-slot and completion stalls. Longer paths, whole drains and command
  sequences rest on the block tests, where the same checker (`ilx_em_set_chk`) runs.
- **Rule rows past RULE_ROWS** complete BAD_COMMAND only in the commit unit test: every
  top-level build has 1,024 rows, which the 10-bit row field cannot pass.
- **Scratch move-out cover points can under-count**: the cover collector takes every REPLACED
  completion as a visible change, so one that repeats a next hop (no visible write) can claim
  the epoch of a delete's move-out and hide it. Such a point can read unhit when it was hit,
  never the reverse.
- **Mutants m05 and m30 waived** by argument, not proved with eqy or mcy (`dv/mutants/mutants.tsv`
  gives each reason): m05 (a scratch-busy reset value) is equivalent only in the whole block,
  where the in-flight counts are zero out of reset, so a proof on the unit's own ports cannot
  hold; m30 (a probe slot's epoch) writes a field that nothing reads.
- **Branch coverage per instance** (printed, not gated) is 84.7%, below 90%: allocator pools of the ACL
  banks see CLAIM and repairs only in the allocator unit test, and builds that run one test add
  instances that are mostly unexercised. The gated figure merges points over instances and builds.
- **Unit tests without random initial state**: `dv/unit/lpm_upd` is built without
  `--x-initial unique` and `--x-assign unique` and runs without `+verilator+rand+reset+2`;
  `dv/unit/secded` is built without the two X options (Verilator's defaults). Both are kept
  as they were.
