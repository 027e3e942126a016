# Layout of one unit in the stock flow for ASAP7. mk/pnr.mk sets PNR_TOP,
# PNR_UNIT, PNR_NETLIST and PNR_UTILIZATION for the unit, and
# PNR_HOLD_BUFFER_PERCENT for a run that needs it.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

# synthesis is run before the flow, which takes its netlist as it is
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/constraints.sdc

# RAM macros behind the wrappers
PNR_MACROS = fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners; the macros have one Liberty model for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# The register-file macros carry over 200 pins on one edge at three tracks'
# pitch. With 2 um halos the placer sets macros 2.7 um apart, the pins of one
# facing the next, which crowds the router, so the halo is 6 um.
export MACRO_PLACE_HALO = 6 6

# macro origins on the M5 track grid
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_grid.tcl

# Units have many wide ports for their size, so pins take every track to keep
# small dies from being set by their perimeter.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold and setup are repaired with margins, because the repair works on
# estimated wires and the final extraction differs from them.
export HOLD_SLACK_MARGIN = 15
export SETUP_SLACK_MARGIN = 10

# a wider hold buffer cap after the clock tree, for runs that set one
export PNR_HOLD_BUFFER_PERCENT
ifneq ($(PNR_HOLD_BUFFER_PERCENT),)
export POST_CTS_TCL = $(PNR_HOME)/hold_repair.tcl
endif
