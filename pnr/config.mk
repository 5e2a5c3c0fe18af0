# Layout of the engine or one of its units

PNR_DIR := $(realpath $(dir $(DESIGN_CONFIG)))

export PLATFORM = asap7
export DESIGN_NAME ?= ume_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Take the synthesized netlist
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_DIR)/ume.sdc

# RAM macros
PNR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have empty GDS views, so their cells are allowed to be empty
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The small units of the top level get a fixed square die, given by its side
# in micrometres. At the usual utilization their core would be smaller than one
# flop and their edges too short for their pins.
PNR_DIE_SIDE_ume_activity = 20
PNR_DIE_SIDE_ume_cmd_once = 20
PNR_DIE_SIDE_ume_init_drain = 30
PNR_DIE_SIDE_ume_qchannel = 20
PNR_DIE_SIDE_ume_top_glue = 80
PNR_DIE_SIDE = $(PNR_DIE_SIDE_$(DESIGN_NAME))

ifneq ($(PNR_DIE_SIDE),)
export DIE_AREA = 0 0 $(PNR_DIE_SIDE) $(PNR_DIE_SIDE)
export CORE_AREA = 2 2 $(shell expr $(PNR_DIE_SIDE) - 2) $(shell expr $(PNR_DIE_SIDE) - 2)
else
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair hold to 20 ps, because routed wires at the fast corner took back the
# last fraction of a picosecond that repair had left on a short flop loop. In
# the whole design the route moved the clock arrival at an input's flop by
# 25 ps after the repair, so it takes 40 ps.
PNR_HOLD_MARGIN_ume_top = 40
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(DESIGN_NAME)),20)
export POST_CTS_TCL = $(PNR_DIR)/hold.tcl

# Put pins on every track, because units carry wide buses between them
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Write the corner and routing figures after the final report
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
