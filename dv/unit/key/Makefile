# ilx_key unit test (Verilator): output credits against a testbench count.
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/key
VERILATOR ?= verilator
JOBS      ?= 2

RTL := $(REPO_ROOT)/rtl/ilx_pkg.sv \
       $(REPO_ROOT)/rtl/ilx_key.sv \
       $(REPO_ROOT)/rtl/checkers/ilx_key_chk.sv

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          -j $(JOBS) --build-jobs $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --top-module tb_key_credit --Mdir $(BUILD_DIR) -o Vtb_key_credit

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_key_credit
	$(BUILD_DIR)/Vtb_key_credit +verilator+seed+1 +verilator+rand+reset+2

$(BUILD_DIR)/Vtb_key_credit: $(RTL) tb_key_credit.sv
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VFLAGS) $(RTL) tb_key_credit.sv

clean:
	rm -rf $(BUILD_DIR)
