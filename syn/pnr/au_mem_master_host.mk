# Host-path memory master as the top

# Lay out the master of the memory ports with the parameters that the memory
# ports give it in the layout configuration, because the whole unit is past
# what routes here
export DESIGN_NAME        = au_mem_master
export VERILOG_TOP_PARAMS = Clients 2 ReadSlots 32 Master au_mem_pkg::MemMasterHost

# Allow hold buffers up to 100% of the instances, because the ports feed the
# master's storage directly, and the host agent, laid out alone, stopped at
# the default 20% and needed 8,378 hold buffers
export HOLD_BUFFER_PERCENT = 100

# Repair hold to a margin of 65 ps, because the registered outputs must hold
# 100 ps of port clock latency and 111 ps of output delay, and the repair
# after global routing sees the clock tree later than the extracted layout
# does. At the default 20 ps this unit's outputs (err_o) were left at
# +20.0 ps after global routing, where those of the MSHR file and the host
# agent failed after routing.
export HOLD_SLACK_MARGIN = 65
