# Cache-path memory master as the top

# Lay out the master of the memory ports with the parameters that the memory
# ports give it in the layout configuration, because the whole unit is past
# what routes here
export DESIGN_NAME        = au_mem_master
export VERILOG_TOP_PARAMS = Clients 3 ReadSlots 64 Master au_mem_pkg::MemMasterCache

# Allow hold buffers up to 100% of the instances, because the ports feed the
# master's storage directly, and the host agent, laid out alone, stopped at
# the default 20% and needed 8,378 hold buffers
export HOLD_BUFFER_PERCENT = 100
