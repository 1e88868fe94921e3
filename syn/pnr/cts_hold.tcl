# Hold buffer limit

# Pass the limit to every timing repair of the step, because the flow keeps
# the tool's default of 20% of the instances, which a unit laid out alone can
# use up on hold buffers for its input ports
rename repair_timing_helper au_flow_repair_timing_helper
proc repair_timing_helper { args } {
  au_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}

# Detailed placement distance

# Let detailed placement move cells further where a unit's settings ask for
# it, because the hold buffers of a unit laid out alone crowd around the data
# pins of its macros
if {[info exists ::env(AU_DPL_MAX_DISPLACEMENT)] && $::env(AU_DPL_MAX_DISPLACEMENT) ne ""} {
  rename detailed_placement au_flow_detailed_placement
  proc detailed_placement { args } {
    au_flow_detailed_placement -max_displacement $::env(AU_DPL_MAX_DISPLACEMENT) {*}$args
  }
}
