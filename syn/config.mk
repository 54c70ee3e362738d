# Amlune-EQ synthesis settings

SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

DESIGN_NAME = amq_eq
PLATFORM = asap7
SDC_FILE = $(SYN_DIR)/amq_eq.sdc

# Slow corner, regular threshold voltage
CORNER = WC
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
WC_LIB_FILES = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Cells that the platform keeps out of synthesis
DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The flow refuses register memories above this size
SYNTH_MEMORY_MAX_BITS = 4096

# Every unit stays a module of its own, so that cells, area and paths can be
# given per unit. Units are written as instance:module.
SYNTH_HIERARCHICAL = 1
SYNTH_UNITS = \
  u_fe:amq_fe \
  u_ffe:amq_ffe \
  u_rfi:amq_rfi \
  u_dfe:amq_dfe \
  u_tr:amq_tr \
  u_acq:amq_acq \
  u_seq:amq_seq \
  u_regs:amq_regs
SYNTH_KEEP_MODULES = $(foreach unit,$(SYNTH_UNITS),$(word 2,$(subst :, ,$(unit))))

# Worst paths listed for each unit
SYNTH_PATH_COUNT = 3

# Unit layouts: constants get tie cells of the platform, and every unit is
# timed by one constraints file
TIE_HIGH_CELL_AND_PORT = TIEHIx1_ASAP7_75t_R H
TIE_LOW_CELL_AND_PORT = TIELOx1_ASAP7_75t_R L
PNR_SDC_FILE = $(SYN_DIR)/pnr/unit.sdc
PNR_RESET_FILE = $(SYN_DIR)/pnr/reset.tcl

# Fast corner, for the timing of the routed units
BC_LIB_FILES = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
