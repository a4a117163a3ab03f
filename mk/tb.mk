# Testbench build with Verilator. TB_RTL_LIST can point at another file list
# to build the testbench around a stand-in for bcp_top.
BUILD_DIR ?= build
RTL_LIST ?= rtl/bcp.f

TB_DIR ?= $(BUILD_DIR)/tb
TB_RTL_LIST ?= $(RTL_LIST)
TB_SOURCES := dv/tb/bcp_tb_if.sv dv/tb/bcp_monitor_pkg.sv dv/tb/bcp_tb_pkg.sv \
	$(sort $(wildcard dv/checkers/*.sv)) dv/tb/bcp_coverage.sv dv/tb/bcp_tb_top.sv
TB_RTL_FILES := $(filter-out +% -%,$(file <$(TB_RTL_LIST)))
TB_DEPS := $(TB_SOURCES) $(wildcard dv/tb/*.svh dv/tests/*.svh) $(TB_RTL_LIST) $(TB_RTL_FILES) $(wildcard rtl/*.vh)


# TB_TRACE=1 builds with FST tracing, dumped by +TRACE at run time
TB_TRACE ?=

TB_VERILATOR = verilator --binary --timing --assert -j 0 --quiet-stats \
	-MAKEFLAGS -s --timescale 1ns/100fs -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY \
	--x-assign unique --x-initial unique \
	-Irtl -Idv/tb --top-module bcp_tb_top -Mdir $(TB_DIR) $(if $(TB_TRACE),--trace-fst --trace-structs)

.PHONY: tb tb-run build-top
tb build-top: $(TB_DIR)/Vbcp_tb_top

$(TB_DIR)/Vbcp_tb_top: $(TB_DEPS)
	@mkdir -p $(TB_DIR)
	$(TB_VERILATOR) -f $(TB_RTL_LIST) $(TB_SOURCES)

tb-run: $(TB_DIR)/Vbcp_tb_top
	$(TB_DIR)/Vbcp_tb_top +TEST=$(TEST) +SEED=$(SEED)

# Gate-level build of the flat netlist in build/gl. Only the port-level
# checkers are bound, as the units and their ports do not exist in a flat
# netlist. The C++ is compiled at -O1, because the default optimization of
# several hundred thousand gates takes far longer than the run it saves. The
# start-up code (OPT_SLOW) runs once, so it is compiled at -O0.
GL_TB_DIR ?= $(BUILD_DIR)/gl/tb
GL_TB_JOBS ?= 2
GL_TB_SOURCES := dv/tb/bcp_tb_if.sv dv/tb/bcp_monitor_pkg.sv dv/tb/bcp_tb_pkg.sv \
	dv/checkers/bcp_axis_checker.sv dv/checkers/bcp_axi4_checker.sv \
	dv/checkers/bcp_apb_checker.sv dv/tb/bcp_tb_top.sv
GL_TB_DEPS := $(GL_TB_SOURCES) $(wildcard dv/tb/*.svh dv/tests/*.svh) $(wildcard rtl/*.vh)

GL_TB_VERILATOR = verilator --binary --timing --assert -j $(GL_TB_JOBS) --quiet-stats \
	-MAKEFLAGS "-s OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	--timescale 1ns/100fs -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY \
	--x-assign unique --x-initial unique +define+BCP_GATE_LEVEL \
	-Irtl -Idv/tb --top-module bcp_tb_top -Mdir $(GL_TB_DIR) $(if $(TB_TRACE),--trace-fst)
