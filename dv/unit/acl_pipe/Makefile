# ilx_acl_pipe unit test (Verilator, assertions on), at 8 and 4 rules per bucket.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/acl_pipe
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1

MODELS := $(REPO_ROOT)/dv/models/ilx_sram_fault_pkg.sv \
          $(filter-out %/ilx_sram_fault_pkg.sv,$(wildcard $(REPO_ROOT)/dv/models/*.sv))

RTL := $(REPO_ROOT)/rtl/ilx_pkg.sv \
       $(REPO_ROOT)/rtl/ilx_secded_pkg.sv \
       $(REPO_ROOT)/rtl/ilx_ram_pkg.sv \
       $(MODELS) \
       $(REPO_ROOT)/rtl/ilx_secded_enc.sv \
       $(REPO_ROOT)/rtl/ilx_secded_syn.sv \
       $(REPO_ROOT)/rtl/ilx_secded_cor.sv \
       $(REPO_ROOT)/rtl/ilx_ram_sp_ecc.sv \
       $(REPO_ROOT)/rtl/ilx_acl_pipe_pkg.sv \
       $(REPO_ROOT)/rtl/ilx_acl_rule_match.sv \
       $(REPO_ROOT)/rtl/ilx_acl_prio_sel.sv \
       $(REPO_ROOT)/rtl/ilx_acl_cut_stage.sv \
       $(REPO_ROOT)/rtl/ilx_acl_bucket.sv \
       $(REPO_ROOT)/rtl/ilx_acl_pipe.sv \
       $(REPO_ROOT)/rtl/checkers/ilx_acl_bucket_chk.sv \
       $(REPO_ROOT)/rtl/checkers/ilx_acl_pipe_chk.sv

TB := tb_acl_pipe.sv
TB_DEPS := $(TB) acl_tree_model.svh

# Random initial state of flops and RAMs (+verilator+rand+reset+2). Compile
# time dominates the run, so the model is built without optimization.
VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
          -j $(JOBS) --build-jobs $(JOBS) -CFLAGS -O0 \
          --top-module tb_acl_pipe -I$(CURDIR)

.PHONY: run clean
run: $(BUILD_DIR)/rpb8/Vtb_acl_pipe $(BUILD_DIR)/rpb4/Vtb_acl_pipe
	$(BUILD_DIR)/rpb8/Vtb_acl_pipe +verilator+seed+$(SEED) +verilator+rand+reset+2
	$(BUILD_DIR)/rpb4/Vtb_acl_pipe +verilator+seed+$(SEED) +verilator+rand+reset+2

$(BUILD_DIR)/rpb%/Vtb_acl_pipe: $(RTL) $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(VFLAGS) -GRULES_PER_BUCKET=$* --Mdir $(dir $@) -o Vtb_acl_pipe $(RTL) $(TB) \
	  > $(dir $@)/verilate.log 2>&1 || (cat $(dir $@)/verilate.log; exit 1)

clean:
	rm -rf $(BUILD_DIR)
