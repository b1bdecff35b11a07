# ilx_em_hash unit test at 1K and 16K rows, through the unit's ports only.
TOP := tb_em_hash
RTL := ilx_pkg em/ilx_em_pkg em/ilx_em_hash* checkers/ilx_em_hash_chk*
TB := ../../em/ilx_em_hash_model_pkg.sv tb_em_hash.sv
# Testbench code: lint and style warnings are not reported (the design's lint is its own).
WARN := -Wno-fatal -Wno-lint -Wno-style
BUILDS := rows1k rows16k
PARAMS_rows1k := -GEM_ROWS=1024
PARAMS_rows16k := -GEM_ROWS=16384
include ../unit.mk
