# One data bank as the top

# Allow hold buffers up to 100% of the instances, because after clock tree
# synthesis 3,281 inputs of the bank queue fail hold by up to 321 ps, and the
# repair stopped at the default 20% (7,359 buffers) with the worst at -217 ps.
# Leave the buffers room by a lower utilization and placement density, because
# the home's repair at this limit left 756 buffers that detailed placement
# could not place at 30% and 0.55.
export HOLD_BUFFER_PERCENT = 100
export CORE_UTILIZATION    = 20
export PLACE_DENSITY       = 0.45
