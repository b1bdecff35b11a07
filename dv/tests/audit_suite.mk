# Audit tests of the top level against the interface specification (dv/tests/audit.sv);
# included by dv/Makefile.
EXTRA_TEST_SRCS += $(REPO)/dv/tests/audit.sv
EXTRA_TESTS += audit_route_status audit_full_node audit_cpl_hold audit_acl_order \
               audit_acl_edges audit_acl_cut_edges audit_acl_stall audit_reset_mid \
               audit_acl_rewrite audit_acl_top_rows audit_intake audit_replace_same_nh
