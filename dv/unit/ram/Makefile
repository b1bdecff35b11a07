# ilx_ram_sp_ecc and ilx_ram_1r1w unit test.
TOP := tb_ram
RTL := ilx_pkg ilx_secded_pkg ilx_ram_pkg ilx_secded_enc ilx_secded_syn ilx_secded_cor \
       ilx_ram_sp_ecc ilx_ram_1r1w
MODELS := *.sv
TB := tb_ram_cfg.sv tb_ram_1r1w_cfg.sv tb_ram.sv
WARN := -Wno-fatal
include ../unit.mk
