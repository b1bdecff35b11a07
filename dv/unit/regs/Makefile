# ilx_regs unit test (Verilator, assertions on, random initial state); the
# DPI-C side includes the C register header.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/regs
VERILATOR ?= verilator
JOBS ?= 2
SEED ?= 1

# Only the register-file macros (the command FIFO) have models here.
MODELS := $(wildcard $(REPO_ROOT)/dv/models/fakeregfile_*.sv) \
          $(REPO_ROOT)/dv/models/ilx_sram_1r1w_model.sv
SOURCES := $(REPO_ROOT)/rtl/ilx_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_secded_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_ram_pkg.sv \
           $(REPO_ROOT)/dv/models/ilx_sram_fault_pkg.sv \
           $(MODELS) \
           $(REPO_ROOT)/rtl/ilx_secded_enc.sv \
           $(REPO_ROOT)/rtl/ilx_secded_syn.sv \
           $(REPO_ROOT)/rtl/ilx_secded_cor.sv \
           $(REPO_ROOT)/rtl/ilx_ram_1r1w.sv \
           $(REPO_ROOT)/rtl/ilx_fifo.sv \
           $(REPO_ROOT)/rtl/ilx_regs_queue.sv \
           $(REPO_ROOT)/rtl/ilx_regs_rr_arb.sv \
           $(REPO_ROOT)/rtl/ilx_regs_framer.sv \
           $(REPO_ROOT)/rtl/ilx_regs_cpl_merge.sv \
           $(REPO_ROOT)/rtl/ilx_regs_ecc_log.sv \
           $(REPO_ROOT)/rtl/ilx_regs_counters.sv \
           $(REPO_ROOT)/rtl/ilx_regs_apb.sv \
           $(REPO_ROOT)/rtl/ilx_regs.sv \
           $(REPO_ROOT)/rtl/checkers/ilx_regs_chk.sv \
           tb_regs.sv
DPI := regs_hdr_dpi.c

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_regs
	$(BUILD_DIR)/Vtb_regs +verilator+seed+$(SEED) +verilator+rand+reset+2

# The test reads and sets a few unit internals by hierarchical name. The
# simulation is short, so the C++ is built with little optimization.
$(BUILD_DIR)/Vtb_regs: $(SOURCES) $(DPI) tb_regs_tests.svh $(REPO_ROOT)/sw/ilx_regs.h
	$(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -j $(JOBS) --build-jobs $(JOBS) --top-module tb_regs --Mdir $(BUILD_DIR) -o Vtb_regs \
	  -CFLAGS -I$(REPO_ROOT)/sw -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  $(SOURCES) $(abspath $(DPI))

clean:
	rm -rf $(BUILD_DIR)
