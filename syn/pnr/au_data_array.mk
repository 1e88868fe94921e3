# Data array's own logic as the top

# Leave the banks out, because the whole array is past what routes here and
# a bank is laid out as a unit of its own. Their pins become ports of the
# array.
export SYNTH_BLACKBOXES       = au_data_bank
export SYNTH_CANONICALIZE_TCL = $(AU_ROOT)/syn/pnr/au_data_array.tcl

# Size the die for the 8,008 pins rather than the cells. The edge gives every
# pin four tracks (48 nm on M4 and M5), and pins stay at least three tracks
# apart.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 390 390
export CORE_AREA        = 2 2 388 388
export PLACE_PINS_ARGS  = -min_distance 3 -min_distance_in_tracks

# Allow hold buffers up to 40% of the instances, because after clock tree
# synthesis the inputs from the banks fail hold by up to 281 ps and the
# repair stops at the default 20% (5,878 buffers) before they are fixed
export HOLD_BUFFER_PERCENT = 40
