# Request arbiter as the top

# Raise the hold margin by what the port clock's latency exceeds this
# unit's own clock tree, whose earliest sink is at 72.4 ps at the fast
# corner, so that hold at the inputs also holds against that sink
export HOLD_SLACK_MARGIN = 50

# Keep pins at least three tracks apart, because at one track detailed
# routing kept two spacing violations between the clock pin and its
# neighbours on the die edge through 27 passes
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks
