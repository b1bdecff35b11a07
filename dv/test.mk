# `make test` (included by the top Makefile): every unit-test and top-level build and run as
# one list of jobs for make -jN. Builds come first, each ahead of the others by its own time
# plus that of its longest run; then the runs, longest first (dv/run_times.txt). With
# `formal` among the goals the proofs join the runs' list, ordered by time with them.
# A job leaves <id>.log, <id>.rc and <id>.time (wall seconds) in $(JOB_DIR); a run whose
# build failed fails. Job ids: build.unit.<unit>.<build>, unit.<unit>.<build>,
# build.dv.<build>, dv.<test>@<seed> (ilx_top), build.em.<build>, em.<test>@<seed>
# (ilx_em_top, dv/em), formal.<proof>, mutant.<id>.
TEST_DIR := $(abspath $(BUILD))/test
JOB_DIR := $(TEST_DIR)/jobs
RUN_TIMES := dv/run_times.txt
TEST_DIRS ?= $(patsubst %/Makefile,%,$(wildcard dv/unit/*/Makefile)) dv dv/em
TEST_UNITS := $(patsubst dv/unit/%,%,$(filter dv/unit/%,$(TEST_DIRS)))
sub_make := $(MAKE) -s --no-print-directory
query := MAKEFLAGS= $(MAKE) -s --no-print-directory
dot_word = $(word $2,$(subst ., ,$1))

# The job lists ask each directory for its builds and runs (which also writes each
# build's option file before any job starts); only for the goals that need them.
ifneq ($(filter all test formal mutants run-times,$(or $(MAKECMDGOALS),all)),)
UNIT_RUNS := $(foreach u,$(TEST_UNITS),$(addprefix unit.$u.,\
               $(shell $(query) -C dv/unit/$u builds BUILD_DIR=$(TEST_DIR)/unit/$u)))
DV_RUN_BUILDS := $(if $(filter dv,$(TEST_DIRS)),$(shell $(query) -C dv runs BUILD_DIR=$(TEST_DIR)/dv))
EM_RUN_BUILDS := $(if $(filter dv/em,$(TEST_DIRS)),$(shell $(query) -C dv/em runs BUILD_DIR=$(TEST_DIR)/em))
PROOFS := $(shell $(query) -C formal proofs)
endif
DV_RUNS := $(foreach rb,$(DV_RUN_BUILDS),dv.$(firstword $(subst :, ,$(rb))))
EM_RUNS := $(foreach rb,$(EM_RUN_BUILDS),em.$(firstword $(subst :, ,$(rb))))
TEST_RUNS := $(UNIT_RUNS) $(DV_RUNS) $(EM_RUNS)
PROOF_JOBS := $(addprefix formal.,$(PROOFS))
# Builds by own time plus longest run, then runs and proofs by time (60 s for a job that the
# table lacks). $1: "<run>:<build>" pairs, $2: jobs without a build.
define order_jobs
$(shell printf '%s %s\n' $(subst :, ,$1) $(foreach j,$2,$j -) | awk -v table=$(RUN_TIMES) '
  BEGIN { while ((getline line < table) > 0) if (line !~ /^#/) { split(line, f, " "); t[f[1]] = f[2] } }
  function time(id) { return (id in t) ? t[id] : 60 }
  { if ($$2 != "-") { b = time($$2) + time($$1); if (b > prio[$$2]) prio[$$2] = b }
    print 1, time($$1), $$1 }
  END { for (b in prio) print 0, prio[b], b }' | sort -k1,1n -k2,2nr -k3,3 | cut -d' ' -f3)
endef
TEST_PAIRS := $(foreach j,$(UNIT_RUNS),$j:build.$j) \
              $(foreach rb,$(DV_RUN_BUILDS),dv.$(firstword $(subst :, ,$(rb))):build.dv.$(lastword $(subst :, ,$(rb)))) \
              $(foreach rb,$(EM_RUN_BUILDS),em.$(firstword $(subst :, ,$(rb))):build.em.$(lastword $(subst :, ,$(rb))))
TEST_SCHEDULE := $(call order_jobs,$(TEST_PAIRS),$(if $(filter formal,$(MAKECMDGOALS)),$(PROOF_JOBS)))
FORMAL_SCHEDULE := $(if $(filter test,$(MAKECMDGOALS)),$(TEST_SCHEDULE),$(call order_jobs,,$(PROOF_JOBS)))

# One job: command $2 with its output in <id>.log, exit code in <id>.rc, wall seconds in
# <id>.time and, where GNU time is installed, "wall user system" seconds and peak resident
# kilobytes in <id>.cpu; a run ($3: its build) fails without running if its build failed.
time_job = $(if $(wildcard /usr/bin/time),/usr/bin/time -f "%e %U %S %M" -o $(JOB_DIR)/$1.cpu)
job = mkdir -p $(JOB_DIR); start=$$(date +%s); \
  if [ -z "$3" ] || [ "$$(cat $(JOB_DIR)/$3.rc 2>/dev/null)" = 0 ]; then \
    $(call time_job,$1) $2 > $(JOB_DIR)/$1.log 2>&1; echo $$? > $(JOB_DIR)/$1.rc; \
  else echo "build $3 failed (log $(JOB_DIR)/$3.log)" > $(JOB_DIR)/$1.log; echo 1 > $(JOB_DIR)/$1.rc; fi; \
  echo $$(( $$(date +%s) - start )) > $(JOB_DIR)/$1.time; \
  echo "$1: rc $$(cat $(JOB_DIR)/$1.rc), $$(cat $(JOB_DIR)/$1.time) s"

$(JOB_DIR)/build.unit.%.rc: FORCE
	+@$(call job,build.unit.$*,$(sub_make) -C dv/unit/$(call dot_word,$*,1) \
	  build.$(call dot_word,$*,2) BUILD_DIR=$(TEST_DIR)/unit/$(call dot_word,$*,1))
$(JOB_DIR)/unit.%.rc: $(JOB_DIR)/build.unit.%.rc FORCE
	+@$(call job,unit.$*,$(sub_make) -C dv/unit/$(call dot_word,$*,1) \
	  run.$(call dot_word,$*,2) BUILD_DIR=$(TEST_DIR)/unit/$(call dot_word,$*,1),build.unit.$*)
$(JOB_DIR)/build.dv.%.rc: FORCE
	+@$(call job,build.dv.$*,$(sub_make) -C dv build.$* BUILD_DIR=$(TEST_DIR)/dv)
$(JOB_DIR)/dv.%.rc: FORCE
	+@$(call job,dv.$*,$(sub_make) -C dv run.$* BUILD_DIR=$(TEST_DIR)/dv,$(build_of.dv.$*))
$(foreach rb,$(DV_RUN_BUILDS),$(eval build_of.dv.$(firstword $(subst :, ,$(rb))) := \
  build.dv.$(lastword $(subst :, ,$(rb)))))
$(foreach r,$(DV_RUNS),$(eval $(JOB_DIR)/$r.rc: $(JOB_DIR)/$(build_of.$r).rc))
$(JOB_DIR)/build.em.%.rc: FORCE
	+@$(call job,build.em.$*,$(sub_make) -C dv/em build.$* BUILD_DIR=$(TEST_DIR)/em)
$(JOB_DIR)/em.%.rc: FORCE
	+@$(call job,em.$*,$(sub_make) -C dv/em run.$* BUILD_DIR=$(TEST_DIR)/em,$(build_of.em.$*))
$(foreach rb,$(EM_RUN_BUILDS),$(eval build_of.em.$(firstword $(subst :, ,$(rb))) := \
  build.em.$(lastword $(subst :, ,$(rb)))))
$(foreach r,$(EM_RUNS),$(eval $(JOB_DIR)/$r.rc: $(JOB_DIR)/$(build_of.$r).rc))
$(JOB_DIR)/formal.%.rc: FORCE
	+@$(call job,formal.$*,$(sub_make) -C formal $* BUILD_DIR=$(abspath $(BUILD))/formal)

# Mutants (dv/mutants/mutants.tsv, deliberate test bugs, each on a copy): with `mutants` among
# the goals each one is a job behind the unmutated runs of its test (unit:<u> and
# mutants:<u>_short: every run of dv/unit/<u>; unit:<u>:<build>[:<test>]: that build's run;
# top:<t>: dv.<t>@1; top_em:<t>: em.<t>@1 of dv/em), so it starts once those pass, with the
# compiler cache warm, in the slots that the longest runs leave free. A mutant whose
# unmutated test failed (a top-level run: exit code 0 but no PASS) or is not in the job list
# is not run, and counts as not killed.
MUTANT_BUILD := $(abspath $(BUILD))/mutants
ifneq ($(filter mutants,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1 "=" $$7}' dv/mutants/mutants.tsv)
endif
MUTANT_IDS := $(foreach r,$(MUTANT_ROWS),$(firstword $(subst =, ,$r)))
test_word = $(word $2,$(subst :, ,$1))
unmutated_runs = $(if $(filter top:%,$1),dv.$(patsubst top:%,%,$1)@1,\
  $(if $(filter top_em:%,$1),$(filter em.$(patsubst top_em:%,%,$1)@1,$(EM_RUNS)),\
  $(filter unit.$(patsubst %_short,%,$(call test_word,$1,2)).$(or $(call test_word,$1,3),%),$(UNIT_RUNS))))
$(foreach r,$(MUTANT_ROWS),$(eval $(JOB_DIR)/mutant.$(firstword $(subst =, ,$r)).rc: \
  $(addprefix $(JOB_DIR)/,$(addsuffix .rc,$(call unmutated_runs,$(lastword $(subst =, ,$r)))))))
$(JOB_DIR)/mutant.%.rc: FORCE
	+@mkdir -p $(JOB_DIR) $(MUTANT_BUILD)/$*; start=$$(date +%s); failed=0; \
	for run in $(basename $(notdir $(filter %.rc,$^))); do \
	  case $$run in dv.*|em.*) \
	    [ "$$(cat $(TEST_DIR)/$${run%%.*}/logs/$${run#*.}.res 2>/dev/null)" = PASS ] || failed=1;; esac; \
	done; \
	if cat $(filter %.rc,$^) /dev/null | grep -qv '^0$$' || [ -z "$(filter %.rc,$^)" ] || [ $$failed = 1 ]; then \
	  echo "$* NOT_RUN (its unmutated test failed or has no run)" | tee $(MUTANT_BUILD)/$*/result \
	    > $(JOB_DIR)/mutant.$*.log; echo 1 > $@; \
	else \
	  $(call time_job,mutant.$*) env MUTANT_BUILD=$(MUTANT_BUILD) dv/mutants/run_mutant.sh $* \
	    > $(JOB_DIR)/mutant.$*.log 2>&1; echo $$? > $@; \
	fi; echo $$(( $$(date +%s) - start )) > $(JOB_DIR)/mutant.$*.time; cat $(JOB_DIR)/mutant.$*.log

# A unit run passes on exit code 0 with its "N passed, 0 failed" lines; a top-level run on
# its PASSED line (dv/Makefile), unless dv/known_failures.txt lists the test. runs.txt
# lists each run, its outcome and its coverage data for `make coverage`.
KNOWN_FAILURES := dv/known_failures.txt
.PHONY: test
test: $(TEST_SCHEDULE:%=$(JOB_DIR)/%.rc)
	@passed=0; failed=0; known=0; mkdir -p $(TEST_DIR); : > $(TEST_DIR)/runs.txt; \
	for id in $(TEST_RUNS); do \
	  log=$(JOB_DIR)/$$id.log; rc=$$(cat $(JOB_DIR)/$$id.rc 2>/dev/null); \
	  secs=$$(cat $(JOB_DIR)/$$id.time 2>/dev/null); \
	  case $$id in \
	  unit.*) u=$${id#unit.}; u=$${u%.*}; b=$${id##*.}; dat=$(TEST_DIR)/unit/$$u/$$b/coverage.dat; \
	    counts=$$(grep -oE "[0-9]+ passed, [0-9]+ failed" $$log 2>/dev/null | \
	      awk '{p += $$1; f += $$3; n++} END {if (n) print p " passed, " f " failed"}'); \
	    res=FAIL; case "$$rc $$counts" in "0 "*" 0 failed") res=PASS;; esac; \
	    echo "$$res dv/unit/$$u $$b: $${counts:-no summary} ($$secs s)";; \
	  dv.*|em.*) d=$${id%%.*}; r=$${id#*.}; t=$${r%@*}; logs=$(TEST_DIR)/$$d/logs; dat=$$logs/$$r.dat; \
	    [ -f $$logs/$$r.log ] && log=$$logs/$$r.log; \
	    if [ "$$rc" = 0 ] && [ "$$(cat $$logs/$$r.res 2>/dev/null)" = PASS ]; then res=PASS; \
	    elif grep -q "^$$t\b" $(KNOWN_FAILURES); then res=KNOWN; \
	      echo "known failure: $$r ($$(grep "^$$t\b" $(KNOWN_FAILURES) | cut -d' ' -f2-))"; \
	    else res=FAIL; echo "FAIL $$d $$r ($$secs s)"; fi;; \
	  esac; \
	  echo "$$id $$res $$dat" >> $(TEST_DIR)/runs.txt; \
	  case $$res in \
	    PASS) passed=$$((passed + 1));; \
	    KNOWN) known=$$((known + 1));; \
	    *) failed=$$((failed + 1)); echo "  log $$log"; grep -E "FAIL|Error|error" $$log | head -10;; \
	  esac; \
	done; \
	echo "top level: $(words $(DV_RUNS)) runs of ilx_top, $(words $(EM_RUNS)) of ilx_em_top; known failures: $$known"; \
	echo "$$passed passed, $$failed failed" | tee $(TEST_DIR)/result.txt; \
	[ $$failed = 0 ]

# dv/run_times.txt from the jobs of the last make test (and proofs, where they ran): the CPU
# seconds of each (user and system; for a simulation without them, the simulator's own
# figure; else the wall time), which hardly depend on the machine's load.
.PHONY: run-times
run-times:
	@{ echo "# Seconds of each job of make test and make formal, for the job order of dv/test.mk:"; \
	   echo "# CPU (user + system) where recorded, else the simulator's CPU figure, else wall time."; \
	   echo "# Written by make run-times from the jobs of commit $$(git rev-parse --short HEAD)."; \
	   for f in $(JOB_DIR)/*.time; do \
	     id=$$(basename $$f .time); cpu=; \
	     [ -f $(JOB_DIR)/$$id.cpu ] && cpu=$$(awk 'END {printf "%d", $$2 + $$3}' $(JOB_DIR)/$$id.cpu); \
	     [ -z "$$cpu" ] && cpu=$$(cat $(JOB_DIR)/$$id.log $(TEST_DIR)/$${id%%.*}/logs/$${id#*.}.log 2>/dev/null | \
	       sed -n 's/.*Verilator: cpu \([0-9.]*\) s.*/\1/p' | awk '{s += $$1} END {if (NR) printf "%d", s}'); \
	     echo "$$id $${cpu:-$$(cat $$f)}"; \
	   done | sort; \
	 } > $(RUN_TIMES).tmp && mv $(RUN_TIMES).tmp $(RUN_TIMES)
	@echo "$(RUN_TIMES): $$(grep -vc '^#' $(RUN_TIMES)) jobs"

# Nothing reached through a pattern rule (job results, binaries) is removed as intermediate.
.SECONDARY:
