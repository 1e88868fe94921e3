// Lowest-index priority encoder

`include "au_assert.svh"

module au_prio_enc #(
    parameter int unsigned Width = 8,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] request_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Levels = IndexWidth;
  localparam int unsigned PaddedWidth = 2 ** Levels;

  // Merge neighbouring pairs level by level, the lower one winning, so the
  // depth grows with the logarithm of Width
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = PaddedWidth >> level;

    logic [Count-1:0] valid;
    logic [Count-1:0][IndexWidth-1:0] index;

    if (level == 0) begin : g_leaves
      assign valid[Width-1:0] = request_i;
      if (Count > Width) begin : g_padding
        assign valid[Count-1:Width] = '0;
      end
      assign index = '0;
    end else begin : g_nodes
      for (genvar node = 0; node < Count; node++) begin : g_node
        logic low_valid;
        assign low_valid = g_level[level-1].valid[2*node];
        assign valid[node] = low_valid || g_level[level-1].valid[2*node+1];
        assign index[node] = low_valid ? g_level[level-1].index[2*node] :
            (g_level[level-1].index[2*node+1] | IndexWidth'(2 ** (level - 1)));
      end
    end
  end

  assign valid_o = g_level[Levels].valid[0];
  assign index_o = g_level[Levels].index[0];

  // Assertions
  `AU_ASSERT_INIT(width_nonzero, Width >= 1)
  `AU_ASSERT_COMB(valid_matches_request, $isunknown(request_i) || (valid_o == |request_i))

`ifndef SYNTHESIS
  logic [Width-1:0] below_index;

  assign below_index = ~({Width{1'b1}} << index_o);

  `AU_ASSERT_COMB(index_is_lowest, $isunknown(request_i)
                  || !valid_o || (request_i[index_o] && ((request_i & below_index) == '0)))
`endif

endmodule
