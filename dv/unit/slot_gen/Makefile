# ilx_slot_gen unit test: own counter and phase input against a testbench schedule model.
TOP := tb_slot_gen
RTL := ilx_pkg ilx_slot_gen checkers/ilx_slot_gen_chk
TB := tb_slot_gen.sv
# Testbench code: lint and style warnings are not reported (the design's lint is its own).
WARN := -Wno-fatal -Wno-lint -Wno-style
include ../unit.mk
