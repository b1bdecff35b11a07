# SymbiYosys proofs and covers of the allocator, the deferred-free lists and the pending ACL
# free slots, the route engine's scratch tracking and the exact-match update engine: `make run`
# (each proof and witness is also a target of its own).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD_DIR ?= $(REPO_ROOT)/build/formal
SBY ?= sby

# <sby file>.<task>; each must end PASS (an undecided proof fails)
PROOFS := alloc_pool.scratch alloc_pool.noscratch alloc_pool.count alloc_pool.count_errors \
          alloc_pool.cover alloc_pool.acl alloc_pool.acl_cover \
          alloc_dfl.safety4 alloc_dfl.safety32 alloc_dfl.progress4 \
          alloc_acl_pend.prove4 alloc_acl_pend.prove16 alloc_acl_pend.cover4 \
          upd_scratch.prove4 \
          em_upd.insert em_upd.drain em_upd.stalls
# <sby file>.<task>:<assertion>: a witness is a negated target, so each must end FAIL on
# that assertion (its trace is the witness); FAIL on any other, PASS or no result fails.
WITNESSES := em_upd.witness_move:c_insert_move em_upd.witness_drain:c_drain_ok
WITNESS_TASKS := $(foreach w,$(WITNESSES),$(word 1,$(subst :, ,$(w))))

proof_file = $(word 1,$(subst ., ,$(1)))
proof_task = $(word 2,$(subst ., ,$(1)))

.PHONY: run summary proofs clean $(PROOFS) $(WITNESS_TASKS)
run: $(PROOFS) $(WITNESS_TASKS)
	@$(MAKE) --no-print-directory summary

summary:
	@passed=0; failed=0; \
	for p in $(PROOFS); do \
	  if [ -f $(BUILD_DIR)/$$p/PASS ]; then passed=$$((passed + 1)); echo "PASS $$p"; \
	  else failed=$$((failed + 1)); echo "FAIL $$p (log $(BUILD_DIR)/$$p.log)"; fi; \
	done; \
	for w in $(WITNESSES); do \
	  p=$${w%%:*}; target=$${w#*:}; \
	  found=$$(grep -o "failed assertion [^ ]*\.$$target at *step [0-9]*" $(BUILD_DIR)/$$p.log 2>/dev/null | tail -1); \
	  if [ -f $(BUILD_DIR)/$$p/FAIL ] && [ -n "$$found" ]; then \
	    passed=$$((passed + 1)); echo "PASS $$p (witness $$target reached at" $${found##*at }")"; \
	  else failed=$$((failed + 1)); echo "FAIL $$p (witness $$target not found, log $(BUILD_DIR)/$$p.log)"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed = 0 ]

proofs:
	@echo $(PROOFS) $(WITNESS_TASKS)

$(PROOFS) $(WITNESS_TASKS):
	@mkdir -p $(BUILD_DIR)
	@echo "sby $@"
	-@$(SBY) -f -d $(BUILD_DIR)/$@ $(call proof_file,$@).sby $(call proof_task,$@) \
	  > $(BUILD_DIR)/$@.log 2>&1

clean:
	rm -rf $(BUILD_DIR)
