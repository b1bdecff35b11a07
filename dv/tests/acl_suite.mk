# ACL, ECC, register, command-framing and table-fit tests of the top-level testbench;
# included by dv/Makefile.
EXTRA_TB_SRCS += $(TB_DIR)/ilx_acl_pkg.sv $(TB_DIR)/ilx_ref_acl.sv $(TB_DIR)/ilx_table_pkg.sv \
                 $(TB_DIR)/ilx_acl_tb.sv $(TB_DIR)/ilx_table_tb.sv
# acl_alloc_random builds on the packages of acl_double_free and acl_free_pending, so it
# comes after them.
ACL_RANDOM_SRC := $(REPO)/dv/tests/acl_alloc_random.sv
EXTRA_TEST_SRCS += $(filter-out $(ACL_RANDOM_SRC), \
                     $(wildcard $(REPO)/dv/tests/acl_*.sv $(REPO)/dv/tests/ecc_*.sv \
                                $(REPO)/dv/tests/regs_*.sv $(REPO)/dv/tests/cmd_*.sv \
                                $(REPO)/dv/tests/fit_*.sv)) $(ACL_RANDOM_SRC)
EXTRA_TESTS += regs_access cmd_hostile ecc_inject ecc_log ecc_acl_map fit_layout fit_load \
               acl_replace acl_exhaust acl_commit_churn acl_replace_rpb4 acl_deep_cut \
               acl_deep_cut_rpb4 acl_node_range ecc_result_fifo ecc_cmd_fifo ecc_cpl_fifo \
               ecc_acl_rebuild ecc_acl_rebuild_free ecc_acl_rebuild_empty ecc_acl_claim_again \
               ecc_acl_stage acl_double_free acl_double_free_stall acl_double_free_hold \
               acl_double_free_after_cpl acl_double_free_released acl_double_free_between \
               acl_double_free_pools acl_double_free_tree acl_double_free_rpb4 \
               acl_free_pending_rebuild acl_free_pending_claim acl_free_pending_claim_ecc \
               acl_free_pending_claim_ecc_behind \
               acl_free_pending_overlap acl_free_pending_alloc acl_free_pending_alloc_stall \
               acl_alloc_random acl_alloc_random_stall acl_alloc_random_slot16 \
               acl_alloc_random_ecc
PERF_TESTS += fit_full

# The small build carries full-size ACL memories (8 rules per bucket); 4 rules per bucket
# are in the vrf4k build (dv/tests/param_suite.mk).
BUILD_acl_replace_rpb4 := vrf4k
BUILD_acl_deep_cut_rpb4 := vrf4k
BUILD_acl_double_free_rpb4 := vrf4k
BUILD_fit_full := full
# The full table load takes hours, as in route_perf.
TIMEOUT_fit_full ?= 14400
