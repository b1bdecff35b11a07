// Build parameters of the simulated top; the dv Makefile sets them per build.
`ifndef ILX_TB_DEFS_SVH
`define ILX_TB_DEFS_SVH
`ifndef ILX_VRF_COUNT
`define ILX_VRF_COUNT 64
`endif
`ifndef ILX_NODE_DEPTH
`define ILX_NODE_DEPTH 1024
`endif
`ifndef ILX_RESULT_DEPTH
`define ILX_RESULT_DEPTH 2048
`endif
`ifndef ILX_CUT_DEPTH
`define ILX_CUT_DEPTH 4096
`endif
`ifndef ILX_RULE_ROWS
`define ILX_RULE_ROWS 1024
`endif
`ifndef ILX_RULES_PER_BUCKET
`define ILX_RULES_PER_BUCKET 8
`endif
`ifndef ILX_ACL_TABLES
`define ILX_ACL_TABLES 64
`endif
`ifndef ILX_OUT_CREDITS
`define ILX_OUT_CREDITS 46
`endif
`ifndef ILX_ACL_STAGE_DEPTH
`define ILX_ACL_STAGE_DEPTH 4
`endif
`ifndef ILX_SLOT_RATIO
`define ILX_SLOT_RATIO 64
`endif
`endif
