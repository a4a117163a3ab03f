export PLATFORM = ihp-sg13g2

# the flow runs from build/synth, so every path is absolute
BCP_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# UNIT picks a layout unit; any other value (a module name for make
# synth-unit) or none leaves the full block
BCP_LAYOUT_UNITS = ingress merge calib coinc lor hist list regs
BCP_UNIT := $(filter $(UNIT),$(BCP_LAYOUT_UNITS))

export VERILOG_FILES = $(addprefix $(BCP_ROOT)/,$(filter-out +% -%,$(file <$(BCP_ROOT)/rtl/bcp.f)))
export VERILOG_INCLUDE_DIRS = $(BCP_ROOT)/rtl
export VERILOG_DEFINES = -D BCP_USE_MACROS
export SDC_FILE = $(BCP_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Area script, and yosys's own adders in place of the flow's Kogge-Stone map,
# which any non-empty SYNTH_OPERATIONS_ARGS replaces. Sizing and buffering for
# timing are left to placement.
export ABC_AREA = 1
export SYNTH_OPERATIONS_ARGS = -extra-map +/techmap.v

# macros the RAM wrappers can map to, kept in step with bcp_ram_1p and bcp_ram_2p
BCP_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
BCP_SRAM_MACROS = \
	RM_IHPSG13_1P_2048x64_c2_bm_bist \
	RM_IHPSG13_1P_1024x64_c2_bm_bist \
	RM_IHPSG13_1P_256x64_c2_bm_bist \
	RM_IHPSG13_2P_256x32_c2_bm_bist \
	RM_IHPSG13_2P_64x32_c2

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# read by every stage before the design is loaded
export PLATFORM_TCL = $(BCP_ROOT)/syn/sta_setup.tcl

# layout units
ifeq ($(BCP_UNIT),)
export DESIGN_NAME = bcp_top
else
export DESIGN_NICKNAME = $(BCP_UNIT)
export CORE_MARGIN = 20
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(BCP_ROOT)/syn/macro_place.tcl
export PDN_TCL = $(BCP_ROOT)/syn/pdn.tcl
export POST_FINAL_REPORT_TCL = $(BCP_ROOT)/syn/pnr_final.tcl

# Left to itself the clock tree builder buffers the net behind every latch-row
# clock gate with two or three sg13g2_buf_16 or sg13g2_buf_8, even where the
# row has nine sinks within a few microns. That added 58,000 um2 to the LOR
# unit. syn/cts_nets.tcl gives the builder the clock input and only the gated
# nets that need a tree, with small buffers.
export PRE_CTS_TCL = $(BCP_ROOT)/syn/cts_nets.tcl
endif

ifeq ($(BCP_UNIT),ingress)
export DESIGN_NAME = bcp_ingress
BCP_SRAM_MACROS =
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# At a placement density of 0.60 the detailed router still had 4,173
# violations at 30 % of its first iteration in the merge, and 16,161 after
# the second iteration in LOR binning, so the units without macros get a
# larger core and a lower density, which leave more tracks between cells.
ifeq ($(BCP_UNIT),merge)
export DESIGN_NAME = bcp_merge
BCP_SRAM_MACROS =
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# The two calibration macros are 784 um wide and stack to 963 um, so the die
# is set by them and the cells take the strip beside them and the channel
# between them.
ifeq ($(BCP_UNIT),calib)
export DESIGN_NAME = bcp_calib
BCP_SRAM_MACROS = RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist
export DIE_AREA = 0 0 1250 1250
export CORE_AREA = 20 20 1230 1230
export PLACE_DENSITY = 0.55
endif

ifeq ($(BCP_UNIT),coinc)
export DESIGN_NAME = bcp_coinc
BCP_SRAM_MACROS = RM_IHPSG13_2P_64x32_c2
export DIE_AREA = 0 0 1300 1300
export CORE_AREA = 20 20 1280 1280
export PLACE_DENSITY = 0.60
endif

ifeq ($(BCP_UNIT),lor)
export DESIGN_NAME = bcp_lor
BCP_SRAM_MACROS =
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

ifeq ($(BCP_UNIT),hist)
export DESIGN_NAME = bcp_hist
BCP_SRAM_MACROS =
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# the list writer and the AXI arbiter share one layout through a wrapper that
# connects them as bcp_top does
ifeq ($(BCP_UNIT),list)
export DESIGN_NAME = bcp_list_axi
export VERILOG_FILES += $(BCP_ROOT)/syn/bcp_list_axi.v
BCP_SRAM_MACROS = RM_IHPSG13_2P_64x32_c2
export DIE_AREA = 0 0 900 620
export CORE_AREA = 20 20 880 600
export PLACE_DENSITY = 0.55

# The macros with their halos cover the top and bottom edges up to x = 763 and
# the left edge outside the channel between them. Pins there left global route
# with overflow under the bottom macro, so they are kept off these spans.
export PLACE_PINS_ARGS = -exclude bottom:0-765 -exclude top:0-765 -exclude left:0-138 \
	-exclude left:482-620

# Hold is repaired before detailed route, and the routed wires of the short
# W ready path took 0.23 ns of the 0.2 ns margin, so this unit repairs to 0.3 ns.
export HOLD_SLACK_MARGIN = 0.3
endif

ifeq ($(BCP_UNIT),regs)
export DESIGN_NAME = bcp_regs
BCP_SRAM_MACROS =
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

export ADDITIONAL_LEFS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
