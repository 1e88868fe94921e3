# Tag pipeline as the top

# Allow hold buffers up to 40% of the instances, because after clock tree
# synthesis 880 input paths fail hold by up to 139 ps and the repair stops at
# the default 20% before they are fixed
export HOLD_BUFFER_PERCENT = 40
