# The ilx_acl_pipe unit test at 8 rules per bucket only and with fewer keys per phase:
# its quick form for the mutant runs (dv/unit/acl_pipe runs both widths at 6000 keys).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/mutants/acl_pipe_short
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1
KEYS      ?= 1500

.PHONY: run clean
run:
	$(MAKE) -C $(REPO_ROOT)/dv/unit/acl_pipe BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) \
	  VERILATOR="$(VERILATOR) -GKEYS_PER_PHASE=$(KEYS)" $(BUILD_DIR)/rpb8/Vtb_acl_pipe
	$(BUILD_DIR)/rpb8/Vtb_acl_pipe +verilator+seed+$(SEED) +verilator+rand+reset+2

clean:
	rm -rf $(BUILD_DIR)
