# ilx_commit reserved-slot ratio clamp test (Verilator).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/commit_clamp
VERILATOR ?= verilator
JOBS      ?= 2

MODELS := $(wildcard $(REPO_ROOT)/dv/models/*.sv)
RTL := $(REPO_ROOT)/rtl/ilx_pkg.sv \
       $(REPO_ROOT)/rtl/ilx_secded_pkg.sv \
       $(REPO_ROOT)/rtl/ilx_ram_pkg.sv \
       $(REPO_ROOT)/dv/models/ilx_sram_fault_pkg.sv \
       $(filter-out %/ilx_sram_fault_pkg.sv,$(MODELS)) \
       $(REPO_ROOT)/rtl/ilx_secded_enc.sv \
       $(REPO_ROOT)/rtl/ilx_secded_syn.sv \
       $(REPO_ROOT)/rtl/ilx_secded_cor.sv \
       $(REPO_ROOT)/rtl/ilx_ram_1r1w.sv \
       $(REPO_ROOT)/rtl/ilx_regs_rr_arb.sv \
       $(REPO_ROOT)/rtl/ilx_commit_rule_stage.sv \
       $(REPO_ROOT)/rtl/ilx_commit_stage.sv \
       $(REPO_ROOT)/rtl/ilx_commit.sv \
       $(REPO_ROOT)/rtl/checkers/ilx_commit_chk.sv \
       $(REPO_ROOT)/rtl/checkers/ilx_commit_rule_stage_chk.sv

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          -j $(JOBS) --build-jobs $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --top-module tb_commit_clamp --Mdir $(BUILD_DIR) -o Vtb_commit_clamp

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_commit_clamp
	$(BUILD_DIR)/Vtb_commit_clamp +verilator+seed+1 +verilator+rand+reset+2

$(BUILD_DIR)/Vtb_commit_clamp: $(RTL) tb_commit_clamp.sv
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VFLAGS) $(RTL) tb_commit_clamp.sv

clean:
	rm -rf $(BUILD_DIR)
