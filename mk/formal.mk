FORMAL_DIR := $(BUILD_DIR)/formal

# sby takes its sources relative to the working folder, so it runs two levels down
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f --prefix merge4 ../../formal/merge4/merge4.sby \
	  > merge4.log 2>&1 || { tail -20 merge4.log; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/merge4_prove/status || { echo "formal: merge4 prove did not pass"; exit 1; }
	@grep -q "^PASS" $(FORMAL_DIR)/merge4_cover/status || { echo "formal: merge4 cover did not pass"; exit 1; }
	@echo "formal: merge4 ordering proved by k-induction at depth 4, covers reached"
