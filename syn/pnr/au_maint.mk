# Maintenance engine as the top

# Raise the hold margin by what the port clock's latency exceeds this
# unit's own clock tree, whose earliest sink is at 59.5 ps at the fast
# corner, so that hold at the inputs also holds against that sink
export HOLD_SLACK_MARGIN = 65

# Allow hold buffers up to 100% of the instances, because with the margin
# above the repair after clock tree synthesis stopped at the default limit
# (20%) with hold still failing
export HOLD_BUFFER_PERCENT = 100
