# ilx_fifo unit test (Verilator, assertions on, random initial state).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/fifo
VERILATOR ?= verilator
JOBS ?= 2
SEED ?= 1

MODELS := $(wildcard $(REPO_ROOT)/dv/models/*.sv)
SOURCES := $(REPO_ROOT)/rtl/ilx_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_secded_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_ram_pkg.sv \
           $(REPO_ROOT)/dv/models/ilx_sram_fault_pkg.sv \
           $(filter-out %/ilx_sram_fault_pkg.sv,$(MODELS)) \
           $(REPO_ROOT)/rtl/ilx_secded_enc.sv \
           $(REPO_ROOT)/rtl/ilx_secded_syn.sv \
           $(REPO_ROOT)/rtl/ilx_secded_cor.sv \
           $(REPO_ROOT)/rtl/ilx_ram_1r1w.sv \
           $(REPO_ROOT)/rtl/ilx_fifo.sv \
           $(REPO_ROOT)/rtl/checkers/ilx_fifo_chk.sv \
           tb_fifo_cfg.sv \
           tb_fifo.sv

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_fifo
	$(BUILD_DIR)/Vtb_fifo +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD_DIR)/Vtb_fifo: $(SOURCES)
	$(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -j $(JOBS) --build-jobs $(JOBS) --top-module tb_fifo --Mdir $(BUILD_DIR) -o Vtb_fifo \
	  $(SOURCES)

clean:
	rm -rf $(BUILD_DIR)
