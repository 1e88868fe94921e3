# Eviction buffer as the top

# Allow hold buffers up to 60% of the instances, because after clock tree
# synthesis about 2,500 input paths fail hold, most of them into the data
# inputs of the victim and write-data macros, and their repair took 8,048
# buffers on an earlier design and stopped at the 40% limit (9,302 buffers)
# on this one
export HOLD_BUFFER_PERCENT = 60

# Fix the die at the size that 30% utilization gave, and keep the macros
# 8 µm inside its edge. With the macros placed against the edge, global
# routing overflowed by 35 tracks in the strips between them and the pins,
# on the bottom edge and on the right edge beside a victim macro.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 125 125
export CORE_AREA        = 1 1 124 124
export RTLMP_FENCE_LX   = 8
export RTLMP_FENCE_LY   = 8
export RTLMP_FENCE_UX   = 117
export RTLMP_FENCE_UY   = 117
