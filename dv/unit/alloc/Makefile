# ilx_alloc unit test.
TOP := tb_alloc
RTL := ilx_pkg ilx_secded_pkg ilx_alloc_pkg ilx_ram_pkg ilx_ram_sp_ecc ilx_secded_enc \
       ilx_secded_syn ilx_secded_cor ilx_alloc_dfl ilx_alloc_acl_pend ilx_alloc_pool_sb ilx_alloc_pool ilx_alloc \
       checkers/ilx_alloc*_chk
MODELS := *.sv
TB := tb_alloc.sv
TB_DEPS := alloc_model.svh alloc_tests.svh
# Waivers: the testbench does integer arithmetic on narrower port fields (WIDTHEXPAND) and
# leaves signals unread (UNUSEDSIGNAL); one file holds several modules (DECLFILENAME);
# ilx_pkg constants go partly unused (UNUSEDPARAM).
WARN := -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND
# Loops of more than 8 passes stay rolled (64-word map loops in the allocator functions): a
# third less build CPU for a third more run time.
UNROLL := 8
include ../unit.mk
