# ilx_commit reserved-slot ratio clamp test.
TOP := tb_commit_clamp
RTL := ilx_pkg ilx_commit_stage ilx_commit checkers/ilx_commit_chk
TB := tb_commit_clamp.sv
WARN := -Wno-fatal -Wno-lint -Wno-style
include ../unit.mk
