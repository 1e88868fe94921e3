# OpenROAD flow configuration for the layout build on ASAP7

# Start from the synthesis configuration
AU_BUILD := large
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Layout build sizes, with the whole block or one unit as the top
export DESIGN_NICKNAME  = aurochs_dcoh_pnr
export VERILOG_DEFINES += -D AU_BUILD_PNR
export SDC_FILE         = $(AU_ROOT)/syn/au_dcoh.sdc

# Floorplan
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO  = 2 2

# Give the core ports against a clock of 100 ps latency, which stands for
# the clock tree that drives them in the block (see the constraint file).
# The clock tree reports of the units (make pnr-tree-<unit>, with parasitics
# from the placement) put the earliest sink of every unit of more than 8,000
# cells at the fast corner at 101.6 ps or later, and of every unit at the
# slow corner at 111.2 ps or later. The smaller units' trees start earlier,
# and their settings raise the hold margin by the difference. Extracted
# layouts put the trees about 40% earlier, and the corner report times hold
# again against a unit's own earliest sink where that is before 100 ps.
export AU_PORT_CLOCK_LATENCY = 100

# Repair hold at the fast corner and setup at the slow one, with a margin
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 20

# Limit hold buffers after clock tree synthesis to this share of the
# instances, in percent (20 is the tool's own limit)
export HOLD_BUFFER_PERCENT ?= 20
export PRE_CTS_TCL          = $(AU_ROOT)/syn/pnr/cts_hold.tcl

# Place pins one track apart, because a unit as the top has thousands of
# ports on a small die
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Settings of one unit as the top, where its pins or its hold repair need
# them, with the reason in the file
-include $(AU_ROOT)/syn/pnr/$(AU_TOP).mk
