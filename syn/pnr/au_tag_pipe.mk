# Tag pipeline as the top

# Allow hold buffers up to 60% of the instances, because after clock tree
# synthesis 1,534 paths fail hold, and their repair to the margin below
# takes more than the default 20%
export HOLD_BUFFER_PERCENT = 60

# Repair hold to a margin of 65 ps, because the registered outputs must hold
# 100 ps of port clock latency and 111 ps of output delay, and the repair
# after global routing sees the clock tree later than the extracted layout
# does. At the default 20 ps this unit's outputs (array_req_o) were left at
# +19.7 ps after global routing, where those of the MSHR file and the host
# agent failed after routing.
export HOLD_SLACK_MARGIN = 65
