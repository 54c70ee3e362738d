# Amlune-EQ unit layout settings

PNR_SETTINGS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Unit under layout, one of the units of the top
UNIT ?= amq_fe

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SDC_FILE = $(abspath $(PNR_SETTINGS_DIR)/unit.sdc)

# Slow and fast corners, regular threshold voltage
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Pins on every track, because amq_seq has more interface bits than every
# second track of its edge holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# Reset delays once placement has buffered the reset
export PRE_CTS_TCL = $(abspath $(PNR_SETTINGS_DIR)/reset.tcl)

# Let the GDS merge pass cells named fake*, the platform's memories, which
# have no GDS
export GDS_ALLOW_EMPTY = fake.*

# Sign-off reports on the extracted wires of the routed unit
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_SETTINGS_DIR)/signoff.tcl)
