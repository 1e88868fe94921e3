# Accelerator port as the top

# Allow hold buffers up to 100% of the instances and leave them room by a
# lower utilization and placement density, because the ports feed the write
# data and reorder storage directly, and the data bank, whose operation
# inputs do the same, needed 27,974 hold buffers for 3,134 endpoints
export HOLD_BUFFER_PERCENT = 100
export CORE_UTILIZATION    = 20
export PLACE_DENSITY       = 0.45

# Let detailed placement move a cell up to 100 µm each way, about four
# times the tool's default, because the hold repair placed 18,793
# buffers for 6,282 endpoints, mostly at the data inputs of the reorder and
# write data macros, and detailed placement could not place 471 of them
# within the default distance
export AU_DPL_MAX_DISPLACEMENT = 100 100
