# Hold buffer limit

# Pass the limit to every timing repair of the step, because the flow keeps
# the tool's default of 20% of the instances, which a unit laid out alone can
# use up on hold buffers for its input ports
rename repair_timing_helper au_flow_repair_timing_helper
proc repair_timing_helper { args } {
  au_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
