BUILD_DIR ?= build

SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_CORES ?= 4
UNIT_DIR = $(BUILD_DIR)/synth-unit/$(UNIT)

# yosys-abc can hang on a TMPDIR other than /tmp
flow_make = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(1)
SYNTH_FLOW = $(call flow_make,$(SYNTH_DIR)) NUM_CORES=$(SYNTH_CORES)

# flow variables that syn/map.tcl repeats the mapping from, and the layout units
MAP_VARS = LIB_FILES DONT_USE_CELLS LATCH_MAP_FILE SCRIPTS_DIR SYNTH_ARGS SYNTH_OPERATIONS_ARGS \
	ABC_AREA ABC_DRIVER_CELL ABC_LOAD_IN_FF ABC_CLOCK_PERIOD_IN_PS TIEHI_CELL_AND_PORT \
	TIELO_CELL_AND_PORT SYNTH_INSBUF MIN_BUF_CELL_AND_PORTS SYNTH_MEMORY_MAX_BITS BCP_LAYOUT_UNITS

.PHONY: synth synth-unit synth-clean flow-check
flow-check:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }

synth-unit: pdk-check flow-check
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=bcp_ingress"; exit 1; }
	@mkdir -p $(UNIT_DIR)
	@$(call flow_make,$(UNIT_DIR)) -s $(addprefix print-,SLOW_LIB_FILES $(MAP_VARS)) > $(UNIT_DIR)/flow_vars.txt
	@TMPDIR=/tmp UNIT=$(UNIT) UNIT_WORK=$(UNIT_DIR) UNIT_FILES=$(RTL_LIST) \
	  yosys -q -l $(UNIT_DIR)/yosys.log -c syn/unit_synth.tcl > /dev/null 2>&1 || \
	  { echo "synth-unit $(UNIT) failed, see $(UNIT_DIR)/yosys.log"; exit 1; }
	@UNIT=$(UNIT) REPORT_LIBS="$$(sed -n 's/^SLOW_LIB_FILES: //p' $(UNIT_DIR)/flow_vars.txt)" \
	  REPORT_NETLIST=$(UNIT_DIR)/$(UNIT).v REPORT_SDC=syn/constraint.sdc REPORT_TIMING=$(UNIT_DIR)/timing.txt \
	  REPORT_PATH=$(UNIT_DIR)/critical_path.rpt \
	  sta -no_init -no_splash -exit syn/unit_timing.tcl > $(UNIT_DIR)/sta.log 2>&1 || \
	  { echo "synth-unit $(UNIT) timing failed, see $(UNIT_DIR)/sta.log"; exit 1; }
	@if grep -Eq '^(Error|Warning)' $(UNIT_DIR)/sta.log; then \
	  echo "synth-unit $(UNIT): OpenSTA reported problems, see $(UNIT_DIR)/sta.log"; exit 1; fi
	@cat $(UNIT_DIR)/summary.txt $(UNIT_DIR)/timing.txt

synth: pdk-check flow-check
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth
	@$(SYNTH_FLOW) -s $(addprefix print-,SLOW_LIB_FILES $(MAP_VARS)) > $(SYNTH_DIR)/flow_vars.txt
	@syn/report.sh $(SYNTH_DIR)

synth-clean:
	rm -rf $(SYNTH_DIR)
