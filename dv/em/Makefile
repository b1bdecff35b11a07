# Top-level simulation of ilx_em_top (Verilator): one binary per parameter build, one process
# per test run. `make run` runs every test and ends with "N passed, M failed".
REPO := $(patsubst ./%,%,$(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD_DIR ?= $(abspath $(REPO))/build/dv_em
VERILATOR ?= verilator
# C++ jobs per build; empty: each build takes free job slots of make -jN.
JOBS ?=
TEST_TIMEOUT ?= 900
RTL_ROOT ?= $(REPO)

# RTL: the block's file list (paths from the repository root), and its bound checkers.
RTL_F := $(RTL_ROOT)/rtl/ilx_em.f
RTL_SRCS := $(addprefix $(RTL_ROOT)/,$(filter %.sv,$(shell sed 's|//.*||' $(RTL_F))))
CHECKERS := $(filter-out $(RTL_SRCS),$(wildcard $(RTL_ROOT)/rtl/checkers/ilx_em_*.sv))
RTL_DEPS := $(RTL_SRCS) $(CHECKERS) $(RTL_F)
MODELS := $(REPO)/dv/models/ilx_sram_fault_pkg.sv \
          $(filter-out %_pkg.sv,$(wildcard $(REPO)/dv/models/*.sv))

TB_DIR := $(REPO)/dv/em/tb
TB_SRCS := $(REPO)/dv/em/ilx_em_hash_model_pkg.sv $(REPO)/dv/em/ilx_em_keyset_pkg.sv \
           $(TB_DIR)/ilx_em_tb_if.sv $(TB_DIR)/ilx_em_tb_pkg.sv
TB_TOP := $(TB_DIR)/ilx_em_tb_tap.sv $(TB_DIR)/ilx_em_tb_tap_1r1w.sv $(TB_DIR)/ilx_em_tb_flop_hook.sv \
          $(TB_DIR)/ilx_em_tb_top.sv
TB_DEPS := $(wildcard $(TB_DIR)/*.sv $(TB_DIR)/*.svh) $(REPO)/dv/em/ilx_em_hash_model_pkg.sv \
           $(REPO)/dv/em/ilx_em_keyset_pkg.sv
# em_params builds on other tests' classes: compiled last.
TEST_SRCS := $(filter-out %/em_params.sv,$(wildcard $(REPO)/dv/em/tests/em_*.sv)) \
             $(REPO)/dv/em/tests/em_params.sv

# A run is <test> or <test>@<seed> (seed 1 when absent); BUILD_<test> picks its build and
# ARGS_<test> adds simulator arguments. `make run` (make test at the top) covers every item of
# the test plan at 1K rows; the 16K runs are `make perf` (em_params_rows16k among them: a short
# run of the 16K build, kept out of make test for its 430 CPU s build).
TESTS ?= em_model em_smoke em_latency em_insert_moves em_insert_moves@2 em_replace_delete \
         em_table_full em_load_targets_1k em_rehash_each_way em_rehash_fail em_flush_lookups \
         em_bad_command em_ecc_lookup em_ecc_probe em_ecc_search em_ecc_midpath em_ecc_drain \
         em_ecc_drain_path em_ecc_flush em_ecc_fifos em_reset_rehash em_matrix_race em_regs \
         em_intake em_random@1 em_random@2 em_random@3 em_collide em_collide_chain4 em_params_search16 \
         em_params_search256 em_params_ratio16 em_params_ratio256 em_params_phase_ext

# Builds: EM_ROWS, EM_SEARCH, SLOT_RATIO_RESET. SLOT_RATIO 16 and 256 are CONTROL writes at
# run time (em_params_ratio*, or +SLOT_RATIO=N for any test), so they share `small`.
BUILDS := small search16 search256 rows16k
DEFINES_small := ILX_EM_ROWS=1024 ILX_EM_SEARCH=128 ILX_EM_SLOT_RATIO=64
DEFINES_search16 := ILX_EM_ROWS=1024 ILX_EM_SEARCH=16 ILX_EM_SLOT_RATIO=64
DEFINES_search256 := ILX_EM_ROWS=1024 ILX_EM_SEARCH=256 ILX_EM_SLOT_RATIO=64
DEFINES_rows16k := ILX_EM_ROWS=16384 ILX_EM_SEARCH=128 ILX_EM_SLOT_RATIO=64
BUILD_em_params_search16 := search16
BUILD_em_params_search256 := search256
BUILD_em_params_rows16k := rows16k
BUILD_em_collide_chain4 := search256
# Full-size targets (`make perf`, outside make test), 16K rows at SLOT_RATIO 64: the
# synthetic table, five rehashes, insert times and the first TABLE_FULL (em_perf, some 25M
# cycles); the 54K-entry load one command at a time (em_load_targets, em_params_16k).
PERF_TESTS ?= em_perf em_load_targets em_params_16k em_params_rows16k
BUILD_em_perf := rows16k
BUILD_em_load_targets := rows16k
BUILD_em_params_16k := rows16k
TIMEOUT_em_perf ?= 43200
TIMEOUT_em_load_targets ?= 14400
TIMEOUT_em_params_16k ?= 14400

# Assertions on, random initial state and X assignments. The 1K builds carry line coverage
# of rtl/ only (coverage_off.vlt; the test-plan points are the testbench's own COVER lines);
# the 16K build is bound by simulator time per cycle: optimised, no coverage. The runtime
# library is at -O2 as in dv/Makefile, so the compiler cache compiles it once for both. Every
# C++ file loads the model's precompiled header (about 110 MB), so the files are compiled in
# 6 groups: a 1K build in 28 compiler runs, where 16 groups left 79.
VFLAGS := --binary --timing --assert --timescale 1ps/1ps --top-module ilx_em_tb \
          --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
          -Wno-MULTITOP -Wno-SYMRSVDWORD --output-groups 6 $(if $(JOBS),--build-jobs $(JOBS)) \
          -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2 \
          -CFLAGS --param=sccvn-max-alias-queries-per-access=100 \
          -I$(TB_DIR) -I$(RTL_ROOT)/rtl $(EXTRA_VFLAGS)
COVERAGE ?= --coverage-line
VOPT_default := -MAKEFLAGS OPT_FAST=-O1 $(COVERAGE) $(REPO)/dv/em/coverage_off.vlt
VOPT_rows16k := -MAKEFLAGS OPT_FAST=-O2
vopt = $(or $(VOPT_$1),$(VOPT_default))

run_name = $(firstword $(subst @, ,$1))
run_seed = $(or $(word 2,$(subst @, ,$1)),1)
run_build = $(or $(BUILD_$(call run_name,$1)),small)
runs_of = $(foreach t,$1,$(if $(findstring @,$t),$t,$t@1))
RUNS = $(call runs_of,$(TESTS))
LOG_DIR := $(BUILD_DIR)/logs
bin_of = $(BUILD_DIR)/$1/Vilx_em_tb

.PHONY: all build run perf clean runs
all: run

# Each build's flags are kept in a file that changes only when they do.
USED_BUILDS = $(sort small $(foreach r,$(RUNS) $(call runs_of,$(PERF_TESTS)),$(call run_build,$r)))
build_flags = $(DEFINES_$1) $(VFLAGS) $(call vopt,$1)
$(foreach b,$(USED_BUILDS),$(shell mkdir -p $(BUILD_DIR)/$b && \
  (echo '$(call build_flags,$b)' | cmp -s - $(BUILD_DIR)/$b/flags || \
   echo '$(call build_flags,$b)' > $(BUILD_DIR)/$b/flags)))

$(BUILD_DIR)/%/Vilx_em_tb: $(BUILD_DIR)/%/flags $(RTL_DEPS) $(TB_DEPS) $(TEST_SRCS) $(MODELS)
	@mkdir -p $(BUILD_DIR)/$*
	+$(VERILATOR) $(VFLAGS) $(call vopt,$*) $(addprefix +define+,$(DEFINES_$*)) --Mdir $(BUILD_DIR)/$*/obj \
	  $(RTL_SRCS) $(CHECKERS) $(MODELS) $(TB_SRCS) $(TEST_SRCS) $(TB_TOP) \
	  -o ../Vilx_em_tb > $(BUILD_DIR)/$*/build.log 2>&1 || (tail -40 $(BUILD_DIR)/$*/build.log; exit 1)

build: $(foreach b,$(USED_BUILDS),$(call bin_of,$b))
build.%: $(BUILD_DIR)/%/Vilx_em_tb ;
run.%: $(LOG_DIR)/%.res ;
runs:
	@echo $(foreach r,$(RUNS),$r:$(call run_build,$r))

# One run: the log holds the simulator output, the .res file PASS or FAIL.
.SECONDEXPANSION:
$(LOG_DIR)/%.res: $$(call bin_of,$$(call run_build,$$*)) FORCE
	@mkdir -p $(LOG_DIR)
	@t=$(call run_name,$*); s=$(call run_seed,$*); \
	timeout $(or $(TIMEOUT_$(call run_name,$*)),$(TEST_TIMEOUT)) $< +TEST=$$t +verilator+seed+$$s \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(LOG_DIR)/$*.dat $(ARGS_$(call run_name,$*)) $(ARGS) \
	  > $(LOG_DIR)/$*.log 2>&1; \
	if grep -q "^TEST $$t PASSED" $(LOG_DIR)/$*.log; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$* $$(cat $@)"; grep -h "^METRIC" $(LOG_DIR)/$*.log || true

run: $(foreach r,$(RUNS),$(LOG_DIR)/$r.res)
	@pass=0; fail=0; \
	for r in $(RUNS); do \
	  if [ "$$(cat $(LOG_DIR)/$$r.res)" = PASS ]; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "FAILED: $$r (log $(LOG_DIR)/$$r.log)"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

perf: $(foreach r,$(call runs_of,$(PERF_TESTS)),$(LOG_DIR)/$r.res)
	@fail=0; for r in $(call runs_of,$(PERF_TESTS)); do \
	  [ "$$(cat $(LOG_DIR)/$$r.res)" = PASS ] || { fail=1; echo "FAILED: $$r (log $(LOG_DIR)/$$r.log)"; }; \
	done; [ $$fail -eq 0 ]

.SECONDARY:
.PHONY: FORCE
FORCE:

clean:
	rm -rf $(BUILD_DIR)
