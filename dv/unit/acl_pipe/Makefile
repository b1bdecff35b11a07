# ilx_acl_pipe unit test at 8 and 4 rules per bucket.
TOP := tb_acl_pipe
RTL := ilx_pkg ilx_secded_pkg ilx_ram_pkg ilx_acl_pipe_pkg ilx_secded_enc ilx_secded_syn \
       ilx_secded_cor ilx_ram_sp_ecc ilx_acl_rule_match ilx_acl_prio_sel ilx_acl_cut_stage \
       ilx_acl_bucket ilx_acl_pipe checkers/ilx_acl_pipe_chk \
       checkers/ilx_acl_bucket_chk
MODELS := *.sv
TB := tb_acl_pipe.sv
TB_DEPS := acl_tree_model.svh
WARN := -Wno-fatal
BUILDS := rpb8 rpb4
PARAMS_rpb8 := -GRULES_PER_BUCKET=8
PARAMS_rpb4 := -GRULES_PER_BUCKET=4
# Loops of more than 8 passes stay rolled (the testbench's table builders): an eighth less
# build CPU, the same run time.
UNROLL := 8
# Per-cycle code at -O1: at -O0 its two runs took 81 and 59 CPU s, at -O1 7 and 4, for 55
# more of build.
CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0
include ../unit.mk
