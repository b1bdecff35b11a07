# The ilx_acl_pipe unit test at 8 rules per bucket only and with fewer keys per phase:
# its quick form for the mutant runs (dv/unit/acl_pipe runs both widths at 6000 keys).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/mutants/acl_pipe_short
VERILATOR ?= verilator
JOBS      ?=
SEED      ?= 1
KEYS      ?= 1500

.PHONY: run clean
run:
	$(MAKE) -C $(REPO_ROOT)/dv/unit/acl_pipe run.rpb8 BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) SEED=$(SEED) \
	  VERILATOR="$(VERILATOR) -GKEYS_PER_PHASE=$(KEYS)"

clean:
	rm -rf $(BUILD_DIR)
