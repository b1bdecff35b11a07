# ilx_alloc_pool at two superblocks: exclusive ownership, exact frees, OOM only
# when full, fixed latency, accept bound (k-induction); free-word conservation
# (counting, bounded: 24 cycles from reset).
[tasks]
scratch
noscratch
count

[options]
scratch: mode prove
scratch: depth 2
noscratch: mode prove
noscratch: depth 2
count: mode bmc
count: depth 24

[engines]
smtbmc yices

[script]
scratch: read_slang -D FORMAL --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=1 -G SCRATCH_BASE=96 -G SCRATCH_ORDER=5 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool.sv alloc_pool_fv.sv
noscratch: read_slang -D FORMAL --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=0 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool.sv alloc_pool_fv.sv
count: read_slang -D FORMAL -D COUNT --top alloc_pool_fv -G DEPTH=128 -G SCRATCH_EN=1 -G SCRATCH_BASE=96 -G SCRATCH_ORDER=5 ilx_pkg.sv ilx_secded_pkg.sv ilx_alloc_pkg.sv ilx_secded_cor.sv ilx_alloc_pool.sv alloc_pool_fv.sv
prep -top alloc_pool_fv

[files]
../rtl/ilx_pkg.sv
../rtl/ilx_secded_pkg.sv
../rtl/ilx_alloc_pkg.sv
../rtl/ilx_secded_cor.sv
../rtl/ilx_alloc_pool.sv
alloc_pool_fv.sv
