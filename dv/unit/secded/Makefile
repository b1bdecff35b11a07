# SECDED unit test (Verilator).
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/secded
VERILATOR ?= verilator
JOBS ?= 2

SOURCES := $(REPO_ROOT)/rtl/ilx_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_secded_pkg.sv \
           $(REPO_ROOT)/rtl/ilx_secded_enc.sv \
           $(REPO_ROOT)/rtl/ilx_secded_syn.sv \
           $(REPO_ROOT)/rtl/ilx_secded_cor.sv \
           tb_secded_width.sv \
           tb_secded.sv

.PHONY: run clean
run: $(BUILD_DIR)/Vtb_secded
	$(BUILD_DIR)/Vtb_secded +verilator+seed+1 +verilator+rand+reset+2

$(BUILD_DIR)/Vtb_secded: $(SOURCES)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j $(JOBS) --build-jobs $(JOBS) \
	  --top-module tb_secded --Mdir $(BUILD_DIR) -o Vtb_secded $(SOURCES)

clean:
	rm -rf $(BUILD_DIR)
