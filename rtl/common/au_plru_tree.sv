// Tree pseudo-LRU

`include "au_assert.svh"

// Nodes are numbered heap style from the root (node n has children 2n+1 and
// 2n+2). A set node bit sends the next victim to the upper-index subtree.
module au_plru_tree #(
    parameter int unsigned Ways = 16,
    localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic [    Ways-2:0] state_i,
    input  logic                touch_valid_i,
    input  logic [WayWidth-1:0] touch_way_i,
    output logic [    Ways-2:0] state_o,
    input  logic [    Ways-1:0] eligible_i,
    output logic                victim_valid_o,
    output logic [WayWidth-1:0] victim_way_o
);

  localparam int unsigned Levels = WayWidth;
  localparam int unsigned Nodes = Ways - 1;

  // Leaves sit after the inner nodes in the same numbering
  logic [2*Ways-2:0] subtree_eligible;

  // Point every node on the touched path away from the touched way
  for (genvar level = 0; level < Levels; level++) begin : g_touch_level
    for (genvar position = 0; position < 2 ** level; position++) begin : g_touch_node
      localparam int unsigned Node = 2 ** level - 1 + position;
      logic on_path;
      if (level == 0) begin : g_root
        assign on_path = touch_valid_i;
      end else begin : g_inner
        assign on_path = touch_valid_i && (touch_way_i[WayWidth-1-:level] == level'(position));
      end
      assign state_o[Node] = on_path ? !touch_way_i[WayWidth-1-level] : state_i[Node];
    end
  end

  // Gather eligibility per subtree
  assign subtree_eligible[2*Ways-2:Nodes] = eligible_i;

  for (genvar node = 0; node < Nodes; node++) begin : g_eligible
    assign subtree_eligible[node] = subtree_eligible[2*node+1] || subtree_eligible[2*node+2];
  end

  assign victim_valid_o = subtree_eligible[0];

  // Follow the node bits, avoiding subtrees with nothing eligible
  always_comb begin
    int unsigned node;
    logic go_upper;
    node = 0;
    victim_way_o = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      go_upper = !subtree_eligible[2*node+1] || (state_i[node] && subtree_eligible[2*node+2]);
      victim_way_o[WayWidth-1-level] = go_upper;
      node = 2 * node + 1 + int'(go_upper);
    end
  end

  // Assertions
  `AU_ASSERT_INIT(ways_power_of_two, (Ways >= 2) && ((Ways & (Ways - 1)) == 0))
  `AU_ASSERT_COMB(victim_eligible, $isunknown({state_i, eligible_i})
                  || !victim_valid_o || eligible_i[victim_way_o])

`ifndef SYNTHESIS
  // Check that the touched way is never the next plain victim
  logic [WayWidth-1:0] next_victim;

  always_comb begin
    int unsigned node;
    node = 0;
    next_victim = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      next_victim[WayWidth-1-level] = state_o[node];
      node = 2 * node + 1 + int'(state_o[node]);
    end
  end

  `AU_ASSERT_COMB(touched_not_next, $isunknown({touch_valid_i, touch_way_i, state_i})
                  || !touch_valid_i || (next_victim != touch_way_i))
`endif

endmodule
