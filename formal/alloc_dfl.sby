# Deferred-free list: no entry released while a key older than its epoch is in
# flight, FIFO order (k-induction at 4 and 32 entries); release bound at 4
# entries, bounded: 28 cycles from reset.
[tasks]
safety4
safety32
progress4

[options]
safety4: mode prove
safety4: depth 8
safety32: mode prove
safety32: depth 8
progress4: mode bmc
progress4: depth 28

[engines]
safety4: smtbmc bitwuzla
safety32: smtbmc bitwuzla
progress4: smtbmc bitwuzla

[script]
safety4: read_slang -D FORMAL --top alloc_dfl_fv -G DEPTH=4 ilx_pkg.sv ilx_alloc_dfl.sv alloc_dfl_fv.sv
safety32: read_slang -D FORMAL --top alloc_dfl_fv -G DEPTH=32 ilx_pkg.sv ilx_alloc_dfl.sv alloc_dfl_fv.sv
progress4: read_slang -D FORMAL -D PROGRESS --top alloc_dfl_fv -G DEPTH=4 ilx_pkg.sv ilx_alloc_dfl.sv alloc_dfl_fv.sv
prep -top alloc_dfl_fv

[files]
../rtl/common/ilx_pkg.sv
../rtl/ilx_alloc_dfl.sv
alloc_dfl_fv.sv
