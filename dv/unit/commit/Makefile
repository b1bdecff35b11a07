# ilx_commit unit test, built with 8 and with 4 rules per bucket.
TOP := tb_commit
RTL := ilx_pkg ilx_secded_pkg ilx_ram_pkg ilx_secded_enc ilx_secded_syn ilx_secded_cor \
       ilx_ram_1r1w ilx_regs_rr_arb ilx_commit_rule_stage ilx_commit_stage ilx_slot_gen ilx_commit \
       checkers/ilx_commit_chk checkers/ilx_commit_rule_stage_chk checkers/ilx_slot_gen_chk
MODELS := *.sv
TB := tb_commit.sv
# Waivers: testbench signals are left unread, ilx_pkg constants partly unused, several
# modules in one file, and assertions sample the asynchronous reset synchronously in
# their disable clause. Other warnings are fatal.
WARN := -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET
BUILDS := rpb8 rpb4
PARAMS_rpb8 := -GRULES_PER_BUCKET=8
PARAMS_rpb4 := -GRULES_PER_BUCKET=4
# Loops of more than 8 passes stay rolled: a seventh less build CPU, the same run time.
UNROLL := 8
include ../unit.mk
