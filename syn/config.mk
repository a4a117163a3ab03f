export DESIGN_NAME = bcp_top
export PLATFORM    = ihp-sg13g2

# the flow runs from build/synth, so every path is absolute
BCP_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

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

export ADDITIONAL_LEFS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(BCP_SRAM_MACROS),$(BCP_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
