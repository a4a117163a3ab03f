# usage: make -C dv/unit/common [run-<configuration>] [SEEDS="1 2 3"]

ROOT := $(abspath ../../..)
BUILD_DIR := $(ROOT)/build/common
SEEDS ?= 1 2 3

SRAM_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

VERILATOR_FLAGS := --binary --timing --assert --quiet -j 0 \
	--timescale 1ns/1ps --x-assign unique --x-initial unique -I$(ROOT)/rtl $(COVERAGE_FLAGS)

# The macro configurations run the wrappers on the PDK functional models to
# check the address and bit mask mapping.
MACRO_FLAGS = $(ROOT)/mk/lint_waivers.vlt +define+FUNCTIONAL -GUSE_MACRO=1 \
	-y $(SRAM_VERILOG) \
	-v $(SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	-v $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_ideal.v \
	-v $(SRAM_VERILOG)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v

# configuration: module and parameters
latch_rf_8x38 := bcp_latch_rf -GDEPTH=8 -GWIDTH=38
latch_rf_5x7 := bcp_latch_rf -GDEPTH=5 -GWIDTH=7
latch_rf_8x38_latches := bcp_latch_rf -GDEPTH=8 -GWIDTH=38 -GUSE_LATCHES=1
sorter_8x18 := bcp_sorter -GDEPTH=8 -GKEY_W=18 -GDATA_W=24
sorter_5x6 := bcp_sorter -GDEPTH=5 -GKEY_W=6 -GDATA_W=8
sorter_8x18_ties := bcp_sorter -GDEPTH=8 -GKEY_W=18 -GDATA_W=24 -GTIES=1
fifo_4x20 := bcp_fifo -GDEPTH=4 -GWIDTH=20
fifo_2x1 := bcp_fifo -GDEPTH=2 -GWIDTH=1
fifo_16x72 := bcp_fifo -GDEPTH=16 -GWIDTH=72
ram_1p_6144x32 := bcp_ram_1p -GDEPTH=6144 -GWIDTH=32
ram_1p_200x20 := bcp_ram_1p -GDEPTH=200 -GWIDTH=20
ram_1p_6144x32_macro := bcp_ram_1p -GDEPTH=6144 -GWIDTH=32 $(MACRO_FLAGS)
ram_1p_200x20_macro := bcp_ram_1p -GDEPTH=200 -GWIDTH=20 $(MACRO_FLAGS)
ram_1p_256x64_macro := bcp_ram_1p -GDEPTH=256 -GWIDTH=64 $(MACRO_FLAGS)
ram_2p_128x64 := bcp_ram_2p -GDEPTH=128 -GWIDTH=64
ram_2p_100x12 := bcp_ram_2p -GDEPTH=100 -GWIDTH=12
ram_2p_128x64_macro := bcp_ram_2p -GDEPTH=128 -GWIDTH=64 $(MACRO_FLAGS)
ram_2p_128x20_macro := bcp_ram_2p -GDEPTH=128 -GWIDTH=20 $(MACRO_FLAGS)
ram_2p_64x64_macro := bcp_ram_2p -GDEPTH=64 -GWIDTH=64 $(MACRO_FLAGS)
calib_backpressure := bcp_calib
ingress_timeout := bcp_ingress
# the AXI checker compares 8-bit counts with integer limits
axi_arbiter := bcp_axi -Wno-WIDTHEXPAND
# the lane inputs are left open, so that the bench does not follow their form
regs_count_step := bcp_regs_count -Wno-PINMISSING

CONFIGS := latch_rf_8x38 latch_rf_5x7 latch_rf_8x38_latches sorter_8x18 sorter_5x6 \
	sorter_8x18_ties \
	fifo_4x20 fifo_2x1 fifo_16x72 \
	ram_1p_6144x32 ram_1p_200x20 ram_1p_6144x32_macro ram_1p_200x20_macro \
	ram_1p_256x64_macro ram_2p_128x64 ram_2p_100x12 ram_2p_128x64_macro \
	ram_2p_128x20_macro ram_2p_64x64_macro calib_backpressure ingress_timeout \
	axi_arbiter regs_count_step

# submodules of a module under test, with their checkers
USES_bcp_latch_rf := rtl/bcp_clock_gate.v
USES_bcp_sorter := rtl/bcp_latch_rf.v rtl/bcp_clock_gate.v dv/checkers/bcp_latch_rf_checker.sv
USES_bcp_calib := rtl/bcp_ram_1p.v rtl/bcp_sorter.v $(USES_bcp_sorter) \
	dv/checkers/bcp_ram_1p_checker.sv dv/checkers/bcp_sorter_checker.sv
USES_bcp_ingress := rtl/bcp_ingress_link.v rtl/bcp_ingress_rows.v rtl/bcp_clock_gate.v
USES_bcp_axi := rtl/bcp_skid.v rtl/bcp_fifo.v dv/checkers/bcp_skid_checker.sv \
	dv/checkers/bcp_fifo_checker.sv

SOURCES := $(wildcard $(ROOT)/rtl/*.v $(ROOT)/rtl/*.vh $(ROOT)/dv/checkers/*.sv *.sv)

.PHONY: all build $(addprefix run-,$(CONFIGS))
all: $(addprefix run-,$(CONFIGS))

build: $(addprefix $(BUILD_DIR)/,$(addsuffix /Vtb,$(CONFIGS)))

$(BUILD_DIR)/%/Vtb: $(SOURCES)
	@mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -Mdir $(@D) -o Vtb \
	  --top-module tb_$(firstword $($*)) $(wordlist 2,99,$($*)) \
	  $(ROOT)/rtl/$(firstword $($*)).v \
	  $(addprefix $(ROOT)/,$(USES_$(firstword $($*)))) \
	  $(ROOT)/dv/checkers/$(firstword $($*))_checker.sv \
	  tb_$(firstword $($*)).sv

# random initial state, so nothing can rely on it
$(addprefix run-,$(CONFIGS)): run-%: $(BUILD_DIR)/%/Vtb
	@for seed in $(SEEDS); do \
	  log=$(BUILD_DIR)/$*/seed$$seed.log; \
	  $< +name=$* +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	    || { cat $$log; exit 1; }; \
	  grep -q "^TEST $* PASSED" $$log || { cat $$log; exit 1; }; \
	  echo "seed $$seed: `grep '^TEST' $$log`"; \
	done
