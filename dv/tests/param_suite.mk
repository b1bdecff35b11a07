# Tests across the build parameters (VRF count, node bank depth, rules per bucket); included
# by dv/Makefile. Builds other than the ones under test keep the reduced sizes.
EXTRA_TEST_SRCS += $(wildcard $(REPO)/dv/tests/param_*.sv)
EXTRA_TESTS += param_regs param_regs_acl4 param_regs_node2k param_regs_vrf4k param_regs_node16k \
               param_vrf_top param_vrf_top_vrf4k param_levels param_levels_node16k \
               param_levels_vrf4k param_fill_v4 param_fill_v6 param_acl_bucket \
               param_acl_bucket_rpb4 param_acl_bank_range_rpb4 param_fill_half_node16k
PERF_TESTS += param_regs_full

# VRF_COUNT at the top of its range (64 is the small build), with 4 rules per bucket (8 in
# the small build) and full-size ACL memories.
DEFINES_vrf4k := ILX_VRF_COUNT=4096 ILX_NODE_DEPTH=1024 ILX_RESULT_DEPTH=2048 \
                 ILX_CUT_DEPTH=4096 ILX_RULE_ROWS=1024 ILX_RULES_PER_BUCKET=4
# NODE_DEPTH at the top of its range (1K is the small build); the result bank takes the
# results of a node bank filled past half. Its allocator maps (256 x 137 bits a bank) are
# macros that can flip bits, as they are not at 1K.
DEFINES_node16k := ILX_VRF_COUNT=64 ILX_NODE_DEPTH=16384 ILX_RESULT_DEPTH=8192 \
                   ILX_CUT_DEPTH=1024 ILX_RULE_ROWS=256 ILX_RULES_PER_BUCKET=8
BUILD_param_regs_acl4 := vrf4k
BUILD_param_acl_bucket_rpb4 := vrf4k
BUILD_param_acl_bank_range_rpb4 := vrf4k
BUILD_param_regs_node2k := node16k
BUILD_param_regs_vrf4k := vrf4k
BUILD_param_vrf_top_vrf4k := vrf4k
BUILD_param_levels_vrf4k := vrf4k
BUILD_param_regs_node16k := node16k
BUILD_param_levels_node16k := node16k
BUILD_param_fill_half_node16k := node16k
BUILD_param_regs_full := full
