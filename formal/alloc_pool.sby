# ilx_alloc_pool at two superblocks, with map words turning unreadable and
# rebuilds: exclusive ownership, exact frees, claims of free blocks only, no
# pick or write of a superblock out of use, reset map after a rebuild, OOM only
# when full, fixed latency, accept bound (k-induction); free-word conservation
# (counting, bounded: 24 cycles from reset with alloc, free, release and check;
# 18 cycles with claims, map errors and rebuilds too); reachability of the error
# and rebuild paths (cover, 40 cycles). An ACL pool (no scratch, repairs in
# place of rebuilds, FREE_WORDS over superblocks in use): allocs only in use,
# claims only under an open repair, ALLOC_ECC exactly for a superblock left out
# of it, repair counts, conservation (bounded: 20 cycles); reachability of a
# claim, a claim reading an unreadable word, a claim into a superblock already
# left out and an end returning part of a superblock (cover, 60 cycles).
[tasks]
scratch bitwuzla
noscratch bitwuzla
count bitwuzla
count_errors
cover
acl
acl_cover

[options]
scratch: mode prove
scratch: depth 2
noscratch: mode prove
noscratch: depth 2
count: mode bmc
count: depth 24
count_errors: mode bmc
count_errors: depth 18
cover: mode cover
cover: depth 40
acl: mode bmc
acl: depth 20
acl_cover: mode cover
acl_cover: depth 60

# Solvers by measured CPU: bitwuzla takes less than half of yices' on the two inductions
# and the 24-cycle count, yices about a tenth less on count_errors and acl; on the covers
# bitwuzla stalls writing the traces.
[engines]
bitwuzla: smtbmc bitwuzla
~bitwuzla: smtbmc yices

[script]
scratch: read_slang -D FORMAL --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=1 -G SCRATCH_BASE=96 -G SCRATCH_ORDER=5 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool_sb.sv ilx_alloc_pool.sv alloc_pool_fv.sv
noscratch: read_slang -D FORMAL --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=0 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool_sb.sv ilx_alloc_pool.sv alloc_pool_fv.sv
count: read_slang -D FORMAL -D COUNT -D BASIC_OPS --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=1 -G SCRATCH_BASE=96 -G SCRATCH_ORDER=5 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool_sb.sv ilx_alloc_pool.sv alloc_pool_fv.sv
count_errors: read_slang -D FORMAL -D COUNT --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=1 -G SCRATCH_BASE=96 -G SCRATCH_ORDER=5 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool_sb.sv ilx_alloc_pool.sv alloc_pool_fv.sv
cover: read_slang -D FORMAL -D COVER --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=1 -G SCRATCH_BASE=96 -G SCRATCH_ORDER=5 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool_sb.sv ilx_alloc_pool.sv alloc_pool_fv.sv
acl: read_slang -D FORMAL -D COUNT --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=0 -G ACL_EN=1 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool_sb.sv ilx_alloc_pool.sv alloc_pool_fv.sv
acl_cover: read_slang -D FORMAL -D COUNT -D COVER --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=0 -G ACL_EN=1 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool_sb.sv ilx_alloc_pool.sv alloc_pool_fv.sv
prep -top alloc_pool_fv

[files]
../rtl/common/ilx_pkg.sv
../rtl/common/ilx_secded_pkg.sv
../rtl/ilx_alloc_pkg.sv
../rtl/common/ilx_secded_cor.sv
../rtl/ilx_alloc_pool_sb.sv
../rtl/ilx_alloc_pool.sv
alloc_pool_fv.sv
