# Unit testbench of bcp_hist. Run from the repository root with
# make -C dv/unit/hist, or one test with run TEST=<name> SEED=<n>.

ROOT := $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit_hist
TEST ?= random_small
SEED ?= 1
TESTS := random_small random_large same_word write_pending saturation read_errors throughput \
	hot_word forward_at_response

SOURCES := $(addprefix $(ROOT)/rtl/,bcp_fifo.v bcp_latch_rf.v bcp_hist_lane.v bcp_hist.v) \
	$(addprefix $(ROOT)/dv/checkers/,bcp_fifo_checker.sv bcp_latch_rf_checker.sv \
	bcp_hist_checker.sv) \
	$(ROOT)/dv/unit/hist/tb_hist.sv

VERILATOR_FLAGS := --binary --timing --assert -j 0 --quiet-stats --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	-I$(ROOT)/rtl --top-module tb_hist $(COVERAGE_FLAGS)

.PHONY: build run all
build: $(BUILD_DIR)/Vtb_hist

$(BUILD_DIR)/Vtb_hist: $(SOURCES) $(wildcard $(ROOT)/rtl/*.vh)
	@mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -Mdir $(@D) -o Vtb_hist $(SOURCES)

run: $(BUILD_DIR)/Vtb_hist
	$< +TEST=$(TEST) +SEED=$(SEED)

all: $(BUILD_DIR)/Vtb_hist
	@set -e; for test in $(TESTS); do $< +TEST=$$test +SEED=$(SEED); done
