// Build parameters of the simulated exact-match top; dv/em/Makefile sets them per build.
`ifndef ILX_EM_TB_DEFS_SVH
`define ILX_EM_TB_DEFS_SVH
`ifndef ILX_EM_ROWS
`define ILX_EM_ROWS 1024
`endif
`ifndef ILX_EM_SEARCH
`define ILX_EM_SEARCH 128
`endif
`ifndef ILX_EM_SLOT_RATIO
`define ILX_EM_SLOT_RATIO 64
`endif
`endif
