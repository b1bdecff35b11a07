# Route engine scratch tracking: scratch busy while a key older than its
# move-out epoch is in flight, free the cycle after (k-induction, 4 pools).
[tasks]
prove4

[options]
prove4: mode prove
prove4: depth 8

[engines]
prove4: smtbmc bitwuzla

[script]
prove4: read_slang -D FORMAL --top upd_scratch_fv -G POOLS=4 ilx_pkg.sv ilx_lpm_upd_scratch.sv upd_scratch_fv.sv
prep -top upd_scratch_fv

[files]
../rtl/common/ilx_pkg.sv
../rtl/ilx_lpm_upd_scratch.sv
upd_scratch_fv.sv
