# ilx_regs unit test; the DPI-C side includes the C register header.
TOP := tb_regs
RTL := ilx_pkg ilx_secded_pkg ilx_ram_pkg ilx_secded_enc ilx_secded_syn ilx_secded_cor \
       ilx_ram_1r1w ilx_fifo ilx_regs_queue ilx_cmd_intake ilx_regs_rr_arb ilx_cmd_framer ilx_regs_framer ilx_regs_cpl_merge \
       ilx_regs_ecc_log ilx_regs_counters ilx_regs_apb_core ilx_regs_apb ilx_regs checkers/ilx_regs_chk \
       checkers/ilx_cmd_intake_chk
# Only the register-file macros (the command FIFO) have models here.
MODELS := fakeregfile_*.sv ilx_sram_1r1w_model.sv
# The C file by absolute path (the generated makefile compiles it from the build folder).
TB := tb_regs.sv $(CURDIR)/regs_hdr_dpi.c
TB_DEPS = tb_regs_tests.svh $(REPO_ROOT)/sw/ilx_regs.h
WARN := -Wno-fatal
# The test reads and sets a few unit internals by hierarchical name.
include ../unit.mk
