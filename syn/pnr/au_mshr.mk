# MSHR file as the top

# Size the die for the 4,080 pins rather than the cells, because the die of
# 30% utilization leaves about two tracks per pin, where the host agent's
# router failed. Pins stay at least three tracks apart, and the edge leaves
# about 3.4 tracks per pin (48 nm on M4 and M5). A die of 200 µm, with four
# tracks per pin, needed six levels of clock buffers to reach the flops by
# the pins, and hold failed by up to 290 ps after clock tree synthesis.
export CORE_UTILIZATION =
export DIE_AREA         = 0 0 170 170
export CORE_AREA        = 2 2 168 168
export PLACE_PINS_ARGS  = -min_distance 3 -min_distance_in_tracks

# Allow hold buffers up to 80% of the instances, because after clock tree
# synthesis 2,478 input paths fail hold by up to 194 ps, and their repair
# takes 8,646 buffers
export HOLD_BUFFER_PERCENT = 80

# Repair hold to a margin of 65 ps. The repair after global routing sees the
# clock tree about 45 ps later at the fast corner than the extracted layout
# does, so at the default 20 ps the 112 registered outputs of evict_merge_o,
# which must hold 100 ps of port clock latency and 111 ps of output delay,
# still failed by up to 11.7 ps after routing.
export HOLD_SLACK_MARGIN = 65

# Spread the line-wide buses over the four edges (see the file)
export IO_CONSTRAINTS = $(AU_ROOT)/syn/pnr/au_mshr_pins.tcl
