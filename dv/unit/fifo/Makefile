# ilx_fifo unit test.
TOP := tb_fifo
RTL := ilx_pkg ilx_secded_pkg ilx_ram_pkg ilx_secded_enc ilx_secded_syn ilx_secded_cor \
       ilx_ram_1r1w ilx_fifo checkers/ilx_fifo_chk
MODELS := *.sv
TB := tb_fifo_cfg.sv tb_fifo.sv
WARN := -Wno-fatal
include ../unit.mk
