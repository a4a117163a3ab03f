BUILD_DIR ?= build

SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_CORES ?= 4

# yosys-abc can hang on a TMPDIR other than /tmp
SYNTH_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYNTH_DIR) NUM_CORES=$(SYNTH_CORES)

.PHONY: synth synth-clean
synth: pdk-check
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth
	@$(SYNTH_FLOW) -s print-SLOW_LIB_FILES print-TYP_LIB_FILES print-DONT_USE_CELLS > $(SYNTH_DIR)/flow_vars.txt
	@syn/report.sh $(SYNTH_DIR)

synth-clean:
	rm -rf $(SYNTH_DIR)
