# ilx_commit reserved-slot ratio clamp test.
TOP := tb_commit_clamp
RTL := ilx_pkg ilx_secded_pkg ilx_ram_pkg ilx_secded_enc ilx_secded_syn ilx_secded_cor \
       ilx_ram_1r1w ilx_regs_rr_arb ilx_commit_rule_stage ilx_commit_stage ilx_slot_gen ilx_commit \
       checkers/ilx_commit_chk checkers/ilx_commit_rule_stage_chk checkers/ilx_slot_gen_chk
MODELS := *.sv
TB := tb_commit_clamp.sv
WARN := -Wno-fatal -Wno-lint -Wno-style
include ../unit.mk
