// Per-ID response order

`include "au_assert.svh"

module au_axi_order
  import au_pkg::*;
#(
    parameter int unsigned Entries = 64,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned Ids = 2 ** AxiIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input logic    [IndexWidth-1:0] alloc_index_i,
    input axi_id_t                  alloc_id_i,

    input logic                  release_valid_i,
    input logic [IndexWidth-1:0] release_index_i,

    output logic [Entries-1:0] head_o
);

  logic [Entries-1:0] live_d, live_q;
  logic [Entries-1:0] head_d, head_q;
  logic [Entries-1:0] has_next_d, has_next_q;
  logic [Entries-1:0][IndexWidth-1:0] next_d, next_q;
  axi_id_t [Entries-1:0] id_d, id_q;
  logic [Ids-1:0] tail_valid_d, tail_valid_q;
  logic [Ids-1:0][IndexWidth-1:0] tail_d, tail_q;

  // Release registered on the way in
  logic release_valid_q;
  logic [IndexWidth-1:0] release_index_q;

  logic link;
  axi_id_t release_id;
  logic successor_valid;
  logic [IndexWidth-1:0] successor;

  // Take the release a cycle late, so that the hand-off below starts at flops.
  // Appending before the release is applied links the new entry behind the
  // leaving one, and the hand-off then makes it the head, as a release and an
  // append in the same cycle would.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_index_q <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      release_index_q <= release_index_i;
    end
  end

  assign release_id = id_q[release_index_q];
  assign successor_valid = release_valid_q && has_next_q[release_index_q];
  assign successor = next_q[release_index_q];

  // Link behind the youngest live entry of the ID unless it leaves now
  assign link = tail_valid_q[alloc_id_i] &&
      !(release_valid_q && (release_index_q == tail_q[alloc_id_i]));

  always_comb begin
    live_d = live_q;
    head_d = head_q;
    has_next_d = has_next_q;
    next_d = next_q;
    id_d = id_q;
    tail_valid_d = tail_valid_q;
    tail_d = tail_q;

    // Hand the head to the successor
    if (release_valid_q) begin
      live_d[release_index_q] = 1'b0;
      head_d[release_index_q] = 1'b0;
      has_next_d[release_index_q] = 1'b0;
      if (successor_valid) begin
        head_d[successor] = 1'b1;
      end else begin
        tail_valid_d[release_id] = 1'b0;
      end
    end

    // Append a new entry
    if (alloc_valid_i) begin
      live_d[alloc_index_i] = 1'b1;
      head_d[alloc_index_i] = !link;
      has_next_d[alloc_index_i] = 1'b0;
      id_d[alloc_index_i] = alloc_id_i;
      tail_valid_d[alloc_id_i] = 1'b1;
      tail_d[alloc_id_i] = alloc_index_i;
      if (link) begin
        has_next_d[tail_q[alloc_id_i]] = 1'b1;
        next_d[tail_q[alloc_id_i]] = alloc_index_i;
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      head_q <= '0;
      has_next_q <= '0;
      tail_valid_q <= '0;
    end else begin
      live_q <= live_d;
      head_q <= head_d;
      has_next_q <= has_next_d;
      tail_valid_q <= tail_valid_d;
    end
  end

  // Links and IDs, qualified by the state above
  always_ff @(posedge clk_i) begin
    next_q <= next_d;
    id_q   <= id_d;
    tail_q <= tail_d;
  end

  // Show the heads with the registered release already applied
  always_comb begin
    head_o = head_q;
    if (release_valid_q) begin
      head_o[release_index_q] = 1'b0;
    end
    if (successor_valid) begin
      head_o[successor] = 1'b1;
    end
  end

  // Assertions
  `AU_ASSERT_INIT(entries_fit, Entries <= MaxSlots)
  `AU_ASSERT_KNOWN(control_known, {alloc_valid_i, release_valid_i})
  `AU_ASSERT(alloc_free_entry, alloc_valid_i |-> !live_q[alloc_index_i])
  `AU_ASSERT(release_head_only, release_valid_i |-> head_o[release_index_i])
  `AU_ASSERT(release_applied_to_head, release_valid_q |-> head_q[release_index_q])
  `AU_ASSERT(head_is_live, (head_q & ~live_q) == '0)
  `AU_ASSERT(alloc_index_in_range, alloc_valid_i |-> (32'(alloc_index_i) < Entries))
  `AU_ASSERT(release_index_in_range, release_valid_i |-> (32'(release_index_i) < Entries))

`ifndef SYNTHESIS
  // Heads per ID, and tails that name a live entry of their ID
  logic [Ids-1:0] head_seen;
  logic head_repeated;
  logic tail_stale;

  always_comb begin
    head_seen = '0;
    head_repeated = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (head_q[entry]) begin
        head_repeated = head_repeated || head_seen[id_q[entry]];
        head_seen[id_q[entry]] = 1'b1;
      end
    end
    tail_stale = 1'b0;
    for (int id = 0; id < Ids; id++) begin
      if (tail_valid_q[id] && (!live_q[tail_q[id]] || (id_q[tail_q[id]] != axi_id_t'(id)))) begin
        tail_stale = 1'b1;
      end
    end
  end

  `AU_ASSERT(one_head_per_id, !head_repeated)
  `AU_ASSERT(tail_is_live, !tail_stale)
`endif

endmodule
