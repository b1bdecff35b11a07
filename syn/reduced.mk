# Reduced build taken through make pnr (and linted with the default build).
REDUCED_PARAMS := VRF_COUNT=64 NODE_DEPTH=1024 RESULT_DEPTH=2048 CUT_DEPTH=512 RULE_ROWS=256 \
                  RULES_PER_BUCKET=4
# Exact-match block (ilx_em_top and its units) in make pnr: 1K rows, searches of 64 rows (at
# 128 the search unit is 44,967 cells). ilx_em_hash goes at 64 rows: at 1K it is 58,742
# cells; at 64 each of its 30 trees a port still takes all 142 key bits.
EM_REDUCED_PARAMS := EM_ROWS=1024 EM_SEARCH=64
EM_REDUCED_PARAMS_ilx_em_hash := EM_ROWS=64
