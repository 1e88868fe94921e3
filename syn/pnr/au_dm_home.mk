# Device-memory home as the top

# Allow hold buffers up to 100% of the instances, because after clock tree
# synthesis 3,972 input and reset paths fail hold by up to 307 ps, and the
# repair stopped at the default 20% (8,529 buffers) with 58% of the total
# negative slack left
export HOLD_BUFFER_PERCENT = 100

# Leave the hold buffers room by a lower utilization and placement density,
# and let detailed placement move a cell up to 100 µm each way, because at
# 30% and 0.55 and the tool's distance of about 27 µm detailed placement could
# not place 756 of them
export CORE_UTILIZATION        = 20
export PLACE_DENSITY           = 0.45
export AU_DPL_MAX_DISPLACEMENT = 100 100

# Let global routing hand an overflow of a few tracks on to detailed routing,
# because with the settings above it ended with an overflow of 21 tracks of
# 4.8 million. Detailed routing then works on it, and the layout summary
# still fails any net it leaves unrouted or any violation it leaves.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion

# Place pins three tracks apart, as for the arbiter and the register block,
# because at one track detailed routing left two spacing violations on M5
# between clk_i and its neighbours at the die's edge
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks
