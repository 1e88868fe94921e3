# Eviction buffer as the top

# Allow hold buffers up to 60% of the instances, because after clock tree
# synthesis about 2,500 input paths fail hold, most of them into the data
# inputs of the victim and write-data macros, and their repair took 8,048
# buffers on an earlier design and stopped at the 40% limit (9,302 buffers)
# on this one
export HOLD_BUFFER_PERCENT = 60

# Fix the die and keep the macros 8 µm inside its edge. With the macros
# placed against the edge, global routing overflowed by 35 tracks in the
# strips between them and the pins, on the bottom edge and on the right
# edge beside a victim macro. On the die of 125 µm that 30% utilization
# gave, the 9,410 hold buffers of the design with eviction claims left an
# overflow of 128 tracks, so the die is 132 µm.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 132 132
export CORE_AREA        = 1 1 131 131
export RTLMP_FENCE_LX   = 8
export RTLMP_FENCE_LY   = 8
export RTLMP_FENCE_UX   = 124
export RTLMP_FENCE_UY   = 124

# Let global routing hand an overflow of a few tracks on to detailed
# routing, because on the die of 132 µm it ended with an overflow of 6
# tracks of 2.3 million. Detailed routing then works on it, and the layout
# summary still fails any net it leaves unrouted or any violation it leaves.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion
