# ilx_key unit test: output credits against a testbench count.
TOP := tb_key_credit
RTL := ilx_pkg ilx_key checkers/ilx_key_chk
TB := tb_key_credit.sv
WARN := -Wno-fatal -Wno-lint -Wno-style
include ../unit.mk
