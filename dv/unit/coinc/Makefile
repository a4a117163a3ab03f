# Unit testbench of bcp_coinc. Run from the repository root with
# make -C dv/unit/coinc, or one test with run TEST=<name> SEED=<n>.

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit_coinc
TEST ?= random_take_all
SEED ?= 1

SOURCES := $(addprefix $(ROOT)/rtl/,bcp_sync2.v bcp_clock_gate.v bcp_fifo.v bcp_ram_2p.v \
	bcp_latch_rf.v bcp_coinc_window.v bcp_coinc_rotate.v bcp_coinc_examine.v bcp_coinc_narrow.v bcp_coinc_energy.v bcp_coinc_result.v bcp_coinc_delay.v \
	bcp_coinc_gate.v bcp_coinc_repeat.v bcp_coinc_prompt.v bcp_coinc_delayed.v bcp_coinc_output.v bcp_coinc.v) \
	$(addprefix $(ROOT)/dv/checkers/,bcp_fifo_checker.sv bcp_ram_2p_checker.sv \
	bcp_latch_rf_checker.sv bcp_coinc_checker.sv) \
	$(ROOT)/dv/unit/coinc/tb_coinc.sv

VERILATOR_FLAGS := --binary --timing --assert -j 0 --quiet-stats --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	-I$(ROOT)/rtl --top-module tb_coinc $(COVERAGE_FLAGS)

.PHONY: build run
build: $(BUILD_DIR)/Vtb_coinc

$(BUILD_DIR)/Vtb_coinc: $(SOURCES) $(wildcard $(ROOT)/rtl/*.vh)
	@mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -Mdir $(@D) -o Vtb_coinc $(SOURCES)

run: $(BUILD_DIR)/Vtb_coinc
	$< +TEST=$(TEST) +SEED=$(SEED)
