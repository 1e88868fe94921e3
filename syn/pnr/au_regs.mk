# Register block as the top

# Allow hold buffers up to 40% of the instances, because the APB outputs
# must hold for 5% of the 10 ns APB period (500 ps), which takes long buffer
# chains, and the repair stops at the default 20% with prdata_o failing by
# 317 ps
export HOLD_BUFFER_PERCENT = 40
