# MSHR file as the top

# Size the die for the 4,080 pins rather than the cells, because the die of
# 30% utilization leaves about two tracks per pin, where the host agent's
# router failed. The edge gives every pin four tracks (48 nm on M4 and M5),
# and pins stay at least three tracks apart.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 200 200
export CORE_AREA        = 2 2 198 198
export PLACE_PINS_ARGS  = -min_distance 3 -min_distance_in_tracks
