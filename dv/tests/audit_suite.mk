# Audit tests of the top level against the Ilex-LPM interface (dv/tests/audit.sv);
# included by dv/Makefile.
EXTRA_TEST_SRCS += $(REPO)/dv/tests/audit.sv
EXTRA_TESTS += audit_route_status audit_full_node audit_cpl_hold audit_acl_order \
               audit_acl_edges audit_acl_cut_edges audit_acl_stall audit_reset_mid \
               audit_acl_rewrite audit_acl_top_rows audit_intake audit_replace_same_nh \
               audit_ecc_filter audit_acl_free_exact audit_reset_repair audit_intake_update \
               audit_route_backpressure audit_acl_order_backpressure \
               audit_cpl_epoch_route audit_cpl_epoch_acl
