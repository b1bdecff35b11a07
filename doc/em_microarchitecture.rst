Exact-match block microarchitecture
===================================

Units of ``ilx_em_top``, their contracts, the cycle plan and the test plan.
Types and widths are in ``rtl/em/ilx_em_pkg.sv``; port lists in each unit's
file; what the ports and registers show is in the exact-match block interface,
which decides where the two differ.

Units
-----

Files are in ``rtl/em/``; the last four rows are shared with ``ilx_top`` and
sit in ``rtl/common/`` (with the RAM, FIFO, SECDED and reset wrappers, the
queue and the ECC log).

================== ================== ==========================================
unit               inside             owns
================== ================== ==========================================
ilx_em_top         --                 wiring, ``ilx_slot_gen``, result FIFO
                                      (``ilx_fifo``, 10 deep, bypass), reset
                                      synchronizer
ilx_em_hash        ilx_em_top         five matrices in flops (5 x 14 x 142 =
                                      9,940), seed expander, 70 lookup parity
                                      trees, 70 engine parity trees, SEED values
ilx_em_pipe        ilx_em_top         intake, credits, reserved-cycle ready, the
                                      five way RAMs (``ilx_ram_sp_ecc``, 175 + 9
                                      bits) and their update ports, correction,
                                      five compares, flush filter, select, ECC
                                      events
ilx_em_upd         ilx_em_top         update engine: control and search
ilx_em_upd_ctrl    ilx_em_upd         commands in order: probe, row clear and
                                      read, init sweep; epoch, filter, entry
                                      counts, completions
ilx_em_upd_ports   ilx_em_upd_ctrl    way ports: control or search request per
                                      way, acks, the control's read responses
ilx_em_upd_probe   ilx_em_upd_ctrl    probe compare per way, decision flags
ilx_em_upd_drain   ilx_em_upd_ctrl    EM_REHASH: drained-way scan, seed load
ilx_em_upd_flush   ilx_em_upd_ctrl    EM_FLUSH: filter start, scans, clear queues
ilx_em_upd_search  ilx_em_upd         breadth-first search for inserts and drains
ilx_em_upd_move    ilx_em_upd_search  move sequencer: the path from its empty end
ilx_em_regs        ilx_em_top         command FIFO (``ilx_cmd_intake`` as in
                                      ``ilx_regs``: 16 beats, tlast beside it),
                                      completion FIFO, ECC logs
                                      (``ilx_regs_ecc_log``), counters, irq
ilx_em_regs_framer ilx_em_regs        opcode table, decode and field checks
ilx_em_regs_apb    ilx_em_regs        APB4 map of the block's own registers
ilx_cmd_framer     ilx_em_regs_framer beat count, tlast, continuation, ECC_ERROR
ilx_regs_apb_core  ilx_em_regs_apb    access rules, IRQ and ECC log registers
ilx_regs_counters  ilx_em_regs        traffic counters, completions per status
ilx_slot_gen       ilx_em_top         own counter or ``slot_phase_i``; reserved
                                      cycle from a flop (also in ``ilx_commit``)
================== ================== ==========================================

The contracts below are at the ports of ``ilx_em_upd`` as a whole; how its
search and control share a way port is in the way-port contract.

Parameters: ``ilx_em_top`` has EM_ROWS (checked 1K..16K, a power of two),
EM_SEARCH (16..256), OUT_CREDITS and SLOT_RATIO_RESET, and always 5 ways.
``ilx_em_hash``, ``ilx_em_pipe`` and ``ilx_em_upd`` also take WAYS (5; 3 or 4
only in proof builds) and accept any power of two of 4 rows or more, so the
small proof builds use the same RTL. Structs are sized for 5 ways and 16K
rows; smaller builds use the low row bits and the first WAYS entries.

Contracts
---------

* Every packet reaches ``ilx_em_upd`` in order as an ``ilx_em_cmd_t``; the
  framer marks bad ones (``reject`` = BAD_COMMAND or ECC_ERROR) and
  ``ilx_em_upd`` completes them in turn without any access. One completion
  source, so the completion FIFO needs no merge and completions stay in
  command order.
* Way ports: per way one ``ilx_em_way_req_t`` held until ``ack``; ``ack`` in
  the cycle the bank performs the access, which is an update slot's
  observation cycle; a read's ``ilx_em_way_rsp_t`` EM_UPD_RD_LAT = 2 cycles
  later, corrected, through the lookup ECC path (its ECC event too). A new
  request may be presented in the cycle after ack. All five ports may be
  acked in one slot. Inside ``ilx_em_upd`` the search's request takes a port
  before the control's, except that a control request already presented and
  not acked stays until its ack (a drain's scan read of way d, then the
  search's clear of (d, r)).
* ``upd_epoch_o`` and ``upd_pipe_filter_o`` come from flops that change only
  at the edge ending an ack cycle of the write that makes the change (the
  flush: of its first access). The pipe samples both in the observation
  cycle, so the first key observed after the edge has the new epoch and sees
  the new row contents: result and epoch always agree.
* Engine hash port: one request a cycle, all five rows EM_ENG_HASH_LAT = 1
  later with the request's id, with the matrices of the request cycle.
* Seed load: ``upd`` asserts ``upd_hash_seed_o.valid`` only for a way with no
  valid entry and no engine access in flight to it; taken when ready; done
  pulses when the last matrix word is written. ``upd`` then waits
  EM_QUIET_CYCLES (4) before any write to that way or the completion (E3).
* ``upd_busy_o``: a command taken and not yet completed, or the init sweep;
  it drives ``update_pending_i`` of ``ilx_slot_gen``.

Cycle plan
----------

A key accepted in cycle t:

====== ============================================================== ==========
cycle  work                                                           estimate
====== ============================================================== ==========
t      ``key_ready_o`` from flops (credits, init, reserved flop);
       intake register loads
t+1    hash cycle: value mask by kind, 70 AND-parity trees of 142     ~1.1 ns
       inputs (AND, 8 XOR levels, fan-out of each key bit to 70
       trees); rows, kind check and key registered
t+2    observation cycle: row flops, or the engine's row when no      ~0.6 ns
       key is observed, drive the five banks (40 macros each, tile
       row enable); filter match and epoch registered
t+3    macro data (clock to output 0.22 ns in the macro library),     ~1.3 ns
       8-to-1 tile mux, 184-bit syndrome; codeword and syndrome
       registered
t+4    correction, 142-bit equality and valid per way, uncorrectable  ~1.0 ns
       flags; per way hit, uncorr, payload (32 b) registered
t+5    select: one-hot of the lowest hitting way, AND-OR of 32 bits,  ~0.4 ns
       ecc and bad_kind rules, filter; pipe result registered
t+6    FIFO push (bypass into its output register)
t+7    ``result_valid_o``
====== ============================================================== ==========

Estimates are for the slow corner against 2.5 ns (a 32-bit add stage takes
1.1 ns there): no stage holds an add; the widest trees are the 142-input
parity and equality trees (8 levels of 2-input gates). Engine reads take the
same stages: ack in an update slot's t+2, response in t+4.

Measured, each unit synthesized alone at the default sizes (EM_ROWS 16K,
EM_SEARCH 128; ``make synth SYNTH_TOP=<unit>`` on commit 451fbd0; ASAP7,
before placement, ideal clock, 500 ps port delays; setup at the slow corner,
hold at both, after ``repair_design``):

================= ====== ====== ============ ==================================
unit              cells  macros setup WC     worst setup path
================= ====== ====== ============ ==================================
ilx_em_pipe       28,215 200    +1,379.7 ps  corrected word to the engine's
                                             read response port
ilx_em_upd_search 58,906 0      +819.8 ps    search start port into the
                                             node store
ilx_em_upd_ctrl   25,627 0      +935.9 ps    search request port through the
                                             way-port mux
================= ====== ====== ============ ==================================

Hold is +67.2 ps (slow) and +30.8 ps (fast) in all three. The worst paths
start or end at a port, so every stage inside (the five correct-and-compare
trees, the select, the search's processing) has at least the slack listed.

Credits and latency: a credit is taken at accept and returned when the result
leaves the FIFO. With the FIFO empty a credit comes back 8 cycles after it was
taken, so 8 credits sustain one key a cycle; 10 are given. After a stall the
FIFO goes through its RAM (3 cycles push to head); with all 10 credits in use
the latency settles at 9 (10 cycles a credit, Little's law), under the 12 of
the target; the FIFO (10 x 66 bits, flops) holds every credited result.

Hash unit
---------

* Matrices: data flops without reset, loaded by the expansion after reset
  (``hash_init_done_o``) before any key is accepted; the five reset seeds are
  expanded one after another. The expander's state and counters are reset.
* Expander: state (s0, s1) in 128 flops; the state step has no add (XOR,
  rotations, a shift): one step a cycle. ``s1 = seed + 0x9E37..`` is its own
  registered stage. Output ``rotl(s0 + s1, 17) + s0`` in two registered
  stages, one 64-bit add each (estimated at about 1.4 ns at the slow corner);
  the word register then writes the matrix (fan-out to every row). One word a
  cycle: 8 warm-up steps, then 42 words (3 per matrix row, row i gets words
  3i..3i+2, bits j = 0..141); at 1K rows only the first 10 rows (30 words).
  Take to done: 54 cycles at 16K rows, 42 at 1K; init 271 and 211 cycles
  (unit test).
* Seed load handshake: ready = init done, expander idle and no done this
  cycle; taken on valid and ready; done is one cycle from a flop, in the
  cycle after the last word's write edge, so the new matrix is in force for
  keys hashed from the done cycle on. One load at a time.
* Rows are written straight into the way's matrix: the way is empty, so keys
  hashed with a partly new matrix find nothing there either way. SEED[w]
  changes with done.
* Lookup trees (70) take the intake key; engine trees (70) take the engine
  key. ``hash_pipe_rows_o`` and ``hash_upd_rsp_o`` are registered.
* Synthesized alone at 16K rows (``make synth SYNTH_TOP=ilx_em_hash``,
  ``RTL_SYNTH`` the two packages and the module; ASAP7 slow corner, before
  placement, 500 ps port delays):
  80,041 cells, worst setup slack 1,399 ps, on a lookup key bit through its
  parity tree; the adds are not the worst paths.

Update-port rule
----------------

One access per bank per update slot, read or write, through the way port.
No unit searches a RAM in a loop: scans are one row per bank per slot with an
address counter; the search keeps its state in flops and reads one row per
bank per slot. The engine never holds the lookup path: a key is never delayed
by an update, only the reserved cycle is taken from the stream.

Probe
-----

Five reads, one per way, in one slot (requests raised together, each acked in
the first slot). Responses in one cycle: per way equal (valid, kind, table,
value), empty, uncorr. Decision (interface, EM_INSERT): replace, ECC_ERROR,
lowest empty, or search. Replace and delete write every matching readable row
in one slot; the ack edge is the change.

Search
------

Breadth-first over at most EM_SEARCH reads, in the reference order of the
interface (Search and placement). State in flops:

=================== ======================== ================================
state               size (EM_SEARCH 128)     content
=================== ======================== ================================
node store          133 x 29 b = 3,857       way 3, row 14, parent 9, depth 3
pointers            2 x 9 b                  processed, tail; the next node
                                             to read per way is a priority
                                             pick over the window
read-ahead window   8 x 73 b = 584           per node in the window: status
                                             (empty, full, uncorr) and the
                                             entry's five hashed rows
chain               8 x 17 b                 ancestors of the node in
                                             expansion
=================== ======================== ================================

Each slot, each bank reads the lowest-index unread node of its way among the
next 8 after the processed pointer (the window). A response is hashed on the
engine port (one a cycle) and its rows put in the window slot of its node.
Processing runs in index order: empty ends the search; uncorr skips; full
appends up to four children (ways ascending, not its own way, not the
draining way) after comparing each with the node's chain. The chain is
rebuilt by following parent pointers, one node-store read a cycle (at most 7
cycles), all four children compared with each ancestor at once. Reads are
never issued past node ``first + EM_SEARCH - 1``; a search ends TABLE_FULL at
the EM_SEARCH-th read or when processing reaches the tail. Window reads past
the end are dropped (their ECC events are logged).

Search budget (Python model of the reference search at EM_ROWS 16K, H3 with
the reset seeds, random keys; not the RTL): at 90% fill the first 128 reads
of a search take 27.4 slots on average and 30 at most over 300 keys (window
8); for one such search a window of 4, 8, 16 or unlimited gives 32, 28, 27,
27 slots; at 67.5% fill an insert takes 2.2 slots on
average and 6 at most, a search reads 8 rows at most; all five drains at
67.5% succeed (at most 95 rows read per entry); the first TABLE_FULL comes at
92.8% fill (128 reads; 91.1% and 94.9% at 1K with other key seeds, 96.3% with
EM_SEARCH 256). The aim of 95% in the plan is therefore not reached at the
default EM_SEARCH; the figure is reported by the top-level test.

Insert time at SLOT_RATIO 64 under saturating keys: mean about 2.2 slots x 64
+ 32 (first slot) = 175 cycles; worst at that fill about 6 x 64 = 400. A
full 128-read search: 1 (probe) + 30 + 2 x 7 + 1 slots = 46 slots = 2,944
cycles plus the first-slot wait: about 3,100 of the 4,000 worst.

Move sequencer
--------------

The path (at most 8 nodes) is taken from the node store by parent pointers
into a chain register. From the empty end: re-read ``n_{D-1}``; check valid
and ``row_{way(p)}(entry) = row(p)`` on the engine hash port; write it into
p; re-read ``n_{D-2}``; and so on; last the key into ``n_1`` (insert), or e
into ``n_1`` and (d, r) cleared (drain). Writes of one path are performed in
path order; a write and the next re-read (different rows) may share a slot,
and so may two writes to different banks whose order does not matter to E1
(both are performed at one edge). About 2 slots per move.

A re-read that is uncorrectable, invalid or hashes elsewhere stops the path:
if a copy has been performed whose source has not yet been overwritten, that
source row is written empty (its copy holds the entry), then ECC_ERROR; a
write not yet performed is dropped. S and the epoch do not change. Only the
final write of an insert is a change (epoch at its ack).

Drain (EM_REHASH)
-----------------

A scan pointer reads way d one row a slot, ahead of the moves (at most two
found entries queued). Each entry is hashed, its four other rows read in one
slot (lowest empty wins) or searched with way d excluded, and moved; its
clear of (d, r) is a write on bank d, which then skips a scan read. Nothing
but clears writes way d, so reading ahead on it is safe. An uncorrectable
word in way d stops at once (ECC_ERROR); a failed search TABLE_FULL; both
with the moved count. Way empty: seed load, done, quiet window, OK.

Time: EM_ROWS scan reads plus one clear per entry on bank d, searches in the
other banks alongside. At 16K rows and 67.5% fill the model holds about
15.8K entries in way 0 (the lowest empty way wins, so low ways fill first)
and each drain in turn moves 14.9K to 15.8K: about 32K slots, 2.1 M cycles
(5.2 ms) at SLOT_RATIO 64 under saturating keys; reported by the test.

Flush and filter
----------------

The first access (reads of row 0 of all ways) sets the filter and advances
the epoch at its ack edge. Each way then has its own scan pointer and a
4-deep queue of rows to clear; a way with a queued clear uses its slot to
write, else it reads its next row. Matching (valid, readable, kind and table
equal) rows are queued; uncorrectable rows are counted. After the last clear
is performed the filter drops; the completion follows. Lookups compare
(kind, table) with the filter in the observation cycle and miss when it is
active.

Row clear, row read
-------------------

One read slot; the clear writes an all-zero entry in a later slot (epoch at
its ack) unless the row read empty. The completion carries the entry as read
(raw data bits for an uncorrectable word).

Init
----

After reset ``ilx_em_upd`` writes row r of all five ways empty in every cycle
(no key is accepted, so every cycle is an update slot): EM_ROWS cycles. The
hash unit expands the reset seeds meanwhile. ``upd_init_done_o`` = sweep done
and ``hash_init_done_o``; key ready and cmd tready are low until then.

ECC paths
---------

Per way an event register as ``ilx_ecc_evt_reg`` (RAM id = way, address =
row, no table), for every read with an error, lookup or engine. The result
FIFO's event (RAM id 5) comes from ``ilx_em_top``; command and completion
FIFOs (6, 7) and the log RAMs (8, 9) are in ``ilx_em_regs``.
``ilx_regs_ecc_log`` is used with 8 port sources and no table sources; its
log RAM ids (8, 9) are parameters, checked to follow the port sources. An
uncorrectable candidate
with no readable match sets ``ecc`` in the result; with a readable match it
does not.

Command path and registers
--------------------------

::

  cmd ─► command FIFO 16 x 256 (RAM id 6) ─► framer ─► queue (2) ─► ilx_em_upd
         tlast store 16 x 1 (flops) ───────┘  opcode table, field checks,
                                              value masked by kind
  ilx_em_upd ─► completion FIFO 16 x 264 (RAM id 7) ─► beat, ecc = bit 88 ─► cpl

A bad packet leaves the framer at its last beat as an ``ilx_em_cmd_t`` with
``reject`` set, in order with the good ones. STATUS.cmd_empty also counts
commands taken by the engine and not yet completed, so it never shows a gap
between the queue and ``upd_busy_o``. Shared with ``ilx_regs`` (rtl/common/):
``ilx_cmd_framer`` (beat count, tlast, continuation code, drop through tlast,
ECC_ERROR), ``ilx_regs_apb_core`` (access rules, IRQ and ECC log registers at
the common addresses), ``ilx_cmd_intake`` (command FIFO and tlast store),
``ilx_regs_counters``, ``ilx_regs_queue`` and the ECC log; each block keeps its
own opcode table, decode and register map.

Checkers (``rtl/checkers/``)
----------------------------

* pipe: one access per bank per cycle; an ack only in a cycle with no key
  observed; key_ready never high in a reserved cycle; credits never above
  OUT_CREDITS; results in key order.
* upd: E2 at every probe (at most one readable row holds the key, two only
  inside a move); no write to a way during a seed load or its quiet window;
  the epoch advances only at the ack of a change, by one; the filter is
  active only inside a flush; every request at a way port held until
  acked.
* upd ports: the control's request held until acked; an ack goes to one
  requester.
* upd search: writes of a path in order; a drain writes its way only with the
  final clear; requests held until acked.
* top: credits cover the pipe and the result FIFO, so a result push always
  finds room.
* hash: seed load only for a way with no valid entry (the checker counts
  valid entries per way from the way ports' writes).
* slot generator: at most one reserved cycle in any SLOT_RATIO window (own
  counter); reserved only in a cycle after ``slot_phase_i`` (phase input).
* regs: tlast store in step with the command FIFO; a good command has an
  opcode, a masked value and legal fields; an uncorrectable beat's packet
  leaves ECC_ERROR; completions in command order with their command's opcode
  and tag.
* FIFOs and handshakes: as in ``ilx_top``.

Proofs (SymbiYosys, ``formal/em_upd.sby``, small build: 3 ways x 4 rows, 4-bit
keys, EM_SEARCH 8): E1 and E2 for an arbitrary tracked key across inserts with
moves, deletes and a drain, including an uncorrectable re-read (a free input
marks reads uncorrectable); the move sequencer's writes in path order: while a
copy is open, the next write lands on its source. The harness starts from any
table with each entry at a candidate row, the engine's unreset flops free, and
stands a hash model in for ``ilx_em_hash`` (reset seeds' rows, any fixed rows
for a loaded seed). The bounds are in Ilex-LPM results (Exact-match proofs).

Test plan
---------

Top-level tests (self-checking against the reference model built from the
interface specification; SRAM models that flip bits; sink with random
backpressure except where the output is said to be ready). Unless said
otherwise: EM_ROWS 1K, SLOT_RATIO 64, saturating keys. Every ``em_ecc_*``
test ends with the repair: EM_CLEAR_ROW of each damaged row, re-insert of the
keys the model holds for it, and every key found again.

==================== ==================================================== ==================================
test                 what                                                 cover points
==================== ==================================================== ==================================
em_smoke             init, insert / lookup / delete of each kind, value   init_done; hit_kind_0..2; miss;
                     bits below a kind's width, kind 3 key                bad_kind; masked_value_equal
em_latency           fixed latency 7 with the output ready, every kind;   lat_7_kind_0..3; lat_after_stall;
                     long output stall then ready: latency <= 12;         credits_zero; fifo_ram_path
                     credits at 0
em_insert_moves      table to 90%, each insert's path keys looked up      move_depth_1..4;
                     every cycle (the moved keys and the new one): no     lookup_during_move;
                     miss, single-epoch answers; placement equals the     path_through_own_way
                     model's rows
em_replace_delete    replace (new and same payload) and delete of a key   replaced_same; replaced_new;
                     after a move; delete of an absent key                delete_moved; not_found
em_table_full        fill until TABLE_FULL; every row compared with the   table_full;
                     model before and after (EM_READ_ROW and macro        search_reads_em_search;
                     reads): unchanged                                    search_list_exhausted
em_rehash_each_way   at 67.5% fill (1K and 16K builds) EM_REHASH of       rehash_ok_way0..4;
                     every way in turn under saturating keys and random   drain_move_depth_ge_2;
                     output stalls: all OK, no lookup wrong or missing;   seed_load_under_lookups;
                     rehash time reported                                 seed_readback
em_rehash_fail       rehash at a fill where a drain fails: TABLE_FULL     rehash_table_full;
                     partway, every key still found, old matrix and       rehash_moved_count_gt_0
                     SEED kept, rows equal the model's
em_flush_lookups     flush of one table while its keys and another        filter_forced_miss; flush_count;
                     table's are looked up every cycle; epoch once;       epoch_once
                     count; other table untouched
em_bad_command       seed 0, kind 3 (insert, delete, flush), way 5..7,    one per case: seed_0;
                     row >= EM_ROWS, every unknown code, stray            kind_3_insert, _delete, _flush;
                     continuation, beats != 1, tlast 0; completion        way_ge_5_rehash, _clear_row,
                     order with good commands between                     _read_row; row_ge_em_rows_clear,
                                                                          _read; code_0, code_7..15;
                                                                          beats_0, _2, _3, _2_one_beat;
                                                                          tlast_0; and cpl_order_after_bad
em_ecc_lookup        double-bit error in a candidate row: key elsewhere   lookup_uncorr_miss;
                     (hit) and not (ecc); single-bit (corrected); log     lookup_uncorr_hit; lookup_corr;
                     records, filter, counters                            log_filter_hit
em_ecc_probe         double-bit error in a candidate of an insert and of  probe_uncorr_insert;
                     a delete probe: ECC_ERROR, nothing written; then     probe_uncorr_delete;
                     EM_CLEAR_ROW returns state 2, re-insert OK           clear_row_uncorr; reinsert_ok
em_ecc_search        double-bit error in a search row: skipped, the       search_row_skipped
                     insert still finds another path or TABLE_FULL as
                     the model says
em_ecc_midpath       double-bit error in a row re-read mid-path (after    midpath_uncorr_after_copy;
                     one copy) and at the first re-read: ECC_ERROR, no    midpath_uncorr_first; E2 holds
                     key in two rows, every key found; clear and          (checker)
                     re-insert
em_ecc_drain         double-bit error in the draining way: ECC_ERROR,     drain_uncorr
                     moved count, old matrix kept; repair, rehash again
                     OK
em_ecc_drain_path    double-bit error in a drain's search row, at a       drain_search_skip;
                     drained entry's first re-read, mid-path (after a     drain_first_reread_uncorr;
                     copy), and in the drained entry's own row after its  drain_midpath_uncorr;
                     scan (copied as scanned); every key found; repair,   drain_scanned_row_uncorr
                     rehash again OK
em_ecc_flush         flush over an uncorrectable row: skipped, counted,   flush_uncorr_skip
                     ECC_ERROR after the scan, filter drops
em_ecc_fifos         double-bit errors in the result, command and         result_fifo_uncorr;
                     completion FIFOs and the log RAMs                    cmd_fifo_uncorr; cpl_fifo_uncorr;
                                                                          log_damaged
em_reset_rehash      reset in mid-drain and in the seed load and its      reset_mid_drain;
                     quiet window (timed from a run of the same rehash);  reset_mid_seed_load;
                     after init the table is empty, seeds are the reset   reset_in_quiet_window
                     seeds
em_matrix_race       keys hashed in the cycles just before and during a   key_hashed_cycle_before_load;
                     seed load and its quiet window, then inserts into    first_write_after_quiet
                     the new way at once: every answer single-epoch
em_joint_ilx_top     both blocks side by side on one key stream, slot     joint_accept_63_64;
                     phase joined (PHASE_EXT 1), route churn and em       both_reserved_same_cycle
                     inserts together: joint acceptance >= 63/64 in
                     every 64-cycle window; the same with PHASE_EXT 0
                     and the counters out of step (62/64 expected,
                     reported); ilx_em_top's keys through a two-key
                     queue, so both streams keep the valid/ready rules
em_params            EM_ROWS 1K and 16K (the 16K build: load, rehash,     rows_1k; rows_16k; search_16;
                     insert times in em_params_16k; a short run of        search_256; ratio_16; ratio_256;
                     chains, a cluster and a rehash in                    phase_own; phase_ext
                     em_params_rows16k), EM_SEARCH 16 and 256,
                     SLOT_RATIO 16, 64 and 256, own counter and phase
                     input
em_load_targets      fixed-seed synthetic table, IPv4 and IPv6 hosts and  load_no_full; insert_time
                     labels in the ratio 32 : 12 : 10, to 67.5% of the    histogram; first_full_fill
                     rows: no TABLE_FULL; insert time at that fill (mean
                     <= 500, worst <= 4,000); fill at the first
                     TABLE_FULL of random keys reported; at 16K rows in
                     em_params and em_perf
em_hash_unit         the vectors of the interface computed by the hash    hash_vector_keys
                     unit (unit test of ilx_em_hash), seed load timing
em_intake            acceptance >= 63/64 during each command kind;        accept_insert, _delete, _flush,
                     none lost, duplicated or reordered                   _rehash
em_collide           key sets that share candidate rows: chains of 1 to 3 collide_cluster_full;
                     moves, a closed cluster (TABLE_FULL after EM_SEARCH  collide_drain_full
                     reads), a drain stopped at the cluster's member
em_random            random mix of every command, key gaps and output     reset_under_traffic;
                     stalls, one reset under traffic, single-bit flips    random_single_flip;
                     at any time, double-bit flips with no command        random_double_flip
                     outstanding, then repaired; three seeds
em_regs              APB map, access rules and pslverr cases, CONTROL,    irq_cmd_error
                     STATUS, EPOCH, ENTRIES, SEED, counters, interrupt
em_model             the reference model alone: placement invariants,     --
                     fill at the first TABLE_FULL against the search
                     budget
em_perf              16K rows (make perf, outside the block run): the     --
                     synthetic table, every way rehashed, insert time,
                     first TABLE_FULL
==================== ==================================================== ==================================

Each cover point is counted by the testbench from the ports and the model and gated by
``make coverage``; how each is seen, and the points that ``make test`` does not reach, are
in Ilex-LPM code coverage (Test plan, ilx_em_top). ``em_load_targets`` runs in ``make test``
at 1K rows as ``em_load_targets_1k``; the 4-move chain of ``em_collide`` runs in the
EM_SEARCH 256 build as ``em_collide_chain4``.

Targets (Exact-match table architecture, Default build, targets; SLOT_RATIO 64,
saturating keys, output ready):

============================================================ ====================
target                                                       measured by
============================================================ ====================
keys accepted >= 63 of 64 during inserts, deletes, flushes   em_intake,
and rehashes, none lost, duplicated or reordered; jointly    em_joint_ilx_top
with ilx_top
latency <= 12, every kind                                    em_latency
32K IPv4 + 12K IPv6 + 10K labels (16K build): no TABLE_FULL  em_perf, em_params
EM_REHASH of every way at that fill: all OK, no lookup       em_rehash_each_way
wrong or missing; rehash time reported
insert time at that fill: mean <= 500, worst <= 4,000        em_load_targets,
                                                             em_perf
fill at the first TABLE_FULL, random keys: reported          em_load_targets,
                                                             em_perf
============================================================ ====================

Unit tests: ``ilx_em_hash`` (vectors, seed load, engine port), ``ilx_em_upd``
(search order against the model, mid-path cases, drain, flush, each status),
``ilx_slot_gen`` (both modes, every ratio change). Targets measured as the
Exact-match table architecture states (Default build, targets), at SLOT_RATIO
64 with the output ready.
