# ilx_alloc unit test (Verilator, assertions on, random initial state). Waivers:
# the testbench does integer arithmetic on narrower port fields (WIDTHEXPAND),
# leaves tb signals unread (UNUSEDSIGNAL).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/alloc
VERILATOR ?= verilator
JOBS ?= 2
SEED ?= 1
RAM_SOURCES ?= $(REPO_ROOT)/rtl/ilx_ram_pkg.sv \
               $(REPO_ROOT)/dv/models/ilx_sram_fault_pkg.sv \
               $(filter-out %/ilx_sram_fault_pkg.sv,$(wildcard $(REPO_ROOT)/dv/models/*.sv)) \
               $(REPO_ROOT)/rtl/ilx_ram_sp_ecc.sv

SOURCES := $(REPO_ROOT)/rtl/ilx_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_secded_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_alloc_pkg.sv \
           $(RAM_SOURCES) \
           $(REPO_ROOT)/rtl/ilx_secded_enc.sv \
           $(REPO_ROOT)/rtl/ilx_secded_syn.sv \
           $(REPO_ROOT)/rtl/ilx_secded_cor.sv \
           $(REPO_ROOT)/rtl/ilx_alloc_dfl.sv \
           $(REPO_ROOT)/rtl/ilx_alloc_pool.sv \
           $(REPO_ROOT)/rtl/ilx_alloc_pool_sb.sv \
           $(REPO_ROOT)/rtl/ilx_alloc.sv \
           $(wildcard $(REPO_ROOT)/rtl/checkers/ilx_alloc*_chk.sv) \
           tb_alloc.sv

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_alloc
	$(BUILD_DIR)/Vtb_alloc +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD_DIR)/Vtb_alloc: $(SOURCES) alloc_model.svh alloc_tests.svh
	$(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique \
	  -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND \
	  -j $(JOBS) --build-jobs $(JOBS) --top-module tb_alloc --Mdir $(BUILD_DIR) -o Vtb_alloc \
	  $(SOURCES)

clean:
	rm -rf $(BUILD_DIR)
