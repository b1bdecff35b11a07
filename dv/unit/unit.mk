# Shared rules of the unit tests: a unit's Makefile sets TOP, RTL, MODELS, TB and its
# waivers, then includes this file. Verilator builds with assertions and line and user
# coverage, one binary per entry of BUILDS; `make run` runs each binary once.
#
# Per unit:  TOP         testbench top module
#            RTL         files under rtl/ without .sv (a * takes every match), any order
#                        but packages first among themselves
#            MODELS      SRAM models under dv/models/ (globs); the fault package comes first
#            TB, TB_DEPS testbench sources and includes in the unit's directory
#            WARN        warning options, each waiver with its reason (EXTRA_WARN: more of
#                        them from the command line, as the mutant runs make warnings non-fatal)
#            XFLAGS      X handling (default: random initial values and X assignments)
#            BUILDS      build names (default: main); PARAMS_<build> its extra options
#            RUN_ARGS    simulator arguments (default: fixed seed, random reset values)
#            CXX_OPT     C++ optimisation (default: none, as most unit runs take seconds)
#            CXX_FLAGS   further C++ options for every file
#            UNROLL      Verilator's loop unroll limit, passes (default: Verilator's, 64)
# Sources are named relative to the unit's directory, so that a copy of the repository
# (a mutant) generates the same C++ and the compiler cache can serve it.

REPO_ROOT := ../../..
BUILD_DIR ?= $(abspath $(REPO_ROOT))/build/unit/$(notdir $(CURDIR))
VERILATOR ?= verilator
SEED ?= 1
# C++ jobs per build; empty: the build takes free job slots of the calling make (-jN).
JOBS ?=
BUILDS ?= main
XFLAGS ?= --x-initial unique --x-assign unique
RUN_ARGS ?= +verilator+seed+$(SEED) +verilator+rand+reset+2
COVERAGE_FLAGS ?= --coverage-line --coverage-user
# Unit runs take seconds, so their C++ is not optimised; the runtime library (OPT_GLOBAL)
# is at -O0 in every unit build, so that ccache compiles it once for them (the top-level
# builds keep it at -O2).
CXX_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
# Every C++ file loads the model's precompiled header (about 100 MB), so the files are
# compiled in 4 groups: the allocator's in 15 compiler runs, not 75.
OUTPUT_GROUPS ?= 4

# A name is looked up in rtl/, rtl/common/ (shared by both blocks) and rtl/em/.
RTL_DIRS := rtl rtl/common rtl/em
rtl_file = $(if $(findstring *,$1),$(wildcard $(foreach d,$(RTL_DIRS),$(REPO_ROOT)/$d/$1.sv)),$(or $(firstword $(wildcard $(foreach d,$(RTL_DIRS),$(REPO_ROOT)/$d/$1.sv))),$(REPO_ROOT)/rtl/$1.sv))
RTL_FILES := $(foreach f,$(RTL),$(call rtl_file,$f))
FAULT_PKG := $(REPO_ROOT)/dv/models/ilx_sram_fault_pkg.sv
MODEL_FILES := $(if $(MODELS),$(FAULT_PKG) \
                 $(filter-out $(FAULT_PKG),$(wildcard $(addprefix $(REPO_ROOT)/dv/models/,$(MODELS)))))
SOURCES := ../coverage_off.vlt $(filter %_pkg.sv,$(RTL_FILES)) $(MODEL_FILES) $(filter-out %_pkg.sv,$(RTL_FILES)) $(TB)

VFLAGS := --binary --timing --assert $(XFLAGS) $(COVERAGE_FLAGS) $(WARN) $(EXTRA_WARN) \
          $(if $(UNROLL),--unroll-count $(UNROLL)) $(addprefix -MAKEFLAGS ,$(CXX_OPT)) \
          $(addprefix -CFLAGS ,$(CXX_FLAGS)) --output-groups $(OUTPUT_GROUPS) $(EXTRA_VFLAGS) \
          $(if $(JOBS),-j $(JOBS) --build-jobs $(JOBS)) --top-module $(TOP)

bin_of = $(BUILD_DIR)/$1/V$(TOP)

.PHONY: run build builds clean $(addprefix run.,$(BUILDS)) $(addprefix build.,$(BUILDS))
run: $(addprefix run.,$(BUILDS))
build: $(foreach b,$(BUILDS),$(call bin_of,$b))
builds:
	@echo $(BUILDS)

# A build's options are kept in a file that changes only when they do, so a changed
# option rebuilds the binary.
define build_rule
$(shell mkdir -p $(BUILD_DIR)/$1 && \
  (echo '$(VERILATOR) $(VFLAGS) $(PARAMS_$1)' | cmp -s - $(BUILD_DIR)/$1/flags || \
   echo '$(VERILATOR) $(VFLAGS) $(PARAMS_$1)' > $(BUILD_DIR)/$1/flags))
$(call bin_of,$1): $(SOURCES) $(TB_DEPS) $(BUILD_DIR)/$1/flags
	+@$(VERILATOR) $(VFLAGS) $(PARAMS_$1) --Mdir $(BUILD_DIR)/$1 -o V$(TOP) $(SOURCES) \
	  > $(BUILD_DIR)/$1/build.log 2>&1 || { cat $(BUILD_DIR)/$1/build.log; exit 1; }

build.$1: $(call bin_of,$1)
run.$1: $(call bin_of,$1)
	$(call bin_of,$1) $(RUN_ARGS) +verilator+coverage+file+$(BUILD_DIR)/$1/coverage.dat
endef
$(foreach b,$(BUILDS),$(eval $(call build_rule,$b)))

clean:
	rm -rf $(BUILD_DIR)
