# Line, branch and covergroup coverage. The benches are built again under
# COVERAGE_DIR with the coverage flags, so the plain builds stay as they are.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv

ifneq ($(COVERAGE_FLAGS),)
TB_VERILATOR += $(COVERAGE_FLAGS)
endif

.PHONY: coverage coverage-report
coverage:
	@python3 scripts/run_tests.py coverage

# report from the merged data of the last run
coverage-report:
	@python3 scripts/coverage_report.py --data $(COVERAGE_DIR)/merged.dat \
	  --exclusions $(COVERAGE_EXCLUSIONS) --annotate $(COVERAGE_DIR)/annotate
