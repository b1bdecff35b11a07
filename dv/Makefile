# Top-level simulation of ilx_top (Verilator): one binary per parameter build, one process
# per test run. `make run` runs every test and ends with "N passed, M failed".
# Sources are named relative to the working directory (run from dv/), so that a copy of the
# repository (a mutant) generates the same C++ and the compiler cache can serve it.
REPO := $(patsubst ./%,%,$(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD_DIR ?= $(abspath $(REPO))/build/dv
VERILATOR ?= verilator
# C++ jobs per build; empty: each build takes free job slots of make -jN.
JOBS ?=
TEST_TIMEOUT ?= 900
# RTL and SRAM models may come from another checkout (e.g. an exported commit).
RTL_ROOT ?= $(REPO)

# RTL: the shipped file list (paths from the repository root) when present, else every
# source with packages first.
RTL_F := $(RTL_ROOT)/rtl/ilx.f
RTL_PKGS := $(RTL_ROOT)/rtl/common/ilx_pkg.sv $(filter-out $(RTL_ROOT)/rtl/common/ilx_pkg.sv,$(wildcard $(RTL_ROOT)/rtl/common/*_pkg.sv $(RTL_ROOT)/rtl/*_pkg.sv))
RTL_LISTED := $(addprefix $(RTL_ROOT)/,$(filter %.sv,$(shell sed 's|//.*||' $(RTL_F) 2>/dev/null)))
RTL_SRCS := $(if $(wildcard $(RTL_F)),$(RTL_LISTED),$(RTL_PKGS) $(filter-out $(RTL_PKGS),$(wildcard $(RTL_ROOT)/rtl/common/*.sv $(RTL_ROOT)/rtl/*.sv)))
RTL_DEPS := $(wildcard $(RTL_ROOT)/rtl/*.sv $(RTL_ROOT)/rtl/common/*.sv $(RTL_ROOT)/rtl/checkers/*.sv $(RTL_F))
CHECKERS := $(if $(wildcard $(RTL_F)),,$(wildcard $(RTL_ROOT)/rtl/checkers/*.sv))
MODELS := $(filter %_pkg.sv,$(wildcard $(RTL_ROOT)/dv/models/*.sv)) \
          $(filter-out %_pkg.sv,$(wildcard $(RTL_ROOT)/dv/models/*.sv))

TB_DIR := $(REPO)/dv/tb
TB_SRCS := $(TB_DIR)/ilx_tb_if.sv $(TB_DIR)/ilx_tb_pkg.sv
TB_TOP := $(TB_DIR)/ilx_tb_top.sv $(wildcard $(TB_DIR)/ilx_tb_mon*.sv) $(TB_DIR)/ilx_tb_cover.sv
TB_DEPS := $(wildcard $(TB_DIR)/*.sv $(TB_DIR)/*.svh $(TB_DIR)/*.vlt)

# Route tests (this directory); other areas add EXTRA_TB_SRCS (their packages, compiled
# after ilx_tb_pkg), EXTRA_TEST_SRCS and EXTRA_TESTS.
ROUTE_TEST_SRCS := $(wildcard $(REPO)/dv/tests/route_*.sv)
TEST_SRCS = $(ROUTE_TEST_SRCS) $(EXTRA_TEST_SRCS)

# A run is <test> or <test>@<seed> (seed 1 when absent); BUILD_<test> picks its build.
ROUTE_TESTS := route_smoke route_cases_v4 route_cases_v6 route_stall_delete route_latency \
               route_grow64 route_exhaust route_exhaust_bank1 route_churn route_churn_r16 route_churn_r256 \
               route_reset route_flush_walk route_thrash route_reset@2 route_scratch_reuse \
               route_reclaim_root route_reclaim_deep route_reclaim_vrf route_reclaim_vrf_first \
               route_map_ecc route_map_ecc_result \
               route_reclaim_same_nh route_reclaim_same_nh@2 route_reclaim_insert_flip \
               route_reclaim_next_same_nh route_reclaim_next_new_nh route_reclaim_next_new_route \
               route_reclaim_next_delete route_reclaim_next_absent route_reclaim_next_flush \
               route_reclaim_next_same_nh_keys route_reclaim_next_new_nh_keys \
               route_reclaim_next_new_route_keys route_reclaim_next_delete_keys \
               route_reclaim_next_absent_keys route_reclaim_next_flush_keys \
               route_reclaim_random route_reclaim_random@2 route_reclaim_random_dense
TESTS ?= $(ROUTE_TESTS)
ALL_TESTS = $(TESTS) $(EXTRA_TESTS)
PERF_TESTS ?= route_perf
BUILD_route_perf := full
# The full table load and churn is 14.6M cycles (about 97 a route): 79 minutes on one core
# at about 3.1K cycles a second.
TIMEOUT_route_perf ?= 14400

# Other areas' suites (test lists, sources, builds).
include $(wildcard $(REPO)/dv/tests/*_suite.mk)

# Route-test helpers on top of the layout model (compiled after the other areas' packages).
ROUTE_TB_SRCS := $(TB_DIR)/ilx_route_tb.sv

# Builds: reduced tables for `make run`, default sizes for `make perf`.
BUILDS := small full
# `small` keeps the ACL memories at full size so that ACL tests share its binary.
DEFINES_small := ILX_VRF_COUNT=64 ILX_NODE_DEPTH=1024 ILX_RESULT_DEPTH=2048 \
                 ILX_CUT_DEPTH=4096 ILX_RULE_ROWS=1024 ILX_RULES_PER_BUCKET=8
DEFINES_full := ILX_VRF_COUNT=4096 ILX_NODE_DEPTH=16384 ILX_RESULT_DEPTH=98304 \
                ILX_CUT_DEPTH=4096 ILX_RULE_ROWS=1024 ILX_RULES_PER_BUCKET=8
# Allocator map words that can flip bits are macros, as at 2K words and up: the node16k
# build (dv/tests/param_suite.mk).
BUILD_route_map_ecc := node16k

# Init code (large constant tables) compiles unoptimised; the per-cycle code at -O1, and
# at -O2 in the full build (VOPT_<build> replaces VOPT_default); the runtime library at -O2
# (assertion control is called on every assertion: 15% of a run's time at -O0), the same in
# every build so that the compiler cache compiles it once. GCC's value numbering spends most
# of its time on Verilator's long functions in alias queries: capped at 100 a memory access,
# a per-cycle file compiles in a third of the time to the same code size, and runs as fast.
# The reduced builds carry line and user (test-plan cover point) coverage: each run writes
# <run>.dat beside its log, which `make coverage` merges; line points only in rtl/, less
# the checkers (dv/tb/coverage_off.vlt), as only those count. Every C++ file loads the model's
# precompiled header (about 170 MB, some 2 CPU s to load), so the C++ is compiled in 8
# groups: 27 compiler runs for the small build, where 24 groups left 77 (700 to 573 CPU s).
VFLAGS := --binary --timing --assert --timescale 1ps/1ps --top-module ilx_tb \
          --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
          -Wno-MULTITOP -Wno-SYMRSVDWORD --output-groups 8 \
          $(if $(JOBS),--build-jobs $(JOBS)) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2 \
          -CFLAGS --param=sccvn-max-alias-queries-per-access=100 -I$(TB_DIR) -I$(RTL_ROOT)/rtl \
          $(EXTRA_VFLAGS)
COVERAGE_FLAGS := --coverage-line --coverage-user $(TB_DIR)/coverage_off.vlt
VOPT_default := --x-assign unique -MAKEFLAGS OPT_FAST=-O1 $(COVERAGE_FLAGS)
# The full-size run is bound by simulator time per cycle: optimised per-cycle code, X
# assignments left to the optimiser (the reduced builds keep them random).
VOPT_full := --x-assign fast -MAKEFLAGS OPT_FAST=-O2
vopt = $(or $(VOPT_$1),$(VOPT_default))

run_name = $(firstword $(subst @, ,$1))
run_seed = $(or $(word 2,$(subst @, ,$1)),1)
# A build with the same defines as `small` shares its binary.
same_as_small = $(if $(filter-out $(DEFINES_small),$(DEFINES_$1))$(filter-out $(DEFINES_$1),$(DEFINES_small)),$1,small)
run_build = $(call same_as_small,$(or $(BUILD_$(call run_name,$1)),small))
runs_of = $(foreach t,$1,$(if $(findstring @,$t),$t,$t@1))
RUNS = $(call runs_of,$(ALL_TESTS))
LOG_DIR := $(BUILD_DIR)/logs

.PHONY: all build run perf clean
all: run

bin_of = $(BUILD_DIR)/$1/Vilx_tb

# Each build's defines and flags are kept in a file that changes only when they do, so a
# changed build definition rebuilds its binary.
USED_BUILDS = $(sort small $(foreach r,$(RUNS) $(call runs_of,$(PERF_TESTS)),$(call run_build,$r)))
build_flags = $(DEFINES_$1) $(VFLAGS) $(call vopt,$1)
$(foreach b,$(USED_BUILDS),$(shell mkdir -p $(BUILD_DIR)/$b && \
  (echo '$(call build_flags,$b)' | cmp -s - $(BUILD_DIR)/$b/flags || \
   echo '$(call build_flags,$b)' > $(BUILD_DIR)/$b/flags)))

$(BUILD_DIR)/%/Vilx_tb: $(BUILD_DIR)/%/flags $(RTL_DEPS) $(TB_DEPS) $(TEST_SRCS) $(EXTRA_TB_SRCS) $(MODELS)
	@mkdir -p $(BUILD_DIR)/$*
	+$(VERILATOR) $(VFLAGS) $(call vopt,$*) $(addprefix +define+,$(DEFINES_$*)) --Mdir $(BUILD_DIR)/$*/obj \
	  $(RTL_SRCS) $(CHECKERS) $(MODELS) $(TB_SRCS) $(EXTRA_TB_SRCS) $(ROUTE_TB_SRCS) \
	  $(TEST_SRCS) $(TB_TOP) \
	  -o ../Vilx_tb > $(BUILD_DIR)/$*/build.log 2>&1 || (tail -40 $(BUILD_DIR)/$*/build.log; exit 1)

build: $(foreach r,$(RUNS),$(call bin_of,$(call run_build,$r)))

# For `make test` at the top: each run with its build, and one build or run at a time.
.PHONY: runs
runs:
	@echo $(foreach r,$(RUNS),$r:$(call run_build,$r))
build.%: $(BUILD_DIR)/%/Vilx_tb ;
run.%: $(LOG_DIR)/%.res ;

# One test run: the log holds the simulator output, the .res file PASS or FAIL.
.SECONDEXPANSION:
$(LOG_DIR)/%.res: $$(call bin_of,$$(call run_build,$$*)) FORCE
	@mkdir -p $(LOG_DIR)
	@t=$(call run_name,$*); s=$(call run_seed,$*); \
	timeout $(or $(TIMEOUT_$(call run_name,$*)),$(TEST_TIMEOUT)) $< +TEST=$$t +verilator+seed+$$s +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(LOG_DIR)/$*.dat $(ARGS_$(call run_name,$*)) > $(LOG_DIR)/$*.log 2>&1; \
	if grep -q "^TEST $$t PASSED" $(LOG_DIR)/$*.log; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$* $$(cat $@)"; grep -h "^METRIC" $(LOG_DIR)/$*.log || true

KNOWN := $(REPO)/dv/known_failures.txt

define summarise
	@pass=0; fail=0; known=0; \
	for r in $1; do \
	  t=$${r%@*}; res=$$(cat $(LOG_DIR)/$$r.res); \
	  if [ "$$res" = PASS ]; then pass=$$((pass+1)); \
	  elif [ -f $(KNOWN) ] && grep -q "^$$t\b" $(KNOWN); then known=$$((known+1)); \
	    echo "known failure: $$r ($$(grep "^$$t\b" $(KNOWN) | cut -d' ' -f2-))"; \
	  else fail=$$((fail+1)); echo "FAILED: $$r (log $(LOG_DIR)/$$r.log)"; fi; \
	done; \
	echo "known failures: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endef

run: $(foreach r,$(RUNS),$(LOG_DIR)/$r.res)
	$(call summarise,$(RUNS))

perf: $(foreach r,$(call runs_of,$(PERF_TESTS)),$(LOG_DIR)/$r.res)
	$(call summarise,$(call runs_of,$(PERF_TESTS)))

# Binaries and results reached through build.<b> and run.<r> are kept, not removed as
# intermediate files.
.SECONDARY:

# Results are rerun on every invocation.
.PHONY: FORCE
FORCE:

clean:
	rm -rf $(BUILD_DIR)
