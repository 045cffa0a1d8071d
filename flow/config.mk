export PLATFORM = asap7
export DESIGN_NAME = cbm_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(FLOW_CONFIG_DIR)/unit.sdc

FLOW_CONFIG_DIR = $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

# corners, setup at the slow one and hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ram macros of the unit
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# sign-off figures for the checker
export POST_FINAL_REPORT_TCL = $(FLOW_CONFIG_DIR)/signoff_report.tcl

# hold padding, with margin for the wires that routing adds
export HOLD_SLACK_MARGIN = 10

# pins on every track, because the wide units have more ports than every second track holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# the 2048-word macro is 167 um tall, more than a square core of the units that hold it,
# so those units get a core twice as tall as it is wide
ifneq ($(filter fakeram7_2048x39,$(UNIT_MACROS)),)
export CORE_ASPECT_RATIO = 2
endif
