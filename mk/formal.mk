FORMAL_DIR := $(BUILD_DIR)/formal

# sby takes its sources relative to the working folder, so it runs two levels down
SBY = cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@$(SBY) --prefix merge4 ../../formal/merge4/merge4.sby > merge4.log 2>&1 \
	  || { tail -20 $(FORMAL_DIR)/merge4.log; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/merge4_prove/status || { echo "formal: merge4 prove did not pass"; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/merge4_cover/status || { echo "formal: merge4 cover did not pass"; exit 1; }
	@echo "formal: merge4 ordering, nothing lost or duplicated, proved by k-induction at depth 4"
	@$(SBY) --prefix hist ../../formal/hist/hist.sby prove cover lane > hist.log 2>&1 \
	  || { tail -20 $(FORMAL_DIR)/hist.log; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/hist_lane/status || { echo "formal: hist lane did not pass"; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/hist_prove/status || { echo "formal: hist prove did not pass"; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/hist_cover/status || { echo "formal: hist cover did not pass"; exit 1; }
	@echo "formal: 2-slot tracker, exactly-once increments and write-table forwarding proved by k-induction at depth 4, bin arithmetic proved"
	@$(SBY) --prefix counters ../../formal/counters/counters.sby > counters.log 2>&1 \
	  || { tail -20 $(FORMAL_DIR)/counters.log; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/counters_prove/status || { echo "formal: counters prove did not pass"; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/counters_cover/status || { echo "formal: counters cover did not pass"; exit 1; }
	@echo "formal: 32-bit counter update modulo 2^32 from any value, 0xFFFFFFFF to 0 included, proved by k-induction at depth 2"
