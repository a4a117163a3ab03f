# test benches: BENCH names a build-<bench> target and the binary run-one starts
BENCH ?=
TEST ?=
SEED ?=

BENCH_BINARY_top = $(BUILD_DIR)/tb/Vbcp_tb_top
BENCH_BINARY_coinc = $(BUILD_DIR)/unit_coinc/Vtb_coinc
BENCH_BINARY_hist = $(BUILD_DIR)/unit_hist/Vtb_hist
BENCH_BINARY_common = $(BUILD_DIR)/common/$(TEST)/Vtb

# every bench starts from random initial state
RUN_FLAGS = +TEST=$(TEST) +SEED=$(SEED) +name=$(TEST) +seed=$(SEED) \
	+verilator+seed+$(SEED) +verilator+rand+reset+2

.PHONY: test ci mutants run-one build-common build-coinc build-hist
test:
	@python3 scripts/run_tests.py tests $(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED)) $(if $(BENCH),--bench $(BENCH))

ci:
	@python3 scripts/run_tests.py ci

mutants:
	@python3 scripts/mutants.py run $(UNITS)

build-common:
	@$(MAKE) -s -C dv/unit/common build

# run-one expects its bench built, which `make test` does first
run-one:
	@test -x $(BENCH_BINARY_$(BENCH)) || { echo "bench $(BENCH) is not built"; exit 1; }
	@$(BENCH_BINARY_$(BENCH)) $(RUN_FLAGS)

build-coinc:
	@$(MAKE) -s -C dv/unit/coinc build

build-hist:
	@$(MAKE) -s -C dv/unit/hist build
