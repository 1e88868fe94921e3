# Register block as the top

# Allow hold buffers up to 100% of the instances, because the APB outputs
# must hold for 5% of the 10 ns APB period (500 ps), which takes long buffer
# chains, and the repair stops at the default 20% with prdata_o failing by
# 317 ps. The margin below takes more buffers still, and at 60% the tag
# pipeline's repair to it stopped at the limit.
export HOLD_BUFFER_PERCENT = 100

# Repair hold to a margin of 65 ps, because the registered outputs must hold
# 100 ps of port clock latency and 111 ps of output delay, and the repair
# after global routing sees the clock tree later than the extracted layout
# does. At the default 20 ps this unit's outputs (csr_o) were left at
# +20.0 ps after global routing, where those of the MSHR file and the host
# agent failed after routing.
export HOLD_SLACK_MARGIN = 65

# Keep pins at least three tracks apart, because at one track detailed
# routing kept a spacing violation between pclk_i and its neighbour on the
# die edge through its stubborn tile passes, as it did in the arbiter
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks
