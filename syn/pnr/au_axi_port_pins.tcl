# Edges of the accelerator port's line-wide buses

# Give each line-wide bus an edge of its own. Left to itself the pin placer
# put both 512-bit write data outputs and the AXI write data beside the
# write data macros in one corner, and global routing overflowed there.
source [file join [file dirname [info script]] au_spread_bus.tcl]

au_spread_bus bottom {pipe_wbuf_data_o pipe_wbuf_mask_o}
au_spread_bus left {mshr_wbuf_data_o mshr_wbuf_mask_o}
au_spread_bus top {s_axi_wdata_i s_axi_wstrb_i}
au_spread_bus right {read_return_i s_axi_rdata_o}
