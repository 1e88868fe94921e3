# Master pins as ports of the memory ports

# Turn the connections of both masters into ports and drop the masters
expose -evert $::env(DESIGN_NAME)/t:au_mem_master

# Keep clock and reset to the masters off the ports, because they would only
# feed the inputs through
delete -port $::env(DESIGN_NAME)/*.clk_i $::env(DESIGN_NAME)/*.rst_ni
