# Lookup pipe unit test (Verilator): small build with the full test, then a
# default-size build smoke.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/lpm_pipe
VERILATOR ?= verilator
JOBS ?= 2
SEED ?= 1

RTL := $(REPO_ROOT)/rtl
SOURCES := $(RTL)/ilx_pkg.sv \
           $(RTL)/ilx_secded_pkg.sv \
           $(RTL)/ilx_ram_pkg.sv \
           $(RTL)/ilx_lpm_pkg.sv \
           $(REPO_ROOT)/dv/models/ilx_sram_fault_pkg.sv \
           $(REPO_ROOT)/dv/models/ilx_sram_sp_model.sv \
           $(wildcard $(REPO_ROOT)/dv/models/fakeram7_*.sv) \
           $(RTL)/ilx_secded_enc.sv \
           $(RTL)/ilx_secded_syn.sv \
           $(RTL)/ilx_secded_cor.sv \
           $(RTL)/ilx_ram_sp_ecc.sv \
           $(RTL)/ilx_ecc_evt_reg.sv \
           $(RTL)/ilx_lpm_vrf_stage.sv \
           $(RTL)/ilx_lpm_node_stage.sv \
           $(RTL)/ilx_lpm_result_stage.sv \
           $(RTL)/ilx_lpm_pipe.sv \
           $(RTL)/checkers/ilx_lpm_pipe_chk.sv \
           lpm_model_pkg.sv \
           tb_lpm_pipe.sv

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -x-assign unique \
          -x-initial unique -j $(JOBS) --build-jobs $(JOBS) --top-module tb_lpm_pipe

.PHONY: run small smoke clean
run: small smoke

small: $(BUILD_DIR)/small/Vtb_lpm_pipe
	$< +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

smoke: $(BUILD_DIR)/full/Vtb_lpm_pipe
	$< +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD_DIR)/small/Vtb_lpm_pipe: $(SOURCES)
	mkdir -p $(BUILD_DIR)/small
	$(VERILATOR) $(VFLAGS) -GVRF_COUNT=64 -GNODE_DEPTH=1024 -GRESULT_DEPTH=4096 \
	  --Mdir $(BUILD_DIR)/small -o Vtb_lpm_pipe $(SOURCES)

$(BUILD_DIR)/full/Vtb_lpm_pipe: $(SOURCES)
	mkdir -p $(BUILD_DIR)/full
	$(VERILATOR) $(VFLAGS) -GVRF_COUNT=4096 -GNODE_DEPTH=16384 -GRESULT_DEPTH=98304 \
	  -GKEYS_PER_PHASE=1500 -GSMOKE=1 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --Mdir $(BUILD_DIR)/full -o Vtb_lpm_pipe $(SOURCES)

clean:
	rm -rf $(BUILD_DIR)
