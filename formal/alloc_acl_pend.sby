# Pending ACL free slots beside the ACL deferred-free list, with the check flow and abstract
# pools: no accepted free overlaps a pending block, a free is refused exactly while its
# block is pending, a push takes a free slot, each slot clears at its own entry's release
# and no other, slots one to one with the list's entries and the releases in flight, room
# back within a release (k-induction: 4 entries and 2 pools, and the shipped 16 entries and
# 7 pools at the pool's 9-cycle release); reachability of a refused free, a block freed
# again after its release and the longest room wait (cover, 20 cycles).
[tasks]
prove4
prove16
cover4

[options]
prove4: mode prove
prove4: depth 4
prove16: mode prove
prove16: depth 4
cover4: mode cover
cover4: depth 20

[engines]
smtbmc bitwuzla

[script]
prove4: read_slang -D FORMAL --top alloc_acl_pend_fv -G DEPTH=4 -G NUM_REL=2 ilx_pkg.sv ilx_alloc_pkg.sv ilx_alloc_dfl.sv ilx_alloc_acl_pend.sv alloc_acl_pend_fv.sv
prove16: read_slang -D FORMAL --top alloc_acl_pend_fv -G DEPTH=16 -G NUM_REL=7 -G REL_BOUND=9 ilx_pkg.sv ilx_alloc_pkg.sv ilx_alloc_dfl.sv ilx_alloc_acl_pend.sv alloc_acl_pend_fv.sv
cover4: read_slang -D FORMAL -D COVER --top alloc_acl_pend_fv -G DEPTH=4 -G NUM_REL=2 ilx_pkg.sv ilx_alloc_pkg.sv ilx_alloc_dfl.sv ilx_alloc_acl_pend.sv alloc_acl_pend_fv.sv
prep -top alloc_acl_pend_fv

[files]
../rtl/common/ilx_pkg.sv
../rtl/ilx_alloc_pkg.sv
../rtl/ilx_alloc_dfl.sv
../rtl/ilx_alloc_acl_pend.sv
alloc_acl_pend_fv.sv
