# Unit layouts, sign-off checks and netlist simulation

PNR_CONFIG ?= syn/pnr/config.mk
PNR_BUILD ?= $(BUILD)/pnr
PNR_UNITS ?= $(SYNTH_KEEP_MODULES)
PNR_CORES ?= 4
PNR_EQ_BUDGET ?= 1200
PNR_NETLIST_TEST ?= manual_100m_0

export RTL_F
export PNR_CONFIG PNR_CORES PNR_EQ_BUDGET PNR_NETLIST_TEST
export PNR_SDC := $(PNR_SDC_FILE)
export PNR_LIBS := $(WC_LIB_FILES)
export PNR_DONT_USE := $(DONT_USE_CELLS)
export PNR_MEMORY_MAX_BITS := $(SYNTH_MEMORY_MAX_BITS)
export PNR_TIE_HIGH := $(TIE_HIGH_CELL_AND_PORT)
export PNR_TIE_LOW := $(TIE_LOW_CELL_AND_PORT)
export PNR_THREADS := $(PNR_CORES)
export PNR_NETLIST := $(SYNTH_BUILD)/$(DESIGN_NAME).v
export PNR_TEST_LISTS := dv/tests/test_list.txt
export PNR_TOP := $(DESIGN_NAME)
export PNR_TOP_SDC := $(SDC_FILE)
export PNR_RESET_TCL := $(PNR_RESET_FILE)
export PNR_CORNERS := WC BC
export PNR_WC_LIBS := $(WC_LIB_FILES)
export PNR_BC_LIBS := $(BC_LIB_FILES)
export PNR_UNIT_INSTANCES := $(SYNTH_UNITS)
export PNR_UNIT_MODULES := $(SYNTH_KEEP_MODULES)

# Whole-design synthesis first, for the netlist simulation
.PHONY: pnr
pnr: synth
	@bash $(TOOLS_DIR)/pnr_run.sh $(PNR_BUILD) $(PNR_UNITS)
	@python3 $(TOOLS_DIR)/pnr_report.py --build $(PNR_BUILD) --units "$(PNR_UNITS)" \
	  --corners "$(PNR_CORNERS)" --test $(PNR_NETLIST_TEST) --summary $(PNR_BUILD)/summary.txt
