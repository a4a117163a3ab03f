ELAB_DIR := $(BUILD_DIR)/elab

# Liberty views make the macros and cells black boxes
ELAB_PDK_LIBS = read_liberty -lib $(CELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib $(SRAM_DIR)/lib/*_typ_1p20V_25C.lib

.PHONY: elab
elab: pdk-check
	@mkdir -p $(ELAB_DIR)
	@set -e; for top in $(TOP); do \
	  echo "elab $$top"; \
	  yosys -q -l $(ELAB_DIR)/$$top.log \
	    -p "read_slang -f $(RTL_LIST) --top $$top; script syn/elab.ys"; \
	  echo "elab $$top: macros"; \
	  yosys -q -l $(ELAB_DIR)/$$top.macros.log \
	    -p "$(ELAB_PDK_LIBS); read_slang -D BCP_USE_MACROS -f $(RTL_LIST) --top $$top; script syn/elab.ys"; \
	done
