# Ilex-LPM

Lookup IP for a provider-edge routing ASIC, in SystemVerilog, one clock at 400 MHz, two blocks:

- `ilx_top`: longest-prefix match over 4,096 VRFs of IPv4 and IPv6 routes (to /64) and a
  2,048-rule five-tuple ACL, one key per clock; route inserts, deletes and ACL replacements
  applied hitlessly under full-rate lookups. Release 1.0.
- `ilx_em_top`: exact match of IPv4 and IPv6 host routes and MPLS labels in a 5-way cuckoo
  table, one key per clock; inserts, deletes, flushes and a hitless rehash under full-rate
  lookups. RTL and tests in place; not yet released.

```
              key stream: each IP key to both blocks, a label key to ilx_em_top only
                     ┌───────────────────────────┴──────────────────────────┐
                     ▼ key 320 b                                            ▼ key 158 b
┌─────────────────────────────────────────┐            ┌─────────────────────────────────────────┐
│ ilx_top                                 │            │ ilx_em_top                              │
│ ilx_key       intake, credits, epochs   │slot_phase_o│ ilx_em_pipe  intake, credits, 5 way     │
│ ilx_lpm_pipe  VRF, node 0..10, result   ├───────────►│              banks, ECC, compare,       │
│ ilx_acl_pipe  cut 0..5, bucket, 8 cmp,  │slot_phase_i│              flush filter, select       │
│               priority                  │            │ ilx_em_hash  H3 matrices, seed expander │
│ merge ─► result FIFO 48 ─► result       │            │ ilx_em_upd   probe, BFS search, moves,  │
│ ilx_lpm_upd   insert, delete, collapse  │            │              drain, flush, row clear    │
│ ilx_alloc     buddy pools, free lists   │            │ result FIFO 10 ─► result                │
│ ilx_commit    slots, epoch, ACL staging │            │ ilx_em_regs  APB map, framer, FIFOs,    │
│ ilx_regs      APB map, framer, queues,  │            │              ECC logs, counters         │
│               ECC logs, counters        │            │                                         │
│ host: cmd, cpl AXI4-S 256; APB4; irq    │            │ host: cmd, cpl AXI4-S 256; APB4; irq    │
└────────────────────┬────────────────────┘            └────────────────────┬────────────────────┘
                     │                                                      │
┌────────────────────┴───────────── rtl/common, in both blocks ─────────────┴────────────────────┐
│ ilx_ram_sp_ecc, ilx_ram_1r1w, ilx_fifo, SECDED encoder, syndrome and correction,               │
│ ilx_rst_sync, ECC event register and ECC log, command intake and framer, APB core, counters,   │
│ queues, round-robin arbiter, ilx_slot_gen                                                      │
└────────────────────────────────────────────────────────────────────────────────────────────────┘
```

With CONTROL.PHASE_EXT set and `slot_phase_i` joined to `slot_phase_o`, `ilx_em_top` takes
its update slot in the cycle that `ilx_top` reserves, so a key offered to both blocks loses one
cycle in SLOT_RATIO, not two.

## Features

`ilx_top`

- Stride-6 tree bitmap, one SRAM bank per level: VRF table, 11 node stages of three cycles,
  result read; IPv4 keys ride levels 6–10 without reads, so both families have one fixed latency.
- Node bank depths follow the prefix-length mix (16K, 12K, 12K, 32K, 24K, 16K, 12K, 24K, 8K,
  8K, 8K words at the default NODE_DEPTH of 16K).
- ACL decision tree compiled by the control plane: six cut levels of up to 6 bits across two
  fields, buckets of 4 or 8 rules read in one cycle, parallel prefix, range and masked
  comparators, priority select.
- Hitless update through one visible word write: copy-on-write arrays, one visible write at a
  time, deferred-free lists released when no older key is in flight; deletes never fail for
  memory (a scratch block per bank).
- Hardware route engine: insert, replace, delete with collapse to the VRF root, flush, and
  ROUTE_RECLAIM, which rebuilds the allocator maps from the live tries under full-rate lookups.
- Buddy allocator per bank (orders 0–6), best fit, exact-block free check, free-word counters;
  an unreadable map word takes its superblock out of use.
- SECDED on every RAM; corrected and uncorrectable errors counted and kept in two 16-record
  logs with a filter each.
- Update slots: every idle cycle plus one reserved cycle in SLOT_RATIO (16–256, default 64).
- Streams of packed structs; commands and completions on 256-bit AXI4-Stream; APB4 registers;
  C header `sw/ilx_regs.h`.

`ilx_em_top`

- 5 ways of EM_ROWS rows (1K–16K, default 16K) of one 175-bit entry plus SECDED; one format for
  IPv4 hosts, IPv6 hosts (/128) and MPLS labels, with a 20-bit next hop and 12 bits of data.
- H3 row hash per way, matrices in flops expanded from a 64-bit seed; all five candidate rows
  read in one cycle; fixed latency of 7 cycles with the output ready.
- Inserts search the displacement graph breadth-first over at most EM_SEARCH rows (default
  128) and execute the path from its empty end, so no lookup misses a key while it moves.
- EM_REHASH drains one way into the other four and loads a new seed with no lookup wrong or
  missing; EM_FLUSH of a (kind, table) is one visible change, rows cleared behind a filter.
- Every change advances a 32-bit epoch; each result carries the low 8 bits of the epoch it
  answers for. Moves and rehash change neither the set nor the epoch.
- An uncorrectable word is never taken as empty and is overwritten only by EM_CLEAR_ROW, which
  with EM_READ_ROW returns what the row held, for the host's repair.
- Shares with `ilx_top` the command framing, APB rules, ECC logs and slot generator; C header
  `sw/ilx_em_regs.h`.

Specifications: Ilex-LPM interface, Ilex-LPM microarchitecture, Exact-match block interface
(with the hash vectors), Exact-match block microarchitecture (with its test plan), Plan review,
Synthetic route table, Ilex-LPM code coverage, Ilex-LPM results (all in `doc/`).

## Layout

| path | content |
|---|---|
| `rtl/` | `ilx_top`'s units; file lists `rtl/ilx.f` (`ilx_top`) and `rtl/ilx_em.f` (`ilx_em_top`) |
| `rtl/common/` | what both blocks use: packages, RAM and FIFO wrappers, SECDED, reset synchronizer, ECC event register and log, command intake and framer, APB core, counters, queues, slot generator |
| `rtl/em/` | `ilx_em_top`'s units and its type package |
| `rtl/checkers/` | bound assertion modules of both blocks (`ifndef SYNTHESIS`) |
| `dv/tb/`, `dv/tests/` | `ilx_top` testbench: agents, reference model, scoreboard, tests |
| `dv/em/` | `ilx_em_top` testbench, reference model and tests; `dv/em/joint/`: both blocks on one key stream |
| `dv/unit/` | unit testbenches of the hardest units, among them `em_hash`, `em_upd` and `slot_gen` |
| `dv/models/` | SRAM macro models with bit-flip control |
| `dv/mutants/` | the table of one-line RTL faults, the script that drew their lines, the runner |
| `dv/coverage/`, `dv/gls/` | coverage script with exclusions; Icarus testbenches of the netlist |
| `syn/` | synthesis and timing scripts, SDC, reduced sizes, the one ORFS config of `make pnr`, its layout harnesses |
| `formal/` | SymbiYosys proofs of the allocator, the pending ACL free slots, the deferred-free release, the scratch release and the exact-match update engine's set invariants and path order, with witnesses of a move and a drain |
| `sw/` | register headers `ilx_regs.h`, `ilx_em_regs.h` |
| `doc/` | the specifications above, in reStructuredText |

## Build and test

Needs Verilator 5, slang, Yosys with read_slang, SymbiYosys with the yices and bitwuzla
solvers, OpenROAD and the ASAP7 platform of OpenROAD-flow-scripts
(`/opt/orfs/flow/platforms/asap7`), Icarus Verilog for `make gls`, and GNU time and ccache for
`.ci/run`.

```
make -j$(nproc) lint elab test   # CI: .ci/run adds formal and mutants to it, then coverage
make -j$(nproc) formal           # allocator, reclamation, scratch and exact-match engine proofs
make coverage                    # each block's lines, branches (fails under 90%), cover points: make test's data
make -j$(nproc) mutants          # one-line RTL faults, each on a copy, behind its unmutated test
make synth                       # full-size synthesis and OpenROAD timing at WC and BC
make pnr                         # stock OpenROAD flow, unit by unit, reduced sizes (not in CI)
make gls                         # both blocks' reduced netlists in Icarus: smoke test, X check (not in CI)
make gls_rtl                     # the same smoke tests on the RTL
make -C dv perf                  # ilx_top at full size: route_perf, fit_full, param_regs_full (long; not in CI)
make -C dv/em run                # ilx_em_top block tests, "N passed, M failed"
make -C dv/em perf               # ilx_em_top at 16K rows: em_perf, em_load_targets, em_params_16k, em_params_rows16k (long)
make -C dv/em/joint run          # both blocks on one key stream
make -C dv/unit/em_upd run       # ilx_em_upd unit test
```

`make test` runs the unit testbenches and both blocks' top-level suites (`dv/`, `dv/em/`) with
assertions on, random initial state (two exceptions, known issues) and fixed seeds, as one job
list for `make -jN` (`dv/test.mk`): builds first, then runs, longest first by
`dv/run_times.txt`; with `formal` or `mutants` among the goals the proofs and mutants join the
same list. Each run writes its coverage data beside its log for `make coverage` (line points for
`rtl/` only: `dv/unit/coverage_off.vlt`, `dv/tb/coverage_off.vlt`, `dv/em/coverage_off.vlt`). A
failing top-level test is listed in `dv/known_failures.txt`, so it reports without failing `make
test`. Verilator's C++ goes through ccache where it is installed, so a mutant's copy recompiles
only what its change touches. Build settings and CI times are in Ilex-LPM results (CI time).

## Measured results

Every figure with its make target; the runs, commits and long tables (per-unit synthesis and
layout, gate level, CI time) are in Ilex-LPM results. Targets are the requirements' and the
Exact-match table architecture's, but for the bank fill (≤ 85%), which is the plan's (Plan
review, R13); a test fails when a figure with a target misses it. Release 1.0 of
`ilx_top` is commit ac27da8 (`VERSION` and the VERSION register read 1.0); main has the
mends of the faults found at its ports since (Plan review, Faults found at the ports of release
1.0). `make pnr` takes both blocks unit by unit at the reduced sizes of `syn/reduced.mk`:
`ilx_top` at 64 VRFs, NODE_DEPTH 1K, RESULT_DEPTH 2K, CUT_DEPTH 512, RULE_ROWS 256, 4 rules per
bucket; `ilx_em_top` at EM_ROWS 1K, EM_SEARCH 64, with `ilx_em_hash` at 64 rows.

`ilx_top` (reduced `make test` build: 64 VRFs, NODE_DEPTH 1K; saturating lookups; commit in the
last column where the run is on record; release 1.0 is ac27da8):

| figure | measured | target | make target: run |
|---|---|---|---|
| keys accepted per 64 cycles, SLOT_RATIO 64: route churn, ACL commits, ROUTE_RECLAIM | 63 | ≥ 63 | `make test`: `route_churn`, `acl_replace`, `acl_commit_churn`, `route_reclaim_root` |
| latency accept → result, IPv4 / IPv6, output ready | 40 / 40 | ≤ 48 | `make test`: `route_latency` |
| route command time, churn mix: mean / worst | 126 / 331 cycles | ≤ 4,000 / ≤ 40,000 | `make test` (0535f59): `route_churn` |
| full size: synthetic table loaded, routes / OUT_OF_MEMORY | 150,000 / 0 | 150,000 / 0 | `make -C dv perf` (2135b10): `route_perf` |
| full size: route command time on the loaded table, mean / worst | 261 / 2,313 cycles | ≤ 4,000 / ≤ 40,000 | `make -C dv perf` (2135b10): `route_perf` |
| full size: fullest node bank / result bank after the load | 76.4% / 76.9% | ≤ 85% | `make -C dv perf` (2135b10): `route_perf` |
| unit and top-level runs passing, both blocks | 181 | all | `make test` (e067665) |
| RTL lines / branches; test-plan cover points | 99.4% / 99.1%; 107 of 107 | ≥ 90%; all | `make coverage` (e067665) |
| one-line RTL faults killed | 28 of 30, 2 waived | at most 2 waived | `make mutants` (e067665) |
| proofs (allocator, its pending ACL frees, deferred-free lists, route scratch) | 14 of 14 | all | `make formal` (e067665) |
| full-size setup WC / BC, hold WC / BC, before placement | +822.4 / +1,459.8 ps, +30.5 / +0.5 ps | ≥ 0 | `make synth` (ae85f2a) |
| units routed clean with setup and hold met at every port, reduced sizes | 19 of 19 | 19 | `make pnr` (d28c3dd to 213ec4d) |
| reduced netlist: smoke test, X check | pass, pass | pass | `make gls` (a9084a9) |
| `.ci/run` (both blocks): eight cores / held to two | 14 / 56 minutes | ≤ 30 / ≤ 100 | `.ci/run` (e067665 / c9cf3b3) |

`ilx_em_top` (reduced build: EM_ROWS 1K, SLOT_RATIO 64; commit in the last column where the run
is on record):

| figure | measured | target | make target: run |
|---|---|---|---|
| keys accepted per 64 cycles during inserts, deletes, flushes, rehash | 63 | ≥ 63 | `make -C dv/em run` (3940c18): `em_intake`, `em_flush_lookups` |
| latency, output ready, every kind; after output stalls | 7; at most 9 | ≤ 12 | `make -C dv/em run` (3940c18): `em_latency`, every run |
| synthetic table to 67.5% of the rows: TABLE_FULL | 0 | 0 | `make -C dv/em run` (3940c18): `em_load_targets_1k` |
| insert time at 67.5%: mean / worst | 127.13 / 448 cycles | ≤ 500 / ≤ 4,000 | `make -C dv/em run` (3940c18): `em_load_targets_1k` |
| fill at the first TABLE_FULL, random keys | 93.93%, 94.32% | reported (aim ≥ 95%) | `make -C dv/em run` (3940c18): `em_load_targets_1k`, `em_table_full` |
| EM_REHASH of each way in turn at 67.5%: status, time | all OK; 74,327–83,099 cycles | all OK; time reported | `make -C dv/em run` (3940c18): `em_rehash_each_way` |
| block runs passing at 1K rows | 34 of 34 | all | `make test` (e067665) |
| update-engine proofs (bounded, Ilex-LPM results, Exact-match proofs); witnesses of a move and a drain | 3 of 3 pass; 2 of 2 reached (cycles 41, 40) | all | `make formal` (e067665) |
| line / branch coverage of `rtl/ilx_em.f`; test-plan cover points | 99.2% / 97.2%; 107 of 111 (4 known misses, known issues) | ≥ 90%; all | `make coverage` (e067665) |
| units routed clean with setup and hold met at every port, reduced sizes | 4 of 5 (`ilx_em_pipe` not) | 5 | `make pnr` (c9cf3b3) |
| one-line RTL faults m31–m40 killed | 10 of 10, none waived | all (the table's two waivers are used) | `make mutants` (e067665) |
| full size (EM_ROWS 16K): cells, macros; setup WC / BC, hold WC / BC, before placement | 225,358, 214; +824.3 / +1,462.0 ps, +30.5 / +0.2 ps | ≥ 0 | `make synth` (8b5d3c3) |
| reduced netlist (EM_ROWS 1K, EM_SEARCH 64): smoke test, X check | pass, pass | pass | `make gls` (b26fada) |

`ilx_em_top` full size (build `rows16k`: EM_ROWS 16K, EM_SEARCH 128, SLOT_RATIO 64; saturating
keys, output ready; `make -C dv/em perf` on commit 3236c90, the same figures as on e82829c):

| figure | measured | target | make target: run |
|---|---|---|---|
| fixed-seed synthetic table, 32K IPv4 + 12K IPv6 hosts + 10K labels (67.5% of the rows): TABLE_FULL | 0 (load 7,170,946 cycles, 8 commands queued) | 0 | `make -C dv/em perf`: `em_perf` |
| random keys in the same ratio to 67.5%, one at a time: TABLE_FULL | 0 | 0 | `make -C dv/em perf`: `em_load_targets`, `em_params_16k` |
| insert time at 67.5%: mean / worst | 147.15 / 448 cycles (1,000 inserts, each followed by a delete); 127.57 / 448 (the random-key load) | ≤ 500 / ≤ 4,000 | `make -C dv/em perf`: `em_perf`; `em_load_targets` |
| EM_REHASH of every way in turn at 67.5%: all OK, every key of the table looked up during each drain | all five OK, 0 keys not looked up | all OK, 0 | `make -C dv/em perf`: `em_perf` |
| EM_REHASH time of one way at 67.5% | 4,372,778–4,807,869 cycles (ways 0 to 4, saturating keys; 14,597–15,642 moved); 489,320 cycles with 40% key gaps (way 0, 12,004 moved) | reported | `make -C dv/em perf`: `em_perf`; `em_params_16k` |
| fill at the first TABLE_FULL, random keys | 92.79% (after the synthetic table and the rehashes); 91.31% (after the random-key load) | reported (aim ≥ 95%) | `make -C dv/em perf`: `em_perf`; `em_load_targets`, `em_params_16k` |
| keys accepted per 64 cycles during the load, inserts, deletes and rehashes | 63 | ≥ 63 | `make -C dv/em perf`: `em_perf` |
| latency with the output ready, every kind | 7 | ≤ 12 | `make -C dv/em perf`: every run |
| runs passing | 4 of 4 | all | `make -C dv/em perf` (3236c90) |

Both blocks (`make -C dv/em/joint run` on commit d922704: `ilx_top` at the reduced `make test`
build, `ilx_em_top` at 1K rows; one key stream, both updating, saturating keys, outputs ready):

| figure | measured | target | make target: run |
|---|---|---|---|
| keys taken by each block per 64 cycles (min over windows), slot phase joined (PHASE_EXT 1) | 63 | ≥ 63 | `make -C dv/em/joint run`: `em_joint_ilx_top` |
| the same with the exact-match block on its own counter (PHASE_EXT 0) | 62 | reported (62 expected) | `make -C dv/em/joint run`: `em_joint_own_phase` |

## Known issues

A line and a reason each.

`ilx_top`

- **Sixteen of the 19 passing layout runs predate `make pnr`'s counts of ports without delays
  and endpoints with no check** (Ilex-LPM results, Layout): they were not rerun; the three
  run since (`ilx_commit`, `ilx_lpm_upd_ctrl`, `ilx_acl_bucket`) count 0 of each.
- **Hold is met by less than 1 ps at BC in `ilx_lpm_node_stage`** (+0.9 ps, its bank's write
  data from an input port into a macro), with the flow's hold repairs keeping 20 ps in hand;
  without that margin the same path missed by 9.6 ps after detailed routing.
- **The SDC has no clock uncertainty or derate**: setup and hold are signed off at zero slack,
  with nothing for jitter or on-chip variation; after layout the least hold margin at BC is
  +0.9 ps in `ilx_lpm_node_stage`, +2.7 ps in `ilx_commit` and +4.4 ps in
  `ilx_lpm_result_stage`.
- **Port setup budgets are not complementary between units**: each unit's outputs are checked
  to 2,000 ps after the clock and its inputs take 500 ps, so a path from one unit into another
  is checked after layout by no run; `make synth` of the whole block, before placement and with
  no wires, meets setup with +822.4 ps at WC.
- **The early input delay, 35 ps, is above the least clock-to-Q of a DFFHQNx1 at BC** (33.7 ps
  at 10 ps of clock slew, 32.2 ps at the table's least): port hold is checked up to 2.8 ps
  short of the worst case.
- **Port hold is checked against the unit's own clock**: the SDC counts port delays from the
  clock at the first register of the unit's netlist (a flop, or an SRAM macro's clock pin),
  taking the neighbouring units' flops as clocked by the same balanced tree; the skew between
  units of the assembled block is not checked, since the block is never laid out whole.
- **`slot_phase_o` can go metastable at a reset**: its flop takes the synchronized reset as a
  synchronous clear, and that reset asserts asynchronously; a reset that lands in the setup or
  hold window of the clock edge before a pulse leaves the flop one clock period to resolve
  before `ilx_em_top` samples it (no synchronizer on the assertion edge). Likewise a release
  of `rst_ni` within the synchronizer's setup window puts the first pulse one edge later than
  the interface's count.
- **NODE_DEPTH scales the node banks past 1K to 16K words**: each level's bank is a fixed number
  of quarters of NODE_DEPTH, from 512 words (banks 8 to 10 at NODE_DEPTH 1K) to 32K (bank 3 at
  16K); the requirements' node bank depth range of 1K to 16K is here NODE_DEPTH's (Plan review,
  D2, D4).
- **Per-level shares run out on some legal tables far below the sized route count** (a later
  review, by reasoning; not run): at 4,096 VRFs, IPv4 routes under two /6s and one IPv6 route
  past /12 in every VRF need 12,288 words of banks 1 and 2 (12,224 free each); IPv6 /61 to /64
  routes in more than 8,128 distinct /60s overflow bank 10; bank 0 holds only roots, so at most
  8,288 of its 16,384 words are ever used.
- **A miscorrected node word can point past a bank's last row** (Ilex-LPM microarchitecture,
  Node bank depths): three or more flipped bits can make SECDED give a wrong pointer, and in the 12K
  and 24K banks one past the last tile reads an unspecified word (X in simulation).
- **Parts of the block are not laid out**: each parent's own glue (among it `ilx_alloc`'s
  pending ACL-free slots), `ilx_regs`' command FIFO and command queues, and all but one
  instance of a repeated unit, since the block goes by sub-units and `ilx_regs` whole outgrew
  the router's memory.
- **A staged rule that reads back uncorrectable is written as no rule** (ACL_WRITE_RULE
  completes ECC_ERROR): a host that flips the table without rewriting that row serves it
  without that rule.
- **The ECC log's damaged-record status and `HEAD0` damaged bit** are interface additions that
  no plan review has worked through.
- **The layout harnesses repeat what they stand in for**: `syn/ilx_result_stage_fifo.sv`
  repeats `ilx_top`'s 12-line result merge and `syn/ilx_regs_cpl_fifo.sv` two of `ilx_regs`'
  constants (three completion sources, depth 16), so a change there is made in both.
- **The gate-level test is a directed smoke test**: the class testbench on the ASAP7 cell
  models needed over 7 GB and had not finished Verilating after 21 minutes.
- **Full-size timing is before placement only** (`make synth`): hierarchical mapping, ideal
  clock, no wires; as mapped, unbuffered high-fanout nets miss setup by 103.8 ns at WC
  (ae85f2a).
- **`make -C dv perf` has not passed whole**: `route_perf` passes (2135b10, on the release's
  RTL, not rerun since); `fit_full` has no result, as the second full-size load prints nothing
  until it ends and both runs stopped first (one early, one at a 4-hour time-out);
  `param_regs_full` has no recorded run.
- **The parameter corners run on reduced builds**: a node bank is filled to OUT_OF_MEMORY only
  at 1K words (at 16K past half), and the full-size build runs only in `make -C dv perf`.
- **ACL cut levels take three cycles**, not the Ilex-LPM architecture's two: the ACL result
  still meets the route result at the merge with cycles to spare.
- **Flush and reclaim walks are sequential**, one VRF entry or node read per update slot: a
  large table takes millions of cycles at one slot in 64, and commands wait behind them.
- **ROUTE_RECLAIM data counts the arrays it marked**: an array left in a retired scratch block
  is live but not counted.
- **A scratch word that goes bad before its move-out retires that bank's scratch** until its
  array is superseded or flushed; a delete that then finds the bank full completes
  OUT_OF_MEMORY.
- **FREE_WORDS lags a map error** by the recount scan (superblock count + 7 cycles, 1,543 in the
  full result bank); the answer of the operation that found the error waits for it.
- **`route_scratch_reuse` is not shown to fail on a design that reuses scratch early** (Plan
  review, Second review, S1: the design already held it busy): the route engine unit test and
  the `upd_scratch` proof show the rule.
- **Four proofs are bounded** (conservation to 24 and 18 cycles, ACL pool repair to 20,
  release progress to 28): `a_acl_claim_ecc` lies past its bound, reached by the cover task at
  step 34 and shown by the allocator unit test and `ecc_acl_claim_again`.
- **Rule rows past RULE_ROWS complete BAD_COMMAND only in the commit unit test**: the builds
  that run ACL tests (`small`, `vrf4k`) have 1,024 rows, which the 10-bit row field cannot pass;
  `node16k` (256 rows) runs no ACL write.
- **Scratch move-out cover points can under-count**: the collector takes every REPLACED
  completion as a visible change; a point can read unhit when it was hit, never the reverse.
- **Mutants m05 and m30 are waived by argument**, not proved with eqy or mcy: m05 is equivalent
  only in the whole block (in-flight counts zero out of reset); m30 writes a field nothing reads.
- **Branch coverage per instance is 84.8%** (e067665; printed, not gated): at the top level
  CLAIM and repairs reach only the few ACL pools that `ecc_acl_rebuild*`, `ecc_acl_claim_again`
  and `acl_free_pending_*` repair, and one-test builds add mostly unexercised instances.
- **`dv/unit/lpm_upd` and `dv/unit/secded` run without random initial state** (`secded` with
  Verilator's X defaults): both are kept as they were.

`ilx_em_top`

- **Release 1.1 not made**: one of the block's five layout units, `ilx_em_pipe`, has no passing
  run (below).
- **Four cover points of the block are not hit by make test** (`dv/coverage/cover_known_misses.txt`):
  `joint_accept_63_64` and `both_reserved_same_cycle` (the joint test is not in make test),
  `rows_16k` (the 16K build runs only in `make -C dv/em perf`), `search_list_exhausted` (a
  search ends at its EM_SEARCH read budget before its list runs out unless uncorrectable rows
  stop its expansion, and no test builds that).
- **`reset_near_seed_load` is weaker than its test-plan item**: the resets fall within 40
  cycles of an empty way's scan end; none is seen to land inside the seed load.
- **Block lines and branches not reached** by its runs (Ilex-LPM code coverage, Figures): the
  shared framer's two-beat paths (the block has no two-beat command), the ECC log's overflow
  and saturated counters (one line and four branches of the log missed on e2da5f2), HEAD2
  reads, the flush's skipped-count saturation, and a move or error step that meets its
  previous copy still pending.
- **Exact-match engine proofs are bounded** (`em_upd.insert` 39 cycles, `em_upd.drain` 29,
  `em_upd.stalls` 20; 3 ways x 4 rows, EM_SEARCH 8, 4-bit keys, any start table with each entry
  at a candidate row, the engine's unreset flops free): one command each (two under stalls).
  The bounds take in the shortest insert that moves an entry (copy in cycle 36, its source
  overwritten in 38) and the shortest drain's move (copy in 26, source cleared in 28), with
  uncorrectable reads on the probe, the search, the drain scan and a move's first re-read;
  not an insert's completion after a move (41; depth 42, run alone from a copy of the .sby,
  passes in 350 CPU s, over the per-task budget), a drain to its end (40; both shown as
  witnesses, `em_upd.witness_move`, `em_upd.witness_drain`), a path of two or more moves, a
  mid-path stop or command sequences.
  Those rest on the block tests (`dv/em`), where the same checker (`ilx_em_set_chk`) runs. No
  k-induction: the checker has no inductive invariant of the search state, and the solver
  time grows steeply with each further cycle.
- **The proofs take a hash model, not `ilx_em_hash`**: the reset seeds' rows without the
  55-cycle seed expansion, any fixed rows for a loaded seed; the expansion itself is shown by
  the `em_hash` unit test only.
- **make pnr: `ilx_em_pipe` has no passing run** (Ilex-LPM results, `ilx_em_top` Layout): its
  20 way macros make a core of 387 um at 40%, where way request inputs reach the macros through
  about 1 ns of wire (setup WC -59.6 ps after global route) and the detailed router outgrew the
  machine (killed at 23.7 GB); at 50%, -21.7 ps setup and -10.4 ps hold after global route and
  23 GB in the router's first iteration, where it stalled and was stopped. The other four
  exact-match units pass.
- **The block's gate-level test is a directed smoke test** (zero-delay cells): no lookup runs
  during a command, and no insert searches or moves; flush, rehash, row clear and ECC cases
  are not run on the netlist.
- **The joint test is not in CI**: `make -C dv/em/joint run` (about 900 CPU s to build)
  passes (run outside CI; 63 of 64 with the slot phase joined, 62 with the block's own
  counter; Ilex-LPM results, Joint test; all three runs, `em_joint_top_reset` among them, on
  d922704, and with `em_joint_reset_random` at seeds 1 and 2 on 79a4b35); `dv/test.mk` runs
  `dv/em` and `dv/unit/em_*`, not `dv/em/joint`.
- **Some top-level cases rest on the testbench's timing of the ports**: `em_ecc_drain_path`
  and `em_ecc_midpath` flip a row once the macro model has seen a given number of engine
  reads of a row that the model's plan says no other search reads; `em_reset_rehash` places
  its resets in the seed load from the duration of the same rehash run to its end. A design
  that reads rows in another order makes the run fail, not pass.
- **First TABLE_FULL comes below the 95% aim** (92.79% and 91.31% at 16K rows, `em_perf` and
  `em_load_targets`; 93.93% and 94.32% at 1K rows): with EM_SEARCH 128 the reference search
  itself reaches 92.8% at 16K rows (Exact-match block microarchitecture, Search).
- **A path's writes never share an update slot**: the microarchitecture lets a write and the
  next re-read, or two writes to different banks, go in one slot (about 2 slots per move); the
  sequencer takes one slot each, about one slot more per move. Insert times meet their
  targets at 1K and 16K rows.
- **The interface leaves three outcomes open**: which way and row an ECC_ERROR names when
  several candidates are uncorrectable, the fields a row command returns for an empty row, and
  whether a drain's count includes the entry it was moving when an ECC stop came.
