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

# Place the pins of each line data and mask bit together, in one of sixteen
# intervals of the edge, because the array's data paths run from its input
# pins to its output pins and the placer had put their ends on opposite
# edges (see the file)
export IO_CONSTRAINTS = $(AU_ROOT)/syn/pnr/au_data_array_pins.tcl

# Allow hold buffers up to 100% of the instances, because the clock tree of
# the wide die starts at 328 ps at the fast corner, and the inputs from the
# banks and the requests then fail hold. With the outputs registered, the
# line-wide results of the banks end at flops as well, and at 40% the repair
# stopped at its limit (10,859 buffers) with hold failing by up to 428 ps
export HOLD_BUFFER_PERCENT = 100
