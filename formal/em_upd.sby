# ilx_em_upd with ilx_em_hash and a bank model: 3 ways x 4 rows, EM_SEARCH 8, hash keys varying
# in 4 bits, every cycle an update slot (stalls: free), reads free to come back uncorrectable.
# From any table with each entry at a candidate row and no key twice, commands run after init
# (cycle 55).
# Each cycle: E1 presence and E2 uniqueness of an arbitrary tracked key, no stale copy of it,
# way writes in path order, no completion with an open copy, changed equal to the epoch step.
# insert: one EM_INSERT or EM_DELETE, bounded, depth 86: init done in cycle 55, the command
# accepted in 56, its first 30 cycles (probe, ECC stop, empty-row write, delete, search; a
# move needs more: witness_move finds none by depth 88).
# drain: one EM_INSERT, EM_DELETE or EM_REHASH, bounded, depth 80: a drain's first move, its
# copy in cycle 75 and the clear of its source in 77 at the earliest (witness_copy, _close).
# stalls: up to two EM_INSERT or EM_DELETE with free update slots and completion
# backpressure, bounded, depth 68: the first 12 cycles after init (probes under stalls).
# witness_move, witness_copy, witness_close: reach an insert that moves an entry, a copy, a
# move's source rewritten (the proof assertions plus one negated target; run by hand for
# the trace, not in PROOFS).
[tasks]
insert
drain
stalls
witness_move
witness_copy
witness_close

[options]
mode bmc
insert: depth 86
drain: depth 80
stalls: depth 68
witness_move: depth 140
witness_copy: depth 140
witness_close: depth 90

[engines]
abc bmc3

[script]
insert: read_slang -D FORMAL -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=0 ilx_pkg.sv ilx_em_pkg.sv ilx_em_hash.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
stalls: read_slang -D FORMAL -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=1 -G COMMANDS=2 -G REHASH=0 ilx_pkg.sv ilx_em_pkg.sv ilx_em_hash.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
drain: read_slang -D FORMAL -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=1 ilx_pkg.sv ilx_em_pkg.sv ilx_em_hash.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
witness_move: read_slang -D FORMAL -D WITNESS=3 -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=0 ilx_pkg.sv ilx_em_pkg.sv ilx_em_hash.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
witness_copy: read_slang -D FORMAL -D WITNESS=11 -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=1 ilx_pkg.sv ilx_em_pkg.sv ilx_em_hash.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
witness_close: read_slang -D FORMAL -D WITNESS=12 -U SYNTHESIS --no-implicit-memories --top em_upd_fv -G STALLS=0 -G REHASH=1 ilx_pkg.sv ilx_em_pkg.sv ilx_em_hash.sv ilx_em_upd_move.sv ilx_em_upd_search.sv ilx_em_upd_drain.sv ilx_em_upd_flush.sv ilx_em_upd.sv ilx_em_set_chk.sv em_upd_fv.sv
prep -top em_upd_fv
flatten
# data flops without reset start at 0 so that the reset state folds to constants
setundef -zero -init w:u_upd.* w:u_hash.*

[files]
../rtl/common/ilx_pkg.sv
../rtl/em/ilx_em_pkg.sv
../rtl/em/ilx_em_hash.sv
../rtl/em/ilx_em_upd_move.sv
../rtl/em/ilx_em_upd_search.sv
../rtl/em/ilx_em_upd_drain.sv
../rtl/em/ilx_em_upd_flush.sv
../rtl/em/ilx_em_upd.sv
../rtl/checkers/ilx_em_set_chk.sv
em_upd_fv.sv
