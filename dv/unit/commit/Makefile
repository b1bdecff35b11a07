# ilx_commit unit test (Verilator, assertions on, random initial state), built with 8
# and with 4 rules per bucket.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/commit
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1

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

# Testbench waivers: tb signals are left unread, and assertions sample the
# asynchronous reset synchronously in their disable clause.
VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          -j $(JOBS) --build-jobs $(JOBS) \
          -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
          --top-module tb_commit

.PHONY: run clean
run: $(BUILD_DIR)/rpb8/Vtb_commit $(BUILD_DIR)/rpb4/Vtb_commit
	$(BUILD_DIR)/rpb8/Vtb_commit +verilator+seed+$(SEED) +verilator+rand+reset+2
	$(BUILD_DIR)/rpb4/Vtb_commit +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD_DIR)/rpb%/Vtb_commit: $(RTL) tb_commit.sv
	mkdir -p $(BUILD_DIR)/rpb$*
	$(VERILATOR) $(VFLAGS) -GRULES_PER_BUCKET=$* --Mdir $(BUILD_DIR)/rpb$* -o Vtb_commit \
	  $(RTL) tb_commit.sv

clean:
	rm -rf $(BUILD_DIR)
