PNR_DIR := $(BUILD_DIR)/pnr
PNR_UNITS := ingress merge calib coinc lor hist list regs

# Plain make pnr lays out every unit, PNR_JOBS at a time with PNR_CORES
# threads each, the longest first, and carries on past a unit that fails so
# that the table shows all eight. The table decides the result. The flow's
# own makefile does not run its steps in parallel safely, so each unit's make
# runs with -j1 and leaves the job server to this level.
PNR_JOBS ?= 4
PNR_CORES ?= 3
PNR_ORDER := coinc hist calib ingress merge lor regs list

pnr_flow = $(call flow_make,$(PNR_DIR)/$(1)) UNIT=$(1) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report pnr-clean $(addprefix pnr-unit-,$(PNR_UNITS))

# Routing and the final report stop short of the GDS, which no check here
# reads. The router's DRC count and the timing of both corners are in the
# final report.
ifeq ($(UNIT),)
pnr: pdk-check flow-check
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_ORDER))
	@syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

$(addprefix pnr-unit-,$(PNR_UNITS)): pnr-unit-%:
	@echo "pnr $*: started $$(date +%H:%M), log in $(PNR_DIR)/$*.log"
	@if $(MAKE) -j1 --no-print-directory pnr UNIT=$* > $(PNR_DIR)/$*.log 2>&1; \
	  then echo "pnr $*: passed $$(date +%H:%M)"; \
	  else echo "pnr $*: failed $$(date +%H:%M), see $(PNR_DIR)/$*.log"; fi
else
pnr: pdk-check flow-check
	@test -n "$(filter $(UNIT),$(PNR_UNITS))" || { echo "UNIT must be one of: $(PNR_UNITS)"; exit 1; }
	@mkdir -p $(PNR_DIR)/$(UNIT)
	@rm -f $(PNR_DIR)/$(UNIT)/end_time $(PNR_DIR)/$(UNIT)/reports/ihp-sg13g2/$(UNIT)/base/6_unit.rpt
	@date +%s > $(PNR_DIR)/$(UNIT)/start_time
	$(call pnr_flow,$(UNIT)) route
	$(call pnr_flow,$(UNIT)) do-finish
	@date +%s > $(PNR_DIR)/$(UNIT)/end_time
	@syn/pnr_report.py $(PNR_DIR) $(UNIT)
endif

pnr-report:
	@syn/pnr_report.py $(PNR_DIR) $(if $(UNIT),$(UNIT),$(PNR_UNITS))

pnr-clean:
	rm -rf $(PNR_DIR)$(if $(UNIT),/$(UNIT))
