# Host agent as the top

# Size the die for the 3,224 pins rather than the cells, because with its
# pins two tracks apart the router still left 4,580 violations among them in
# its second pass. The edge gives every pin four tracks (48 nm on M4 and M5),
# and pins stay at least three tracks apart.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 155 155
export CORE_AREA        = 2 2 153 153
export PLACE_PINS_ARGS  = -min_distance 3 -min_distance_in_tracks

# Allow hold buffers up to 100% of the instances, because after clock tree
# synthesis 2,842 input and reset paths fail hold by up to 226 ps, and the
# repair stopped at the default 20% (5,669 buffers) with the worst at -150.6
# ps. The die sized for the pins leaves the cells at 15% utilization.
export HOLD_BUFFER_PERCENT = 100

# Repair hold to a margin of 65 ps, because with the default 20 ps the
# registered outputs (evict_go_o, recall_go_o and three credit returns),
# which must hold 100 ps of port clock latency and 111 ps of output delay,
# failed by up to 13.3 ps at the fast corner after routing. The repair after
# global routing sees the clock tree later than the extracted layout does.
export HOLD_SLACK_MARGIN = 65
