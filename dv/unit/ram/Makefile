# ilx_ram_sp_ecc and ilx_ram_1r1w unit test (Verilator, random initial state).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/ram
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
           $(REPO_ROOT)/rtl/ilx_ram_sp_ecc.sv \
           $(REPO_ROOT)/rtl/ilx_ram_1r1w.sv \
           tb_ram_cfg.sv \
           tb_ram_1r1w_cfg.sv \
           tb_ram.sv

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_ram
	$(BUILD_DIR)/Vtb_ram +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD_DIR)/Vtb_ram: $(SOURCES)
	$(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  -j $(JOBS) --build-jobs $(JOBS) --top-module tb_ram --Mdir $(BUILD_DIR) -o Vtb_ram \
	  $(SOURCES)

clean:
	rm -rf $(BUILD_DIR)
