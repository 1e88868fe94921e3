# Snoop engine as the top

# Allow hold buffers up to 60% of the instances and repair hold to a margin
# of 65 ps, because the registered outputs (data_o, err_o, rsp_o) must hold
# 100 ps of port clock latency and 111 ps of output delay. After clock tree
# synthesis 709 of them fail hold by up to 33 ps, and the repair stopped at
# the default 20% (2,318 buffers) before reaching its margin. The repair
# after global routing sees the clock tree later than the extracted layout
# does, which the raised margin covers, as in the MSHR file.
export HOLD_BUFFER_PERCENT = 60
export HOLD_SLACK_MARGIN   = 65
