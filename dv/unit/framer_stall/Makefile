# Command framer test with long ACL queue stalls (Verilator).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/framer_stall
VERILATOR ?= verilator
JOBS      ?= 2

RTL := $(REPO_ROOT)/rtl/ilx_pkg.sv \
       $(REPO_ROOT)/rtl/ilx_regs_framer.sv

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          -j $(JOBS) --build-jobs $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --top-module tb_framer_stall --Mdir $(BUILD_DIR) -o Vtb_framer_stall

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_framer_stall
	$(BUILD_DIR)/Vtb_framer_stall +verilator+seed+1 +verilator+rand+reset+2

$(BUILD_DIR)/Vtb_framer_stall: $(RTL) tb_framer_stall.sv
	mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VFLAGS) $(RTL) tb_framer_stall.sv

clean:
	rm -rf $(BUILD_DIR)
