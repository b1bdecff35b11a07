# Reduced build taken through make pnr (and linted with the default build).
REDUCED_PARAMS := VRF_COUNT=64 NODE_DEPTH=1024 RESULT_DEPTH=2048 CUT_DEPTH=512 RULE_ROWS=256 \
                  RULES_PER_BUCKET=4
