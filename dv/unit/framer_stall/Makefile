# Command framer test with long ACL queue stalls.
TOP := tb_framer_stall
RTL := ilx_pkg ilx_cmd_framer ilx_regs_framer
TB := tb_framer_stall.sv
WARN := -Wno-fatal -Wno-lint -Wno-style
include ../unit.mk
