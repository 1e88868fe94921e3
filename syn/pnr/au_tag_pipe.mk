# Tag pipeline as the top

# Allow hold buffers up to 100% of the instances, because after clock tree
# synthesis 3,662 paths fail hold against the margin below, and at 60% the
# repair stopped at its limit (8,494 buffers) with the worst at +51.4 ps
export HOLD_BUFFER_PERCENT = 100

# Repair hold to a margin of 65 ps, because the registered outputs must hold
# 100 ps of port clock latency and 111 ps of output delay, and the repair
# after global routing sees the clock tree later than the extracted layout
# does. At the default 20 ps this unit's outputs (array_req_o) were left at
# +19.7 ps after global routing, where those of the MSHR file and the host
# agent failed after routing.
export HOLD_SLACK_MARGIN = 65

# Size the die for the 4,271 pins and the hold buffers, as for the MSHR
# file, because at 30% utilization global routing ended congested (GRT-0116)
# once the repair had added its buffers. Pins stay at least three tracks
# apart.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 175 175
export CORE_AREA        = 2 2 173 173
export PLACE_PINS_ARGS  = -min_distance 3 -min_distance_in_tracks
