# Tag pipeline as the top

# Allow hold buffers up to 40% of the instances, because after clock tree
# synthesis 973 input paths fail hold by up to 142 ps and their repair takes
# 3,509 buffers, more than the default 20%
export HOLD_BUFFER_PERCENT = 40
