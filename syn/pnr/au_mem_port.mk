# Memory ports' own logic as the top

# Leave the two masters out, because the whole unit is past what routes here
# and each master is laid out as a unit of its own. Their pins become ports
# of the memory ports.
export SYNTH_BLACKBOXES       = au_mem_master
export SYNTH_CANONICALIZE_TCL = $(AU_ROOT)/syn/pnr/au_mem_port.tcl

# Allow hold buffers up to 100% of the instances, because the ports feed the
# master's storage directly, and the host agent, laid out alone, stopped at
# the default 20% and needed 8,378 hold buffers
export HOLD_BUFFER_PERCENT = 100
