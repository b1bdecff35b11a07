# The ilx_acl_pipe unit test at 8 rules per bucket only and with fewer keys per phase:
# its quick form for the mutant runs (dv/unit/acl_pipe runs both widths at 6000 keys). The
# binary is built as make test builds it, so ccache serves every object the mutant leaves.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/mutants/acl_pipe_short
VERILATOR ?= verilator
JOBS      ?=
SEED      ?= 1
KEYS      ?= 1500

.PHONY: run clean
run:
	$(MAKE) -C $(REPO_ROOT)/dv/unit/acl_pipe run.rpb8 BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) SEED=$(SEED) \
	  RUN_ARGS="+verilator+seed+$(SEED) +verilator+rand+reset+2 +keys_per_phase=$(KEYS)"

clean:
	rm -rf $(BUILD_DIR)
