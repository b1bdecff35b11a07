# ilx_em_upd unit test through its ports: behavioral way pipe and hash unit, reference model.
# One process per build runs every test from reset in turn; TEST=<name> runs one.
TOP := tb_em_upd
RTL := ilx_pkg em/ilx_em_pkg em/ilx_em_upd* checkers/ilx_em_upd*
TB := ../../em/ilx_em_hash_model_pkg.sv tb_em_upd_pkg.sv tb_em_upd.sv
TB_DEPS := tb_em_upd_tests.svh ../../em/tb/ilx_em_ref_model.svh ../../em/tb/ilx_em_tb_util.svh \
           ../../em/tb/ilx_em_tb_defs.svh
# Testbench code: lint and style warnings are not reported (the design's lint is its own).
WARN := -Wno-fatal -Wno-lint -Wno-style
# rows1k: the top level's smallest build; small: a 16-row search on a 64-row table, where
# tables fill to TABLE_FULL and drains fail within a few hundred commands.
BUILDS := rows1k small
PARAMS_rows1k := -GEM_ROWS=1024 -GEM_SEARCH=128
PARAMS_small := -GEM_ROWS=64 -GEM_SEARCH=16
# Loops over banks and tests stay rolled: unrolled they made one 44 MB C++ file.
UNROLL := 1
RUN_ARGS = +verilator+seed+$(SEED) +verilator+rand+reset+2 $(if $(TEST),+test=$(TEST))
include ../unit.mk
