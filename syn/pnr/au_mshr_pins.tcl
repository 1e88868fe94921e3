# Edges of the MSHR file's line-wide buses

# Spread the line-wide buses over the four edges, each edge with at most
# 1,100 of their pins, because an edge of the die takes about 1,180 pins
# three tracks apart. Left to itself the pin placer put the write buffer
# data, the memory answer and the fill in one corner beside the line data
# macros, and global routing overflowed there.
source [file join [file dirname [info script]] au_spread_bus.tcl]

au_spread_bus left {data_i mem_rsp_i}
au_spread_bus top {wbuf_data_i wbuf_mask_i evict_merge_o}
au_spread_bus right {fill_o}
au_spread_bus bottom {mem_req_o}
