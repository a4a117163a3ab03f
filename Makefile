# Top modules of lint and elab. A list runs the flows once per module. Shipped
# modules that bcp_top does not instantiate are their own tops, so they are
# linted too.
TOP ?= bcp_top bcp_clock_gate

RTL_LIST := rtl/bcp.f
BUILD_DIR := build

SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
CELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

.PHONY: all pdk-check
all: lint elab

pdk-check:
	@test -d "$(SRAM_DIR)" -a -d "$(CELL_DIR)" || { echo "PDK_ROOT does not point to an IHP SG13G2 PDK"; exit 1; }

include mk/lint.mk
include mk/elab.mk
include mk/tb.mk
include mk/test.mk
include mk/coverage.mk
include mk/formal.mk
include mk/synth.mk
include mk/pnr.mk
include mk/gl.mk
