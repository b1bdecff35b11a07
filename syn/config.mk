# ORFS configuration for make pnr: one unit of Ilex-LPM (ILX_UNIT) at the reduced sizes of
# reduced.mk, ASAP7, timed at the slow (WC) and fast (BC) corners with constraints.sdc.
ILX_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ILX_REPO := $(abspath $(ILX_SYN_DIR)/..)
include $(ILX_SYN_DIR)reduced.mk

ILX_UNIT ?= ilx_key
export DESIGN_NAME = $(ILX_UNIT)
export DESIGN_NICKNAME = ilx
export PLATFORM = asap7

# A unit is an RTL module, or a layout harness in syn/ that joins two of them across a path
# that only the whole block holds.
ILX_UNIT_SV := $(firstword $(wildcard $(ILX_SYN_DIR)$(ILX_UNIT).sv $(foreach d,rtl rtl/common rtl/em,$(ILX_REPO)/$d/$(ILX_UNIT).sv)))
# Exact-match units and harnesses (ilx_em_*) take rtl/ilx_em.f and EM_REDUCED_PARAMS, the
# others rtl/ilx.f and REDUCED_PARAMS. Listed files not yet present are left out (a unit that
# needs one then fails to link).
ILX_EM_UNIT := $(filter ilx_em_%,$(ILX_UNIT))
ILX_UNIT_F := $(if $(ILX_EM_UNIT),rtl/ilx_em.f,rtl/ilx.f)
ILX_EM_OWN_PARAMS := $(EM_REDUCED_PARAMS_$(ILX_UNIT))  # a unit's own sizes replace the block's
ILX_EM_PARAMS := $(ILX_EM_OWN_PARAMS) $(filter-out \
  $(foreach p,$(ILX_EM_OWN_PARAMS),$(firstword $(subst =, ,$(p)))=%),$(EM_REDUCED_PARAMS))
ILX_UNIT_REDUCED := $(if $(ILX_EM_UNIT),$(ILX_EM_PARAMS),$(REDUCED_PARAMS))
# Design files from the file list (bound checkers are simulation only), and the harness.
export VERILOG_FILES = $(wildcard $(addprefix $(ILX_REPO)/,$(filter-out rtl/checkers/%,\
  $(filter %.sv,$(shell sed 's|//.*||' $(ILX_REPO)/$(ILX_UNIT_F)))))) \
  $(filter $(ILX_SYN_DIR)%,$(ILX_UNIT_SV))
# The unit takes those reduced sizes that it declares as parameters.
ILX_UNIT_PARAMS := $(shell sed -n 's/^ *parameter  *int  *unsigned  *\([A-Z_]*\) .*/\1/p' \
  $(ILX_UNIT_SV))
# Sub-units stand for level 0 and pool 0, whose bank is four quarters of NODE_DEPTH (ilx_pkg),
# with the node scratch block of ilx_alloc (64 words at the top of the bank).
ILX_LEVEL0_DEPTH := $(patsubst NODE_DEPTH=%,%,$(filter NODE_DEPTH=%,$(REDUCED_PARAMS)))
ILX_SUB_PARAMS_ilx_lpm_node_stage = BANK_DEPTH=$(ILX_LEVEL0_DEPTH)
ILX_SUB_PARAMS_ilx_alloc_pool = DEPTH=$(ILX_LEVEL0_DEPTH) SCRATCH_EN=1 \
  SCRATCH_BASE=$(shell echo $$(($(ILX_LEVEL0_DEPTH) - 64))) SCRATCH_ORDER=6
export VERILOG_TOP_PARAMS = $(strip $(subst =, ,$(filter $(addsuffix =%,$(ILX_UNIT_PARAMS)),$(ILX_UNIT_REDUCED)) \
  $(ILX_SUB_PARAMS_$(ILX_UNIT))))
export SDC_FILE = $(ILX_SYN_DIR)constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit=1000000
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# RAM wrappers tile these macros (see the choice table in ilx_ram_pkg).
ILX_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(ILX_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ILX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = $(or $(ILX_MACRO_PLACE_HALO_$(ILX_UNIT)),2 2)
# The exact-match pipe's 20 way macros sit in rows 4 um apart at a 2 um halo, which leaves
# M2 rail channels too narrow for the power grid to connect (PDN-0179).
ILX_MACRO_PLACE_HALO_ilx_em_pipe = 5 5
# The hash unit's five matrices are flops by design (every row hashed in one cycle); Yosys
# infers their row writes as a 6,816-bit memory, past the flow's 4,096-bit check.
ifeq ($(ILX_UNIT),ilx_em_hash)
export SYNTH_MEMORY_MAX_BITS = 8192
endif
export PLACE_DENSITY = 0.60
# Narrow units are pin-bound: the die edge needs about two pin slots (0.1 um) per port bit.
# The detailed router's memory grows with the die's area (about 14 GB for ilx_regs at 20%),
# so a unit takes the highest utilization whose edge still holds its pins with a margin
# (ilx_regs: 4,130 port bits, 7,500 slots at 20%, about 5,700 at 35%).
ILX_CORE_UTILIZATION_ilx_key = 15
ILX_CORE_UTILIZATION_ilx_commit = 30
ILX_CORE_UTILIZATION_ilx_regs = 35
ILX_CORE_UTILIZATION_ilx_regs_ecc_log = 25
ILX_CORE_UTILIZATION_ilx_regs_framer = 25
ILX_CORE_UTILIZATION_ilx_regs_apb = 25
ILX_CORE_UTILIZATION_ilx_regs_counters = 30
ILX_CORE_UTILIZATION_ilx_regs_cpl_merge = 15
# The ACL bucket's eight rule-bank macros leave little room beside their pins: at 40% one of
# its write-data flops found no legal site in detailed placement (DPL-0036).
ILX_CORE_UTILIZATION_ilx_acl_bucket = 35
ILX_CORE_UTILIZATION_ilx_lpm_upd_ctrl = 18
ILX_CORE_UTILIZATION_ilx_lpm_upd_node_copy = 15
ILX_CORE_UTILIZATION_ilx_lpm_upd_result_copy = 15
ILX_CORE_UTILIZATION_ilx_alloc_dfl = 15
# Exact-match sub-units: the search has 3,260 port bits (4,307 um^2 after synthesis), the
# control 5,090 (3,081 um^2), which at 20% leaves about 5,200 slots, so it takes 18% (5,450),
# as ilx_lpm_upd_ctrl does.
ILX_CORE_UTILIZATION_ilx_em_upd_search = 20
ILX_CORE_UTILIZATION_ilx_em_upd_ctrl = 18
# The result bank's 2048-word macros are 166.6 um tall, past the side of a 40% core.
ILX_CORE_UTILIZATION_ilx_lpm_result_stage = 30
ILX_CORE_UTILIZATION_ilx_result_stage_fifo = 30
export CORE_UTILIZATION = $(or $(ILX_CORE_UTILIZATION_$(ILX_UNIT)),40)

# CTS gives macro clock pins a tree of their own and balances it against the register tree with
# delay buffers. The ACL bucket's eight rule-bank macros are too few for that tree to cluster
# (it takes more than ten), so each of its two leaf buffers drives four macro pins over a long
# wire (about 170 ps at BC), whose RC delay does not shrink at the fast corner as buffers do.
# Without the split (-no_insertion_delay; the fakeram libraries give no insertion delay) the
# macros are sinks of the one tree. A set cluster size and diameter lift the load limit that
# would leave a 25 fF macro pin alone on an H-tree branch, so each macro shares a leaf buffer
# within 20 um with the flops around its clock pin. CTS_ARGS replaces the flow's arguments.
ILX_CTS_ARGS_ilx_acl_bucket = -sink_clustering_enable -repair_clock_nets -no_insertion_delay \
  -sink_clustering_size 30 -sink_clustering_max_diameter 20
ifneq ($(ILX_CTS_ARGS_$(ILX_UNIT)),)
export CTS_ARGS = $(ILX_CTS_ARGS_$(ILX_UNIT))
endif

# The bucket's write data goes from flops straight into macro pins whose 50 ps hold time is
# more than a flop's clock-to-Q at BC, so even on a balanced clock some 1,400 bits need
# hold buffers. They are repaired right after CTS with a margin, since the flow's repair after
# global route takes hours on that many endpoints; 30 ps is for what routing adds once the
# macros' clock wires are short, and each picosecond of it costs hold buffers on every bit.
ILX_CTS_HOLD_MARGIN_ilx_acl_bucket = 30
ifneq ($(ILX_CTS_HOLD_MARGIN_$(ILX_UNIT)),)
export ILX_CTS_HOLD_MARGIN = $(ILX_CTS_HOLD_MARGIN_$(ILX_UNIT))
export POST_CTS_TCL = $(ILX_SYN_DIR)pnr_post_cts_hold.tcl
endif

# An ECC log's write pointer drives its register file's waddr_in through one inverter, and
# detailed routing makes the macro's clock later than global routing estimates: with the flow's
# hold repairs keeping 20 ps in hand that path still missed hold at BC by 1.3 ps after routing,
# so they keep 40. The completion FIFO's write pointer drives its register file the same way
# (+2.1 ps at BC before placement).
ILX_HOLD_SLACK_MARGIN_ilx_regs_ecc_log = 40
# The node stage's bank write data comes from input ports through two buffers into macros whose
# clock arrives about 55 ps after the port delays' reference flop: met at global route with no
# margin, it missed hold at BC by 9.6 ps after detailed routing.
ILX_HOLD_SLACK_MARGIN_ilx_lpm_node_stage = 20
ILX_HOLD_SLACK_MARGIN_ilx_regs_cpl_fifo = 20
# The exact-match registers' ECC log has the same write-pointer path into its register file
# (+12.2 ps at BC after global route in a run with the earlier SDC).
ILX_HOLD_SLACK_MARGIN_ilx_em_regs = 40
ifneq ($(ILX_HOLD_SLACK_MARGIN_$(ILX_UNIT)),)
export HOLD_SLACK_MARGIN = $(ILX_HOLD_SLACK_MARGIN_$(ILX_UNIT))
endif

# Per-corner slack, unrouted nets and cell figures for make pnr, after the final report.
export POST_FINAL_REPORT_TCL = $(ILX_SYN_DIR)pnr_report.tcl
