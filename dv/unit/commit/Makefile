# ilx_commit unit test (Verilator, assertions on).
REPO      ?= $(abspath ../../..)
BUILD_DIR ?= build
VERILATOR ?= verilator

RTL := $(REPO)/rtl/ilx_pkg.sv \
       $(REPO)/rtl/ilx_commit.sv \
       $(REPO)/rtl/checkers/ilx_commit_chk.sv

# Testbench waivers: tb signals are left unread, and assertions sample the
# asynchronous reset synchronously in their disable clause.
VFLAGS := --binary --timing --assert -j 2 --build-jobs 2 \
          -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
          --top-module tb_commit -Mdir $(BUILD_DIR)/obj

.PHONY: run build clean

run: build
	$(BUILD_DIR)/obj/Vtb_commit

build: $(BUILD_DIR)/obj/Vtb_commit

$(BUILD_DIR)/obj/Vtb_commit: $(RTL) tb_commit.sv
	mkdir -p $(BUILD_DIR)/obj
	$(VERILATOR) $(VFLAGS) $(RTL) tb_commit.sv

clean:
	rm -rf $(BUILD_DIR)
