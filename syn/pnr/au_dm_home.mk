# Device-memory home as the top

# Allow hold buffers up to 100% of the instances, because after clock tree
# synthesis 3,972 input and reset paths fail hold by up to 307 ps, and the
# repair stopped at the default 20% (8,529 buffers) with 58% of the total
# negative slack left
export HOLD_BUFFER_PERCENT = 100
