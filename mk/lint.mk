LINT_DIR := $(BUILD_DIR)/lint

# PDK models are read as libraries and never linted
LINT_PDK_LIBS = -y $(SRAM_DIR)/verilog \
	-v $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	-v $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_ideal.v \
	-v $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
	-v $(CELL_DIR)/verilog/sg13g2_udp.v

VERILATOR_LINT = verilator --lint-only --quiet -Wall --timescale 1ns/1ps mk/lint_waivers.vlt -f $(RTL_LIST)
SLANG_LINT = slang -q -Weverything -Werror --timescale 1ns/1ps -f $(RTL_LIST) $(addprefix --top ,$(TOP))

.PHONY: lint
lint: pdk-check $(LINT_DIR)/sg13g2_lgcp_1.v
	@set -e; for top in $(TOP); do \
	  echo "lint $$top: verilator"; \
	  $(VERILATOR_LINT) --top-module $$top; \
	  echo "lint $$top: verilator, macros"; \
	  $(VERILATOR_LINT) --top-module $$top +define+BCP_USE_MACROS $(LINT_PDK_LIBS) -v $(CELL_DIR)/verilog/sg13g2_stdcell.v; \
	done
	@echo "lint: slang"
	@$(SLANG_LINT)
	@echo "lint: slang, macros"
	@$(SLANG_LINT) -D BCP_USE_MACROS $(LINT_PDK_LIBS) -v $(LINT_DIR)/sg13g2_lgcp_1.v \
	  --suppress-warnings "$(PDK_ROOT)/...,$(LINT_DIR)/..."

# slang rejects the specify blocks of other cells in the library file, so the
# clock gate cell is cut out of it
$(LINT_DIR)/sg13g2_lgcp_1.v: $(CELL_DIR)/verilog/sg13g2_stdcell.v
	@mkdir -p $(@D)
	awk '/^module sg13g2_lgcp_1 /,/^endmodule/' $< > $@
	@grep -q endmodule $@
