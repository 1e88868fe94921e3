# Eviction buffer as the top

# Allow hold buffers up to 40% of the instances, because after clock tree
# synthesis 3,204 input paths fail hold by up to 249 ps, the longest of them
# into the data inputs of the victim macros, and the repair stops at the
# default 20% before they are fixed
export HOLD_BUFFER_PERCENT = 40
