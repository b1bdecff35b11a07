# Ilex-LPM: lint, elaboration check, tests and synthesis. `make -j$(nproc) lint elab test`.
BUILD ?= build
PLATFORM_DIR ?= /opt/orfs/flow/platforms/asap7
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
OPENROAD ?= openroad

include syn/reduced.mk

TOP := ilx_top
RTL_F := rtl/ilx.f
RTL := $(filter %.sv,$(shell sed 's|//.*||' $(RTL_F)))
RTL_SYNTH := $(filter-out rtl/checkers/%,$(RTL))  # bound checkers are simulation only
MODELS := dv/models/ilx_sram_fault_pkg.sv \
          $(filter-out dv/models/ilx_sram_fault_pkg.sv,$(wildcard dv/models/*.sv))
MACRO_LIBS := $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib \
                                $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))

# Shipped builds: default parameters and the reduced layout build; the exact-match block
# (ilx_em_top, rtl/ilx_em.f) at its default size and at 1K rows, as em_<build>.
BUILDS := default reduced em_default em_reduced
PARAMS_default :=
PARAMS_reduced := $(REDUCED_PARAMS)
PARAMS_em_default :=
PARAMS_em_reduced := EM_ROWS=1024
gparams = $(addprefix -G,$(PARAMS_$(1)))
EM_RTL_F := rtl/ilx_em.f
EM_RTL_SYNTH := $(filter-out rtl/checkers/%,$(filter %.sv,$(shell sed 's|//.*||' $(EM_RTL_F))))
top_of = $(if $(filter em_%,$1),ilx_em_top,$(TOP))
rtl_f_of = $(if $(filter em_%,$1),$(EM_RTL_F),$(RTL_F))
rtl_synth_of = $(if $(filter em_%,$1),$(EM_RTL_SYNTH),$(RTL_SYNTH))

# Wide constant-bound loops (allocator summaries) unroll past Yosys' default.
SLANG_SYNTH_OPTS := --unroll-limit=1000000

# Lint waivers, each with its reason:
#   UNUSEDPARAM  ilx_pkg is shared; each build uses only part of its constants.
LINT_WAIVERS := -Wno-UNUSEDPARAM

# Verilator's C++ through ccache where it is installed: the mutants and rebuilds reuse
# every object whose generated source did not change.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_MAXSIZE ?= 20G
export OBJCACHE CCACHE_DIR CCACHE_MAXSIZE

.PHONY: all lint elab test synth clean FORCE
all: lint elab test

# --- lint ---------------------------------------------------------------
# The layout harnesses of make pnr (syn/), each at those reduced sizes that it declares.
HARNESSES := ilx_result_stage_fifo ilx_regs_cpl_fifo
harness_params = $(addprefix -G,$(filter $(addsuffix =%,$(shell sed -n \
  's/^ *parameter  *int  *unsigned  *\([A-Z_]*\) .*/\1/p' syn/$(1).sv)),$(REDUCED_PARAMS)))
LINT_STAMPS := $(foreach b,$(BUILDS),$(BUILD)/lint/$(b).verilator $(BUILD)/lint/$(b).slang) \
               $(foreach h,$(HARNESSES),$(BUILD)/lint/$(h).verilator $(BUILD)/lint/$(h).slang)
lint: $(LINT_STAMPS)
	@echo "lint: $(words $(LINT_STAMPS)) runs clean"

$(BUILD)/lint/%.verilator: FORCE
	@mkdir -p $(@D)
	@echo "lint verilator $*"
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module $(call top_of,$*) $(call gparams,$*) \
	  -f $(call rtl_f_of,$*) $(MODELS) > $@.log 2>&1 || { cat $@.log; exit 1; }
	@touch $@

$(BUILD)/lint/%.slang: FORCE
	@mkdir -p $(@D)
	@echo "lint slang $*"
	@$(SLANG) -Werror --top $(call top_of,$*) $(call gparams,$*) -f $(call rtl_f_of,$*) $(MODELS) > $@.log 2>&1 || \
	  { cat $@.log; exit 1; }
	@touch $@

$(HARNESSES:%=$(BUILD)/lint/%.verilator): $(BUILD)/lint/%.verilator: FORCE
	@mkdir -p $(@D)
	@echo "lint verilator harness $*"
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module $* $(call harness_params,$*) \
	  -f $(RTL_F) $(MODELS) syn/$*.sv > $@.log 2>&1 || { cat $@.log; exit 1; }
	@touch $@

$(HARNESSES:%=$(BUILD)/lint/%.slang): $(BUILD)/lint/%.slang: FORCE
	@mkdir -p $(@D)
	@echo "lint slang harness $*"
	@$(SLANG) -Werror --top $* $(call harness_params,$*) -f $(RTL_F) $(MODELS) syn/$*.sv \
	  > $@.log 2>&1 || { cat $@.log; exit 1; }
	@touch $@

# --- elab: latches, combinational loops, undriven and multiply driven nets --
ELAB_STAMPS := $(foreach b,$(BUILDS),$(BUILD)/elab/$(b).ok)
elab: $(ELAB_STAMPS)
	@echo "elab: $(words $(ELAB_STAMPS)) builds clean"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@echo "elab $*"
	@$(YOSYS) -l $(BUILD)/elab/$*.log -p "$(foreach l,$(MACRO_LIBS),read_liberty -lib $(l);) \
	  read_slang -D SYNTHESIS $(SLANG_SYNTH_OPTS) --top $(call top_of,$*) $(call gparams,$*) \
	    $(call rtl_synth_of,$*); \
	  hierarchy -check -top $(call top_of,$*); proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert" > /dev/null || { tail -40 $(BUILD)/elab/$*.log; exit 1; }
	@grep -q "Found and reported 0 problems" $(BUILD)/elab/$*.log || \
	  { grep -A3 -i "warning\|problem" $(BUILD)/elab/$*.log | head -60; exit 1; }
	@touch $@

# --- test: every unit test and the top-level suite (dv/test.mk) ---------
include dv/test.mk

# --- synth: Yosys onto ASAP7 RVT cells, OpenROAD timing at the slow and fast corners --
NLDM := $(PLATFORM_DIR)/lib/NLDM
ORFS_SCRIPTS ?= $(PLATFORM_DIR)/../../scripts
std_libs = $(NLDM)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
           $(NLDM)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
           $(NLDM)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
           $(NLDM)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
           $(NLDM)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib
CORNER_LIB_WC := SS
CORNER_LIB_BC := FF
# Plain `make synth` runs both blocks at full size, one after the other (ilx_em_top in
# $(BUILD)/synth_em); SYNTH_TOP=<module> with SYNTH_PARAMS runs one. Exact-match modules
# (ilx_em_*) read its file list; a layout harness (syn/) is read beside its file list.
EM_TOP := ilx_em_top
EM_F := rtl/ilx_em.f
# Listed files not yet present are left out: a top that needs one fails at hierarchy -check.
EM_RTL_SYNTH := $(wildcard $(filter-out rtl/checkers/%,$(filter %.sv,$(shell sed 's|//.*||' $(EM_F)))))
SYNTH_TOP ?=
SYNTH_PARAMS ?=
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_RTL = $(if $(filter ilx_em_%,$(SYNTH_TOP)),$(EM_RTL_SYNTH),$(RTL_SYNTH)) \
            $(wildcard syn/$(SYNTH_TOP).sv)
TIMING_LEFS := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
               $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
               $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef))

ifeq ($(SYNTH_TOP),)
synth:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(TOP)
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(EM_TOP) SYNTH_DIR=$(BUILD)/synth_em
else
synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "synth $(SYNTH_TOP) (log $(SYNTH_DIR)/yosys.log)"
	@SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT=$(SYNTH_DIR) SYNTH_PARAMS="$(SYNTH_PARAMS)" \
	  ABC_SCRIPT=$(ORFS_SCRIPTS)/abc_speed.script STD_LIBS="$(call std_libs,SS)" MACRO_LIBS="$(MACRO_LIBS)" RTL_FILES="$(SYNTH_RTL)" \
	  $(YOSYS) -q -l $(SYNTH_DIR)/yosys.log -c syn/synth.tcl
	@echo "timing WC, BC (log $(SYNTH_DIR)/timing.log)"
	@TIMING_LEFS="$(TIMING_LEFS)" WC_LIBS="$(call std_libs,SS) $(MACRO_LIBS)" \
	  BC_LIBS="$(call std_libs,FF) $(MACRO_LIBS)" STA_NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v \
	  STA_TOP=$(SYNTH_TOP) STA_SDC=syn/constraints.sdc STA_REPORT=$(SYNTH_DIR)/timing.txt \
	  $(OPENROAD) -no_init -no_splash -exit syn/timing.tcl > $(SYNTH_DIR)/timing.log 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/timing.log; exit 1; }
	@{ echo "design: $(SYNTH_TOP) $(SYNTH_PARAMS)"; \
	   echo "clock: clk 2500 ps, port delays late 500 ps, early 35 ps (inputs) and -50 ps (outputs)"; \
	   awk '/=== design hierarchy ===/ {h = 1} h && $$NF == "cells" {print "cells: " $$1; exit} \
	     $$NF == "cells" && c == "" {c = $$1} END {if (!h && c != "") print "cells: " c}' \
	     $(SYNTH_DIR)/stat.txt; \
	   awk '/=== design hierarchy ===/ {h = 1} $$NF ~ /^fake/ {if (h) n += $$1; else f += $$1} \
	     END {print "macros: " (h ? n : f) + 0}' $(SYNTH_DIR)/stat.txt; \
	   awk '/Chip area for top module/ {print "area: " $$NF " um^2"; t = 1; exit} \
	     /Chip area for module/ {a = $$NF} END {if (!t && a != "") print "area: " a " um^2"}' \
	     $(SYNTH_DIR)/stat.txt; \
	   cat $(SYNTH_DIR)/timing.txt; } > $(SYNTH_DIR)/report.txt
	@cat $(SYNTH_DIR)/report.txt
	@for section in "cells:" "macros:" "area:" "setup WC after hold repair:" \
	    "hold WC after hold repair:" "setup BC after hold repair:" "hold BC after hold repair:"; do \
	  grep -q "^$$section" $(SYNTH_DIR)/report.txt || \
	    { echo "synth report lacks '$$section'"; exit 1; }; \
	done
	@# After hold repair every slack is >= 0 (by its sign: -0.04 prints as -0.0) and finite (the
	@# timer's infinity means no constrained path).
	@awk '/ after hold repair: worst slack / {s = $$(NF - 1); \
	    if (s ~ /^-/ || s + 0 > 1e9) {print "synth: " $$0; bad = 1}} END {exit bad}' \
	  $(SYNTH_DIR)/report.txt
endif

# --- gls: each block's reduced netlist in Icarus, a top-level smoke test and from X through reset --
# ilx_top at REDUCED_PARAMS in $(GLS_DIR), ilx_em_top at EM_REDUCED_PARAMS in $(GLS_EM_DIR).
GLS_DIR ?= $(BUILD)/gls
GLS_EM_DIR ?= $(BUILD)/gls_em
GLS_NETLIST := $(GLS_DIR)/synth/$(TOP).v
GLS_EM_NETLIST := $(GLS_EM_DIR)/synth/$(EM_TOP).v
CELL_DIR := $(PLATFORM_DIR)/verilog/stdcell
IVERILOG ?= iverilog
VVP ?= vvp
GLS_DEFINES := $(addprefix ILX_,$(REDUCED_PARAMS))
GLS_EM_DEFINES := $(addprefix ILX_,$(EM_REDUCED_PARAMS))
GLS_MODELS := $(filter-out dv/models/ilx_sram_fault_pkg.sv,$(MODELS))  # no bit flips in Icarus
GLS_CELLS := $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v
EM_RTL := $(filter %.sv,$(shell sed 's|//.*||' $(EM_RTL_F)))
# One testbench on a netlist in Icarus (ilx_top's takes about 20 minutes and 6 GB to compile,
# so each build is kept): $(1) directory, $(2) check, $(3) its pass line's name. Run log and
# pass line; the rc file holds 0 on a pass.
gls_icarus = rm -f $(1)/$(2).log; { $(MAKE) --no-print-directory $(1)/$(2).vvp && \
	       $(VVP) -n $(1)/$(2).vvp > $(1)/$(2).log 2>&1 && \
	       grep -q "^TEST $(3) PASSED" $(1)/$(2).log; }; echo $$? > $(1)/$(2).rc; \
	     grep -hE "^(INFO|ERROR|TEST)" $(1)/$(2).log 2>/dev/null | head -40
gls_rc = $$(cat $(1)/$(2).rc 2>/dev/null || echo missing)
.PHONY: gls gls_top gls_em gls_rtl gls_rtl_top gls_rtl_em
# Both blocks and both checks of each run; any of the four failing fails the target.
gls: gls_top gls_em
	@echo "gls: ilx_top smoke test rc $(call gls_rc,$(GLS_DIR),smoke), X check rc $(call gls_rc,$(GLS_DIR),xcheck)"
	@echo "gls: ilx_em_top smoke test rc $(call gls_rc,$(GLS_EM_DIR),smoke), X check rc $(call gls_rc,$(GLS_EM_DIR),xcheck)"
	@for rc in $(GLS_DIR)/smoke.rc $(GLS_DIR)/xcheck.rc $(GLS_EM_DIR)/smoke.rc $(GLS_EM_DIR)/xcheck.rc; do \
	  [ "$$(cat $$rc 2>/dev/null)" = 0 ] || exit 1; \
	done

# Each block's checks record their rc and leave the verdict to `gls`, so that one block's
# failure (its synthesis included) does not stop the other's run.
gls_top:
	@mkdir -p $(GLS_DIR)
	@rm -f $(GLS_DIR)/smoke.rc $(GLS_DIR)/xcheck.rc
	@echo "gls ilx_top smoke test on the netlist in Icarus (log $(GLS_DIR)/smoke.log)"
	@start=$$(date +%s); $(call gls_icarus,$(GLS_DIR),smoke,gls_smoke); \
	  echo "gls ilx_top smoke test: $$(( $$(date +%s) - start )) s wall"
	@echo "gls ilx_top X check in Icarus (log $(GLS_DIR)/xcheck.log)"
	@start=$$(date +%s); $(call gls_icarus,$(GLS_DIR),xcheck,gls_xcheck); \
	  echo "gls ilx_top X check: $$(( $$(date +%s) - start )) s wall"

gls_em:
	@mkdir -p $(GLS_EM_DIR)
	@rm -f $(GLS_EM_DIR)/smoke.rc $(GLS_EM_DIR)/xcheck.rc
	@echo "gls ilx_em_top smoke test on the netlist in Icarus (log $(GLS_EM_DIR)/smoke.log)"
	@start=$$(date +%s); $(call gls_icarus,$(GLS_EM_DIR),smoke,gls_em_smoke); \
	  echo "gls ilx_em_top smoke test: $$(( $$(date +%s) - start )) s wall"
	@echo "gls ilx_em_top X check in Icarus (log $(GLS_EM_DIR)/xcheck.log)"
	@start=$$(date +%s); $(call gls_icarus,$(GLS_EM_DIR),xcheck,gls_em_xcheck); \
	  echo "gls ilx_em_top X check: $$(( $$(date +%s) - start )) s wall"

# $(1) testbench, $(2) netlist, $(3) defines, $(4) build log.
gls_compile = $(IVERILOG) -g2012 -DILX_GLS -DILX_SRAM_NO_FLIP $(addprefix -D,$(3)) -o $@.tmp \
	  $(1) $(2) $(GLS_CELLS) $(GLS_MODELS) > $(4) 2>&1 || \
	  { grep -v "sorry: ifnone" $(4) | tail -10; rm -f $@.tmp; exit 1; }; mv $@.tmp $@

$(GLS_DIR)/%.vvp: dv/gls/ilx_gls_%_tb.sv $(GLS_NETLIST) $(GLS_MODELS)
	@echo "gls build ilx_top $* (log $(GLS_DIR)/$*_build.log)"
	@$(call gls_compile,$<,$(GLS_NETLIST),$(GLS_DEFINES),$(GLS_DIR)/$*_build.log)

$(GLS_EM_DIR)/%.vvp: dv/gls/ilx_em_gls_%_tb.sv $(GLS_EM_NETLIST) $(GLS_MODELS)
	@echo "gls build ilx_em_top $* (log $(GLS_EM_DIR)/$*_build.log)"
	@$(call gls_compile,$<,$(GLS_EM_NETLIST),$(GLS_EM_DEFINES),$(GLS_EM_DIR)/$*_build.log)

# The same smoke tests on the RTL at the reduced sizes (Verilator, random initial state), to
# debug the tests themselves: $(1) directory, $(2) top module, $(3) defines, $(4) sources,
# $(5) pass line's name.
gls_verilator = mkdir -p $(1); \
	  $(VERILATOR) --binary --timing --assert --timescale 1ps/1ps --top-module $(2) \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_FAST=-O1 \
	  $(addprefix +define+,$(3)) --Mdir $(1)/obj -o ../Vsmoke \
	  $(4) > $(1)/build.log 2>&1 || { tail -30 $(1)/build.log; exit 1; }; \
	  $(1)/Vsmoke +verilator+rand+reset+2 > $(1)/smoke.log 2>&1; \
	  grep -hE "^(INFO|ERROR|TEST)" $(1)/smoke.log | head -40; \
	  grep -q "^TEST $(5) PASSED" $(1)/smoke.log

gls_rtl: gls_rtl_top gls_rtl_em

gls_rtl_top:
	@echo "gls ilx_top smoke test on the RTL in Verilator (log $(GLS_DIR)/rtl/smoke.log)"
	+@$(call gls_verilator,$(GLS_DIR)/rtl,ilx_gls_smoke_tb,$(GLS_DEFINES),\
	  $(RTL) $(MODELS) dv/gls/ilx_gls_smoke_tb.sv,gls_smoke)

gls_rtl_em:
	@echo "gls ilx_em_top smoke test on the RTL in Verilator (log $(GLS_EM_DIR)/rtl/smoke.log)"
	+@$(call gls_verilator,$(GLS_EM_DIR)/rtl,ilx_em_gls_smoke_tb,$(GLS_EM_DEFINES),\
	  $(EM_RTL) $(MODELS) dv/gls/ilx_em_gls_smoke_tb.sv,gls_em_smoke)

$(GLS_NETLIST):
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(TOP) SYNTH_PARAMS="$(REDUCED_PARAMS)" \
	  SYNTH_DIR=$(GLS_DIR)/synth

$(GLS_EM_NETLIST):
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(EM_TOP) SYNTH_PARAMS="$(EM_REDUCED_PARAMS)" \
	  SYNTH_DIR=$(GLS_EM_DIR)/synth

# --- pnr: the stock OpenROAD flow, unit by unit at the reduced sizes (syn/config.mk) --
FLOW_HOME ?= /opt/orfs/flow
# Units past about 40,000 cells at the reduced sizes go by their sub-units: ilx_acl_pipe
# (cut stage, bucket), ilx_lpm_pipe (VRF, node and result stages), ilx_lpm_upd (control,
# node and result copy) and ilx_alloc (one node pool, deferred-free list). ilx_regs (35,930
# cells, 4,130 port bits) goes by its sub-units too (ECC logs, framer, APB, counters,
# completion merge), as whole its detailed router outgrows the machine. The harness
# syn/ilx_result_stage_fifo.sv joins the result stage to ilx_top's result FIFO, whose write
# data its flops drive directly (the block's least hold margin before placement);
# syn/ilx_regs_cpl_fifo.sv joins the completion merge to ilx_regs' completion FIFO, whose
# write data passes only the merge and the ECC encoder.
PNR_UNITS ?= ilx_key ilx_commit ilx_regs_ecc_log ilx_regs_framer ilx_regs_apb \
             ilx_regs_counters ilx_regs_cpl_merge ilx_regs_cpl_fifo ilx_acl_cut_stage \
             ilx_acl_bucket ilx_lpm_vrf_stage ilx_lpm_node_stage ilx_lpm_result_stage \
             ilx_result_stage_fifo ilx_lpm_upd_ctrl ilx_lpm_upd_node_copy ilx_lpm_upd_result_copy \
             ilx_alloc_pool ilx_alloc_dfl
# Exact-match units at EM_REDUCED_PARAMS (syn/reduced.mk), cells from the flow's synthesis:
# ilx_em_upd_ctrl 21,963 (drain and flush scans, way ports, probe compare), ilx_em_regs 22,269
# and 14 macros, ilx_em_pipe 27,237 and 20 macros, ilx_em_upd_search 33,733 (with the move
# sequencer), ilx_em_hash at 64 rows 37,260. ilx_em_upd (45,489 even at EM_SEARCH 16) goes by
# its two sub-units.
EM_PNR_UNITS ?= ilx_em_upd_ctrl ilx_em_regs ilx_em_pipe ilx_em_upd_search ilx_em_hash
ALL_PNR_UNITS = $(PNR_UNITS) $(EM_PNR_UNITS)
PNR_DIR ?= $(BUILD)/pnr
NUM_CORES ?= $(shell nproc)
.PHONY: pnr
pnr: $(foreach u,$(ALL_PNR_UNITS),$(PNR_DIR)/$(u).rc)
	@failed=0; for u in $(ALL_PNR_UNITS); do \
	  cat $(PNR_DIR)/$$u.txt; [ "$$(cat $(PNR_DIR)/$$u.rc)" = 0 ] || failed=$$((failed + 1)); \
	done; echo "pnr: $(words $(ALL_PNR_UNITS)) units, $$failed failed"; [ $$failed = 0 ]

$(PNR_DIR)/%.rc: FORCE
	@mkdir -p $(@D)
	@echo "pnr $* (log $(PNR_DIR)/$*.log)"
	@rm -rf $(foreach d,logs objects reports results,$(PNR_DIR)/$(d)/asap7/ilx/$*)  # no stale stage
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  ILX_UNIT=$* FLOW_VARIANT=$* WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(NUM_CORES) \
	  > $(PNR_DIR)/$*.log 2>&1; flow=$$?; \
	syn/pnr_check.sh $(PNR_DIR) $* $$flow $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*.txt; \
	echo $$? > $@

# --- formal: SymbiYosys proofs of the allocator, the deferred-free lists, the route engine's
# scratch tracking and the exact-match update engine, with its witnesses (make -jN
# runs N at a time; beside `test`, the proofs share its job list: dv/test.mk) --
.PHONY: formal
formal: $(FORMAL_SCHEDULE:%=$(JOB_DIR)/%.rc)
	@$(MAKE) --no-print-directory -C formal summary BUILD_DIR=$(abspath $(BUILD))/formal

# --- coverage: RTL lines and branches and the test-plan cover points, from the data that
# the runs of the last `make test` wrote --
COVERAGE_MIN := 90
.PHONY: coverage
coverage: $(filter test,$(MAKECMDGOALS))
	@dv/coverage/coverage.sh $(TEST_DIR) $(BUILD)/coverage $(COVERAGE_MIN)

# --- mutants: deliberate one-line RTL faults (dv/mutants/mutants.tsv), each on a copy, as
# jobs of make test's list behind the unmutated runs of their tests (dv/test.mk); alone,
# `make -jN mutants` runs those unmutated tests first --
.PHONY: mutants
mutants: $(MUTANT_IDS:%=$(JOB_DIR)/mutant.%.rc)
	@MUTANT_BUILD=$(MUTANT_BUILD) dv/mutants/run_all.sh

clean:
	rm -rf $(BUILD)
