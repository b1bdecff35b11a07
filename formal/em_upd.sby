# ilx_em_upd with a hash model and a bank model: 3 ways x 4 rows, EM_SEARCH 8, hash keys varying
# in 4 bits, every cycle an update slot (stalls: free), reads free to come back uncorrectable,
# the engine's flops without reset free at the start. The hash model (em_upd_fv) gives the
# reset seeds' rows and any fixed rows for a loaded seed, with no seed expansion, so init is
# done in cycle 6 and the command is accepted in 7. From any table with each entry at a
# candidate row and no key twice.
# Each cycle: E1 presence and E2 uniqueness of an arbitrary tracked key, no stale copy of it,
# way writes in path order (a valid write lands on an empty row, a copy's source or its own
# key; while a copy is open every write lands on its source; a copy keeps its payload), no
# completion with an open copy, changed equal to the epoch step.
# insert: one EM_INSERT or EM_DELETE, bounded, depth 39 (cycles 0-38): the earliest insert
# that moves an entry copies it in cycle 36 and overwrites its source with the new key in 38
# (witness_move; it completes in 41: depth 42 passes in about 350 CPU s, over the budget).
# drain: one EM_REHASH, bounded, depth 29 (cycles 0-28): the earliest drain that moves an
# entry copies it in 26 and clears its source in 28; its seed load, quiet window and
# completion (40, witness_drain) lie past the bound.
# stalls: up to two EM_INSERT or EM_DELETE with free update slots and completion
# backpressure, bounded, depth 20 (cycles 0-19, 13 after the first accept).
# witness_move, witness_drain (make run): an insert that moved an entry, a drain that moved
# one, each completing OK; witness_copy, witness_close (by hand): a copy, a move's source
# rewritten. A witness is its target negated, with the checker's assertions left to the
# proof tasks; it ends FAIL, its trace the witness, or fails.
[tasks]
insert
drain
stalls
witness_move witness
witness_drain witness
witness_copy witness
witness_close witness

[options]
mode bmc
insert: depth 39
drain: depth 29
stalls: depth 20
witness_move: depth 50
witness_drain: depth 50
witness_copy: depth 40
witness_close: depth 40

[engines]
abc bmc3

[script]
insert: read_slang -D FORMAL -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=0 ilx_pkg.sv ilx_em_pkg.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd_ports.sv ilx_em_upd_probe.sv ilx_em_upd_ctrl.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
stalls: read_slang -D FORMAL -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=1 -G COMMANDS=2 -G REHASH=0 ilx_pkg.sv ilx_em_pkg.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd_ports.sv ilx_em_upd_probe.sv ilx_em_upd_ctrl.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
drain: read_slang -D FORMAL -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=1 -G ONLY_REHASH=1 ilx_pkg.sv ilx_em_pkg.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd_ports.sv ilx_em_upd_probe.sv ilx_em_upd_ctrl.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
witness_move: read_slang -D FORMAL -D WITNESS=3 -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=0 ilx_pkg.sv ilx_em_pkg.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd_ports.sv ilx_em_upd_probe.sv ilx_em_upd_ctrl.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
witness_drain: read_slang -D FORMAL -D WITNESS=9 -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=1 ilx_pkg.sv ilx_em_pkg.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd_ports.sv ilx_em_upd_probe.sv ilx_em_upd_ctrl.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
witness_copy: read_slang -D FORMAL -D WITNESS=11 -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=1 ilx_pkg.sv ilx_em_pkg.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd_ports.sv ilx_em_upd_probe.sv ilx_em_upd_ctrl.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
witness_close: read_slang -D FORMAL -D WITNESS=12 -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=1 ilx_pkg.sv ilx_em_pkg.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd_ports.sv ilx_em_upd_probe.sv ilx_em_upd_ctrl.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
prep -top em_upd_fv
flatten
# a witness checks reachability only: the checker's assertions are the proof tasks'
witness: chformal -assert -remove c:u_chk.*

[files]
../rtl/common/ilx_pkg.sv
../rtl/em/ilx_em_pkg.sv
../rtl/em/ilx_em_upd_move.sv
../rtl/em/ilx_em_upd_search.sv
../rtl/em/ilx_em_upd_drain.sv
../rtl/em/ilx_em_upd_flush.sv
../rtl/em/ilx_em_upd_ports.sv
../rtl/em/ilx_em_upd_probe.sv
../rtl/em/ilx_em_upd_ctrl.sv
../rtl/em/ilx_em_upd.sv
../rtl/checkers/ilx_em_set_chk.sv
em_upd_fv.sv
