# Layout of one unit of the core on ASAP7

# Set by the make targets: the unit's name, top module and netlist
export DESIGN_NICKNAME = $(PNR_UNIT)
export DESIGN_NAME     = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES   = $(PNR_NETLIST)

export PLATFORM = asap7
export SDC_FILE = $(dir $(DESIGN_CONFIG))bsm_core.sdc

# Corners
export CORNER     = WC
export CORNERS    = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros behind the RAM wrappers
PNR_MACROS = fakeram_256x64 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# The macros have no layout of their own in the platform
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. The hook turns the utilization into a die that also holds the
# unit's pins, one on every track.
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# Repair margins (ps). Hold at the fast corner came out a few picoseconds
# short after extraction when it was repaired to zero on estimated wires.
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 20

# Hooks
export PRE_FLOORPLAN_TCL    = $(dir $(DESIGN_CONFIG))floorplan.tcl
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl
export PRE_CTS_TCL          = $(dir $(DESIGN_CONFIG))tree_timing.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
