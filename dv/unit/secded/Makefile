# SECDED unit test.
TOP := tb_secded
RTL := ilx_pkg ilx_secded_pkg ilx_secded_enc ilx_secded_syn ilx_secded_cor
TB := tb_secded_width.sv tb_secded.sv
WARN := -Wno-fatal
# Built without --x-initial/--x-assign options (Verilator's defaults).
XFLAGS :=
include ../unit.mk
