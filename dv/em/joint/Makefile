# Joint test of ilx_top and ilx_em_top at reduced sizes (Verilator): `make run` runs both
# phase sources, resets of ilx_top alone and random resets of either block, and ends with
# "N passed, M failed"; `make run.<test>[@<seed>]` runs one. A run listed in
# dv/known_failures.txt reports without failing. Sources are named relative to this
# directory, so that a copy of the repository generates the same C++.
REPO := ../../..
BUILD_DIR ?= $(abspath $(REPO))/build/dv_em_joint
VERILATOR ?= verilator
JOBS ?= 2
TEST_TIMEOUT ?= 7200
TESTS ?= em_joint_ilx_top em_joint_own_phase em_joint_top_reset em_joint_reset_random@1 \
         em_joint_reset_random@2

# Both blocks' file lists, each shared file once, in list order (packages lead each list).
RTL_LISTS := $(REPO)/rtl/ilx.f $(REPO)/rtl/ilx_em.f
RTL_SRCS := $(addprefix $(REPO)/,$(shell sed 's|//.*||' $(RTL_LISTS) | awk 'NF && !seen[$$1]++ {print $$1}'))
MODELS := $(REPO)/dv/models/ilx_sram_fault_pkg.sv \
          $(filter-out %_pkg.sv,$(wildcard $(REPO)/dv/models/*.sv))
TB_SRCS := $(REPO)/dv/tb/ilx_tb_if.sv $(REPO)/dv/tb/ilx_tb_pkg.sv $(REPO)/dv/tests/route_churn.sv \
           $(REPO)/dv/em/ilx_em_hash_model_pkg.sv $(REPO)/dv/em/tb/ilx_em_tb_if.sv \
           $(REPO)/dv/em/tb/ilx_em_tb_pkg.sv ilx_em_joint_if.sv em_joint_test.sv \
           $(REPO)/dv/tb/ilx_tb_mon_tap.sv $(REPO)/dv/tb/ilx_tb_mon_flop_ram.sv \
           $(REPO)/dv/tb/ilx_tb_mon_ram.sv $(REPO)/dv/em/tb/ilx_em_tb_tap.sv ilx_em_joint_tb.sv
DEPS := $(RTL_LISTS) $(RTL_SRCS) $(MODELS) $(TB_SRCS) $(wildcard $(REPO)/dv/tb/*.svh $(REPO)/dv/em/tb/*.svh)

# ilx_top at the `small` sizes of dv/Makefile, the exact-match block at 1K rows.
DEFINES := ILX_VRF_COUNT=64 ILX_NODE_DEPTH=1024 ILX_RESULT_DEPTH=2048 ILX_CUT_DEPTH=4096 \
           ILX_RULE_ROWS=1024 ILX_RULES_PER_BUCKET=8 ILX_EM_ROWS=1024 ILX_EM_SEARCH=128 \
           ILX_EM_SLOT_RATIO=64
VFLAGS := --binary --timing --assert --timescale 1ps/1ps --top-module ilx_em_joint_tb \
          --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style -Wno-MULTITOP \
          -Wno-SYMRSVDWORD --coverage-line --coverage-user --build-jobs $(JOBS) \
          -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O0 \
          -I$(REPO)/dv/tb -I$(REPO)/dv/em/tb -I$(REPO)/rtl $(addprefix +define+,$(DEFINES))
BIN := $(BUILD_DIR)/Vilx_em_joint_tb
LOG_DIR := $(BUILD_DIR)/logs

.PHONY: all build run clean FORCE
all: run
build: $(BIN)

$(BIN): $(DEPS)
	@mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD_DIR)/obj $(RTL_SRCS) $(MODELS) $(TB_SRCS) \
	  -o ../Vilx_em_joint_tb > $(BUILD_DIR)/build.log 2>&1 || (tail -40 $(BUILD_DIR)/build.log; exit 1)

# One run, <test> or <test>@<seed> (seed 1 when absent): the log holds the simulator output,
# the .res file PASS or FAIL.
run_name = $(firstword $(subst @, ,$1))
run_seed = $(or $(word 2,$(subst @, ,$1)),1)
$(LOG_DIR)/%.res: $(BIN) FORCE
	@mkdir -p $(LOG_DIR)
	@t=$(call run_name,$*); s=$(call run_seed,$*); \
	timeout $(TEST_TIMEOUT) $(BIN) +TEST=$$t +verilator+seed+$$s +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(LOG_DIR)/$*.dat > $(LOG_DIR)/$*.log 2>&1; \
	if grep -q "^TEST $$t PASSED" $(LOG_DIR)/$*.log; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$* $$(cat $@)"; grep -h "^METRIC" $(LOG_DIR)/$*.log || true

run.%: $(LOG_DIR)/%.res ;

KNOWN := $(REPO)/dv/known_failures.txt
run: $(foreach t,$(TESTS),$(LOG_DIR)/$t.res)
	@pass=0; fail=0; known=0; \
	for r in $(TESTS); do \
	  t=$${r%@*}; \
	  if [ "$$(cat $(LOG_DIR)/$$r.res)" = PASS ]; then pass=$$((pass+1)); \
	  elif [ -f $(KNOWN) ] && grep -q "^$$t\b" $(KNOWN); then known=$$((known+1)); \
	    echo "known failure: $$r ($$(grep "^$$t\b" $(KNOWN) | cut -d' ' -f2-))"; \
	  else fail=$$((fail+1)); echo "FAILED: $$r (log $(LOG_DIR)/$$r.log)"; fi; \
	done; \
	echo "known failures: $$known"; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

.SECONDARY:
FORCE:

clean:
	rm -rf $(BUILD_DIR)
