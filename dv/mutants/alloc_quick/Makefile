# The ilx_alloc unit test built with unoptimised C++: its quick form for the mutant runs,
# where the C++ build, not the simulation, takes most of the time.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/mutants/alloc_quick
VERILATOR ?= verilator
JOBS      ?=

.PHONY: run clean
run:
	$(MAKE) -C $(REPO_ROOT)/dv/unit/alloc run BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) \
	  VERILATOR="$(VERILATOR) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"

clean:
	rm -rf $(BUILD_DIR)
