# test benches: BENCH names a build-<bench> target and the binary run-one starts
BENCH ?=
TEST ?=
SEED ?=

BENCH_BINARY_top = $(BUILD_DIR)/tb/Vbcp_tb_top
BENCH_BINARY_coinc = $(BUILD_DIR)/unit_coinc/Vtb_coinc
BENCH_BINARY_hist = $(BUILD_DIR)/unit_hist/Vtb_hist
BENCH_BINARY_common = $(BUILD_DIR)/common/$(TEST)/Vtb

# Verilator puts the sequential logic of the top bench into a few functions of
# ten thousand lines and more, and the compiler takes minutes for each. Split
# into smaller functions, they compile faster and spread over the build jobs.
TB_VERILATOR += --output-split-cfuncs 2000

# COVERAGE_FILE names the coverage data of one run
COVERAGE_FILE ?=

# every bench starts from random initial state
RUN_FLAGS = +TEST=$(TEST) +SEED=$(SEED) +name=$(TEST) +seed=$(SEED) \
	+verilator+seed+$(SEED) +verilator+rand+reset+2 \
	$(if $(COVERAGE_FILE),+verilator+coverage+file+$(COVERAGE_FILE))

# the unit benches build under BUILD_DIR too, so that a coverage build keeps
# its own binaries
UNIT_MAKE = $(MAKE) -s BUILD_DIR=$(abspath $(BUILD_DIR))/$(1) COVERAGE_FLAGS="$(COVERAGE_FLAGS)" -C dv/unit/$(2) build

.PHONY: test ci mutants run-one build-common build-coinc build-hist
test:
	@python3 scripts/run_tests.py tests $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED)) $(if $(BENCH),--bench $(BENCH))

ci:
	@python3 scripts/run_tests.py ci

mutants:
	@python3 scripts/mutants.py run $(UNITS)

build-common:
	@$(call UNIT_MAKE,common,common)

# run-one expects its bench built, which `make test` does first
run-one:
	@test -x $(BENCH_BINARY_$(BENCH)) || { echo "bench $(BENCH) is not built"; exit 1; }
	@$(BENCH_BINARY_$(BENCH)) $(RUN_FLAGS)

build-coinc:
	@$(call UNIT_MAKE,unit_coinc,coinc)

build-hist:
	@$(call UNIT_MAKE,unit_hist,hist)
