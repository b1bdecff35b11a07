# ilx_lpm_upd unit test against behavioural neighbours.
TOP := tb_lpm_upd
RTL := ilx_pkg ilx_lpm_upd_pkg ilx_lpm_upd_plan ilx_lpm_upd_pools ilx_lpm_upd_probe \
       ilx_lpm_upd_ctrl ilx_lpm_upd_node_copy ilx_lpm_upd_result_copy ilx_lpm_upd_walk \
       ilx_lpm_upd_scratch ilx_lpm_upd \
       checkers/ilx_lpm_upd_chk
TB := tb_lpm_upd.sv
TB_DEPS := tb_lpm_upd_tests.svh
# Waivers: the models leave fields unread, use plain blocking code and narrow or widen
# integer arithmetic; ilx_pkg constants go partly unused; several modules in one file;
# assertions sample the asynchronous reset in their disable clause. Other warnings are
# fatal. The model loops over whole banks are kept rolled (UNROLL) to compile fast.
WARN := -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
        -Wno-BLKSEQ -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-VARHIDDEN
UNROLL := 16
# Its run is among the longest of the units (and runs again for each of its mutants).
CXX_OPT := OPT_FAST=-Os OPT_SLOW=-O0 OPT_GLOBAL=-O0
# At -Os, gcc's RTL global CSE and code hoisting took a third of the compile of the largest
# per-cycle files; the binary runs about as fast without them.
CXX_FLAGS := -fno-gcse
# Built and run without random initial values or X assignments.
XFLAGS :=
RUN_ARGS = +seed=$(SEED)
include ../unit.mk
