GL_DIR := $(BUILD_DIR)/gl
GL_NETLIST ?= $(SYNTH_DIR)/results/ihp-sg13g2/bcp_top/base/1_2_yosys.v
GL_FLAT := $(GL_DIR)/bcp_top_flat.v
GL_LIB = $(CELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
GL_CELL_VERILOG = $(CELL_DIR)/verilog/sg13g2_stdcell.v $(CELL_DIR)/verilog/sg13g2_udp.v

GL_MACROS := dv/gl/RM_IHPSG13_1P_2048x64_c2_bm_bist.v dv/gl/RM_IHPSG13_1P_1024x64_c2_bm_bist.v \
	dv/gl/RM_IHPSG13_2P_256x32_c2_bm_bist.v dv/gl/RM_IHPSG13_2P_64x32_c2.v
GL_MACRO_MODELS := $(GL_MACROS) dv/gl/bcp_gl_sram_1p.v dv/gl/bcp_gl_sram_2p.v

GL_TEST ?= prompts_rand
GL_SEED ?= 11
GL_RUN_FLAGS = +TEST=$(GL_TEST) +SEED=$(GL_SEED) +verilator+seed+$(GL_SEED) +verilator+rand+reset+2

.PHONY: gl-test gl-reset-x gl-netlist-check
gl-netlist-check:
	@test -f $(GL_NETLIST) || { echo "no netlist at $(GL_NETLIST), run make synth first"; exit 1; }

# Yosys builds the cells from their Liberty functions and flattens them into
# the netlist. The clock gate has a statetable that read_liberty skips, and the
# SRAM macros have no function, so both come from dv/gl and stay instances.
$(GL_FLAT): $(wildcard $(GL_NETLIST)) $(GL_MACROS) dv/gl/sg13g2_lgcp_1.v | gl-netlist-check pdk-check
	@mkdir -p $(GL_DIR)
	TMPDIR=/tmp yosys -q -l $(GL_DIR)/flatten.log -p "read_liberty -ignore_miss_func $(GL_LIB); \
	  read_verilog -lib dv/gl/sg13g2_lgcp_1.v $(GL_MACROS); read_verilog $(GL_NETLIST); \
	  hierarchy -check -top bcp_top; flatten -noscopeinfo; opt_clean; \
	  tee -o $(GL_DIR)/flat_stat.txt stat; write_verilog -noattr $(GL_FLAT)" > /dev/null

$(GL_TB_DIR)/Vbcp_tb_top: $(GL_FLAT) $(GL_MACRO_MODELS) dv/gl/sg13g2_lgcp_1.v $(GL_TB_DEPS)
	@mkdir -p $(GL_TB_DIR)
	$(GL_TB_VERILATOR) $(GL_FLAT) dv/gl/sg13g2_lgcp_1.v $(GL_MACRO_MODELS) $(GL_TB_SOURCES)

gl-test: $(GL_TB_DIR)/Vbcp_tb_top
	@$(GL_TB_DIR)/Vbcp_tb_top $(GL_RUN_FLAGS) > $(GL_DIR)/$(GL_TEST)-$(GL_SEED).log 2>&1; \
	  code=$$?; tail -20 $(GL_DIR)/$(GL_TEST)-$(GL_SEED).log; \
	  if [ $$code -eq 0 ] && grep -q "TEST $(GL_TEST) PASSED" $(GL_DIR)/$(GL_TEST)-$(GL_SEED).log; then \
	    echo "gl-test: $(GL_TEST) seed $(GL_SEED) passed on $(GL_NETLIST)"; \
	  else \
	    echo "gl-test: $(GL_TEST) seed $(GL_SEED) FAILED, log $(GL_DIR)/$(GL_TEST)-$(GL_SEED).log"; exit 1; \
	  fi

# Icarus starts every flop, latch and SRAM word at X. The testbench runs on the
# netlist with the PDK cell models, then on the RTL with the behavioral RAMs as
# a check of the testbench. The cell models print a "sorry" line for every
# edge-sensitive ifnone path although -gno-specify drops those paths, so the
# compile output goes to a log.
GL_RESET_DIR := $(GL_DIR)/reset_x
GL_IVERILOG := iverilog -g2012 -gno-specify -Irtl -s bcp_gl_reset_tb

gl-reset-x: $(wildcard $(GL_NETLIST)) | gl-netlist-check pdk-check
	@mkdir -p $(GL_RESET_DIR)
	@$(GL_IVERILOG) -o $(GL_RESET_DIR)/rtl.vvp -f $(RTL_LIST) dv/gl/bcp_gl_reset_tb.sv \
	  > $(GL_RESET_DIR)/rtl_compile.log 2>&1 || { cat $(GL_RESET_DIR)/rtl_compile.log; exit 1; }
	@vvp -n $(GL_RESET_DIR)/rtl.vvp > $(GL_RESET_DIR)/rtl.log 2>&1; code=$$?; cat $(GL_RESET_DIR)/rtl.log; \
	  [ $$code -eq 0 ] && grep -q "RESET-X PASSED" $(GL_RESET_DIR)/rtl.log || { echo "gl-reset-x: RTL FAILED"; exit 1; }
	@$(GL_IVERILOG) -o $(GL_RESET_DIR)/netlist.vvp dv/gl/bcp_gl_reset_tb.sv $(GL_NETLIST) \
	  $(GL_MACRO_MODELS) $(GL_CELL_VERILOG) > $(GL_RESET_DIR)/netlist_compile.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GL_RESET_DIR)/netlist_compile.log; exit 1; }
	@vvp -n $(GL_RESET_DIR)/netlist.vvp > $(GL_RESET_DIR)/netlist.log 2>&1; code=$$?; cat $(GL_RESET_DIR)/netlist.log; \
	  [ $$code -eq 0 ] && grep -q "RESET-X PASSED" $(GL_RESET_DIR)/netlist.log || \
	  { echo "gl-reset-x: netlist FAILED, $(GL_NETLIST)"; exit 1; }
	@echo "gl-reset-x: passed on the RTL and on $(GL_NETLIST)"
