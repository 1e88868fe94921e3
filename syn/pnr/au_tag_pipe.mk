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
