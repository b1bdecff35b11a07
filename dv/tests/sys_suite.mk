# System tests of the top-level testbench (everything at once); included by dv/Makefile.
EXTRA_TEST_SRCS += $(wildcard $(REPO)/dv/tests/sys_*.sv)
EXTRA_TESTS += sys_mix@1 sys_mix@2 sys_mix@3 sys_reclaim_race_1 sys_reclaim_race_2 \
               sys_reclaim_race_3 sys_reclaim_race_4 sys_output_credit sys_reset_phase
