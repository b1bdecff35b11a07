# SymbiYosys proofs and covers of the allocator and the deferred-free lists: `make run`.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD_DIR ?= $(REPO_ROOT)/build/formal
SBY ?= sby

# <sby file>.<task>; each must end PASS (an undecided proof fails)
PROOFS := alloc_pool.scratch alloc_pool.noscratch alloc_pool.count alloc_pool.count_errors \
          alloc_pool.cover alloc_pool.acl alloc_pool.acl_cover \
          alloc_dfl.safety4 alloc_dfl.safety32 alloc_dfl.progress4

proof_file = $(word 1,$(subst ., ,$(1)))
proof_task = $(word 2,$(subst ., ,$(1)))

.PHONY: run clean $(PROOFS)
run: $(PROOFS)
	@passed=0; failed=0; \
	for p in $(PROOFS); do \
	  if [ -f $(BUILD_DIR)/$$p/PASS ]; then passed=$$((passed + 1)); echo "PASS $$p"; \
	  else failed=$$((failed + 1)); echo "FAIL $$p"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed = 0 ]

$(PROOFS):
	@mkdir -p $(BUILD_DIR)
	@echo "sby $@"
	-@$(SBY) -f -d $(BUILD_DIR)/$@ $(call proof_file,$@).sby $(call proof_task,$@) \
	  > $(BUILD_DIR)/$@.log 2>&1

clean:
	rm -rf $(BUILD_DIR)

# Route engine scratch tracking (k-induction)
UPD_PROOFS := upd_scratch.prove4
PROOFS += $(UPD_PROOFS)
.PHONY: $(UPD_PROOFS)
run: $(UPD_PROOFS)
$(UPD_PROOFS):
	@mkdir -p $(BUILD_DIR)
	@echo "sby $@"
	-@$(SBY) -f -d $(BUILD_DIR)/$@ $(call proof_file,$@).sby $(call proof_task,$@) \
	  > $(BUILD_DIR)/$@.log 2>&1
