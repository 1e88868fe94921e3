# Walker as the top

# Repair hold to a margin of 65 ps, and allow hold buffers up to 60% of the
# instances. The margin covers what the port clock's latency exceeds this
# unit's own clock tree, whose earliest sink is at 84.7 ps at the fast
# corner in the repair's estimate and earlier in the extracted layout, so
# that hold at the inputs also holds against that sink. It also covers the
# registered outputs (walk_op_o, walk_hold_addr_o, walk_range_o), which
# must hold 100 ps of port clock latency and 111 ps of output delay: at a
# margin of 40 ps and the default 20% the repair stopped at its buffer
# limit (1,383 buffers) with them still failing.
export HOLD_SLACK_MARGIN   = 65
export HOLD_BUFFER_PERCENT = 60
