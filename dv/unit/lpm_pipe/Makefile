# Lookup pipe unit test: the full test on a small build, then a smoke run of a
# default-size build.
TOP := tb_lpm_pipe
RTL := ilx_pkg ilx_secded_pkg ilx_ram_pkg ilx_lpm_pkg ilx_secded_enc ilx_secded_syn \
       ilx_secded_cor ilx_ram_sp_ecc ilx_ecc_evt_reg ilx_lpm_vrf_stage ilx_lpm_node_stage \
       ilx_lpm_result_stage ilx_lpm_pipe checkers/ilx_lpm_pipe_chk
MODELS := ilx_sram_sp_model.sv fakeram7_*.sv
TB := lpm_model_pkg.sv tb_lpm_pipe.sv
WARN := -Wno-fatal -Wno-lint -Wno-style
BUILDS := small full
PARAMS_small := -GVRF_COUNT=64 -GNODE_DEPTH=1024 -GRESULT_DEPTH=4096
# The default-size build runs few keys.
PARAMS_full := -GVRF_COUNT=4096 -GNODE_DEPTH=16384 -GRESULT_DEPTH=98304 -GKEYS_PER_PHASE=1500 \
               -GSMOKE=1
RUN_ARGS = +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2
include ../unit.mk
