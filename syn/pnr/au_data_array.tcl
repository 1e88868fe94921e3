# Bank pins as ports of the data array

# Turn the connections of every bank into ports and drop the banks
expose -evert $::env(DESIGN_NAME)/t:au_data_bank

# Keep clock and reset to the banks off the ports, because they would only
# feed the inputs through
delete -port $::env(DESIGN_NAME)/*.clk_i $::env(DESIGN_NAME)/*.rst_ni
