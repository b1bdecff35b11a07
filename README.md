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
  result, and every event counted and logged: separate 16-record logs for corrected and
  uncorrectable errors, records of route RAMs naming the VRF and family, and a filter per log
  that logs a repeating word once until software clears it.
- Update slots: every idle cycle plus one reserved cycle in SLOT_RATIO (16–256, default 64).
- Streams: keys and results valid/ready with packed structs; commands and completions on
  256-bit AXI4-Stream; APB4 registers; C register header `sw/ilx_regs.h`.

Specification: `doc/interface.rst` (ports, formats, timing, commands, registers),
`doc/microarchitecture.rst` (units, contracts, cycle plan), `doc/design_review.rst` (plan
review findings and the tests that cover them), `doc/table_model.rst` (synthetic table).

## Layout

| path | content |
|---|---|
| `rtl/` | RTL, `rtl/ilx.f` file list, `rtl/checkers/` bound assertion modules |
| `dv/models/` | SRAM macro models with bit-flip control (`ilx_sram_fault_pkg`) |
| `dv/unit/*/` | unit testbenches (SECDED, FIFO, RAM wrapper, lookup pipe, route engine, allocator, commit, ACL pipe, registers) |
| `dv/tb/`, `dv/tests/` | top-level testbench: agents, reference model, scoreboard, tests |
| `formal/` | SymbiYosys proofs of the allocator, the deferred-free release and the scratch-block release |
| `syn/` | synthesis and timing scripts, SDC, reduced-size parameters |
| `sw/ilx_regs.h` | register header |

## Build and test

Needs Verilator 5, slang, Yosys with read_slang, SymbiYosys, OpenROAD and the ASAP7 platform of
OpenROAD-flow-scripts (`/opt/orfs/flow/platforms/asap7`).

```
make -j6 lint elab test     # the test command; .ci/run runs it, then formal, coverage, mutants
make formal                 # allocator, reclamation and scratch proofs (SymbiYosys)
make coverage               # RTL lines and branches (fails under 90%) and test-plan cover points
make mutants                # deliberate one-line RTL faults, each on a copy, against its test
make synth                  # full-size synthesis (hierarchical) and OpenROAD timing at WC and BC
make -C dv perf             # full-size table load and churn (long; not in CI)
```

`make test` runs every unit testbench and the top-level suite (`dv/Makefile`) with assertions on,
random initial state and fixed seeds, and ends with an "N passed, M failed" line.

## Measured results

Figures from `make test` (top-level suite, reduced build: 64 VRFs, NODE_DEPTH 1K, so node banks
of 512 to 2K words, 2K-word result bank; saturating lookups, random backpressure) unless another
target is named. Targets are the requirements'.

| figure | measured | target | run |
|---|---|---|---|
| keys accepted per 64 cycles, route churn, SLOT_RATIO 64 (min over windows) | 63 | ≥ 63 | `make test`: `route_churn` |
| same, churn with deep keys | 63 | ≥ 63 | `make test`: `route_churn` |
| same, during ACL commits | 63 | ≥ 63 | `make test`: `acl_replace` |
| same, ACL commit with route churn | 63 | ≥ 63 | `make test`: `acl_commit_churn` |
| same, during ROUTE_RECLAIM | 63 | ≥ 63 | `make test`: `route_reclaim_root` |
| keys per 64 cycles at SLOT_RATIO 16 / 256 | 60 / 63 | reported | `make test`: `route_churn_r16`, `_r256` |
| latency accept → result, IPv4 / IPv6, output ready | 40 / 40 | ≤ 48 | `make test`: `route_latency` |
| latency after a long output stall, output ready again | 45 | ≤ 48 | `make test`: `route_latency` |
| route command time, churn mix, SLOT_RATIO 64: mean / worst | 117 / 328 cycles | ≤ 4,000 / ≤ 40,000 | `make test`: `route_churn` |
| same, churn with deep keys: mean / worst | 141 / 250 cycles | ≤ 4,000 / ≤ 40,000 | `make test`: `route_churn` |
| same during an ACL commit: mean / worst | 169 / 308 cycles | reported | `make test`: `acl_commit_churn` |
| largest copy (63 → 64 children), one slot in 64 | 8,255 cycles | ≤ 40,000 | `make test`: `dv/unit/lpm_upd` |
| ACL replacement of a 2,048-rule table, worst | 14,832 cycles | reported | `make test`: `acl_replace` |
| ROUTE_RECLAIM of a reduced table (430 to 1,040 live words) under saturating lookups | 9,735–13,062 cycles | reported | `make test`: `route_reclaim_*` |
| same, unit test at one slot in 64 (1,024 words, 128 VRF entries) | 50,127 cycles | reported | `make test`: `dv/unit/lpm_upd` |
| synthetic table fit, fullest node bank (bank 5) | 76.4% | ≤ 85% every bank | `make test`: `fit_layout` |
| RTL line / branch coverage (branches merged over instances) | 99.3% / 99.1% | ≥ 90% | `make coverage` |
| test-plan cover points hit | 95 of 95 | all | `make coverage` |
| deliberate one-line RTL faults killed | 29 of 30 (m10 waived) | 30, at most 2 waived | `make mutants` |
| allocator, reclamation and scratch proofs | 9 of 9 pass (5 unbounded, 3 bounded, 1 cover); the ACL repair tasks `acl` and `acl_cover` added since were not in that run | all | `make formal` |

The churn mix is that of `dv/tests/route_churn.sv` (inserts, deletes, next-hop changes and
flushes on a loaded reduced table). The route command time is from the command's first beat
accepted to its completion accepted. Per-bank fit of the synthetic table (layout model,
`doc/table_model.rst`, default sizes, scratch included): node banks 0–10 at 6.4, 12.5, 53.5,
67.3, 65.1, 76.4, 59.9, 61.2, 16.1, 35.1, 29.3%; result bank 76.9%.

Synthesis and timing (`make synth`: Yosys with read_slang onto ASAP7 RVT cells, hierarchy kept
and each unit mapped by ABC alone, SRAM macros as blackboxes; then OpenROAD at 2,500 ps at the WC
and BC corners with 500 ps port delays, ideal clock, no wires), run on commit 4e1df5b (the RTL as
tested here); 72 minutes of synthesis and 30 of timing. That run predates the per-level node
bank depths (168K node words in 672 macros instead of 176K in 704); it was not repeated.

| figure (full-size default build) | measured | target | run |
|---|---|---|---|
| cells / SRAM macros | 1,059,090 / 1,041 | reported | `make synth` |
| worst setup slack WC / BC, after gain buffering and hold repair | **−545** / +1,057 ps | ≥ 0 | `make synth` (known issue) |
| worst hold slack WC / BC, after hold repair | +54 / +0.5 ps | ≥ 0 | `make synth` |
| worst setup slack WC, as mapped (high-fanout nets unbuffered) | −4,709 ps | reported | `make synth` |

These are pre-placement figures. An earlier run (commit 4d72b8e, before ROUTE_RECLAIM and the
registered route-engine bank requests) met setup at +717 ps after buffering; its worst path ran
from the flush walk's state into a node bank's SECDED encoder, and the route engine's bank
requests now leave from flops.

## Known issues

A line and a reason each. A failing top-level test is listed in `dv/known_failures.txt` (none
now), so it reports without failing `make test`.

- **ACL allocator repair stops on its checker** (`ecc_acl_rebuild`, `ecc_acl_rebuild_free`,
  `ecc_acl_rebuild_empty` fail): every ACL_REBUILD end that returns a superblock trips the pool
  checker's `a_rebuilt_out_of_use`, and an ACL_CLAIM whose map word went bad again under the
  rebuild trips `a_claim_refused`; the runs stop there. With the checkers off
  (`+NO_RTL_ASSERTIONS`) all three pass at the ports, so the checker or a state the ports do not
  show is wrong. Not yet fixed.
- **Completion FIFO errors not injected at the top level** (`ecc_cpl_fifo` fails): the FIFO is
  held in flops (under 4,096 bits) and the macro fault models cannot flip its bits; bit 88 is
  covered only by the ilx_regs unit test.
- **make pnr not built**: `syn/config.mk` holds the reduced-size ORFS configuration, but no layout
  was run, there is no `pnr` target, and the gate-level test of the synthesized netlist from X in
  Icarus was not written.
- **Setup missed at WC by 545 ps** (`make synth`): the worst path runs from the flush/reclaim
  walk's state through the route engine's allocator-port mux into an allocator pool's request
  ready and back into the walk's next state (a valid-to-ready round trip in one cycle). Not yet
  fixed: the walk's free/claim request (or the pool's ready) needs a register.
- **Full-size timing is pre-placement only** (`make synth`): hierarchical mapping (no
  optimization across unit boundaries), ideal clock, no wires, gain buffering and hold repair by
  OpenROAD without placement. The as-mapped netlist misses setup by 4.7 ns on unbuffered
  high-fanout nets; the figures after buffering are in the table above.
- **Targets measured on the reduced table only**: intake, latency and route command time come
  from the reduced build, where many keys end their walk early and leave banks free for updates;
  the full-size load and churn (`make -C dv perf`) was started once and stopped after 70,000 of
  the 150,000 routes (no OUT_OF_MEMORY by then), so it has no figures.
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
- **FIFO double-bit errors**: an uncorrectable word in the command, completion or result FIFO is
  logged but its data passes on unmarked (a command beat is still parsed).
- **route_scratch_reuse** also passes on the RTL from before the scratch review (the design already
  held scratch busy); the rule is shown by the route engine unit test and the `upd_scratch` proof.
- **Bounded proofs**: free-word conservation is proved to 24 cycles from reset, and to 18 with
  claims, map errors and rebuilds; the ACL pool repair (claims only under an open repair, repair
  counts, conservation) to 32 cycles, which is short of a whole error-open-claim-end sequence
  (the cover task reaches one); deferred-free release progress to 28. The other proofs are
  unbounded (k-induction). The allocator proofs use two superblocks.
- **Mutant m10 waived** by argument (equivalent at the outputs), not proved with eqy or mcy.
- **Branch coverage per instance** (printed, not gated) is below 90%: allocator pools of the ACL
  banks see CLAIM and repairs only in the allocator unit test, and builds that run one test add instances that are mostly
  unexercised. The gated figure merges points over instances and builds.
- **CI time**: `.ci/run` on a clean clone took 64 minutes on this machine's eight cores (lint,
  elab and test 16, formal 14, coverage 20, mutants 15), against the half-hour aim; on two cores
  it would take several times as long.
