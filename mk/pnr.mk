PNR_DIR := $(BUILD_DIR)/pnr
PNR_CORES ?= 3
PNR_UNITS := ingress merge calib coinc lor hist list regs

pnr_flow = $(call flow_make,$(PNR_DIR)/$(1)) UNIT=$(1) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report pnr-clean

# Routing and the final report stop short of the GDS, which no check here
# reads. The router's DRC count and the timing of both corners are in the
# final report.
ifeq ($(UNIT),)
pnr: pdk-check flow-check
	@set -e; for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr UNIT=$$unit; done
	@syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS)
else
pnr: pdk-check flow-check
	@test -n "$(filter $(UNIT),$(PNR_UNITS))" || { echo "UNIT must be one of: $(PNR_UNITS)"; exit 1; }
	@mkdir -p $(PNR_DIR)/$(UNIT)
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
