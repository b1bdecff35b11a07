# ilx_lpm_upd unit test (Verilator, assertions on): make run
REPO      ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO)/build/lpm_upd
VERILATOR ?= verilator
SEED      ?= 1

RTL := $(REPO)/rtl/ilx_pkg.sv \
       $(REPO)/rtl/ilx_lpm_upd_pkg.sv \
       $(REPO)/rtl/ilx_lpm_upd_plan.sv \
       $(REPO)/rtl/ilx_lpm_upd_ctrl.sv \
       $(REPO)/rtl/ilx_lpm_upd_node_copy.sv \
       $(REPO)/rtl/ilx_lpm_upd_result_copy.sv \
       $(REPO)/rtl/ilx_lpm_upd_walk.sv \
       $(REPO)/rtl/ilx_lpm_upd_scratch.sv \
       $(REPO)/rtl/ilx_lpm_upd.sv \
       $(REPO)/rtl/checkers/ilx_lpm_upd_chk.sv

# Testbench waivers: models leave fields unread and use plain blocking code;
# the model loops over whole banks are kept rolled (--unroll-count) to compile fast;
# assertions sample the asynchronous reset in their disable clause.
VFLAGS := --binary --timing --assert -j 2 --build-jobs 2 \
          -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
          -Wno-BLKSEQ -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-VARHIDDEN \
          --unroll-count 16 --top-module tb_lpm_upd -Mdir $(BUILD_DIR)/obj

.PHONY: run build clean

run: build
	$(BUILD_DIR)/obj/Vtb_lpm_upd +seed=$(SEED)

build: $(BUILD_DIR)/obj/Vtb_lpm_upd

$(BUILD_DIR)/obj/Vtb_lpm_upd: $(RTL) tb_lpm_upd.sv tb_lpm_upd_tests.svh
	mkdir -p $(BUILD_DIR)/obj
	$(VERILATOR) $(VFLAGS) $(RTL) tb_lpm_upd.sv

clean:
	rm -rf $(BUILD_DIR)
