// Burst slots and per-ID order

`include "au_assert.svh"

module au_axi_slots
  import au_pkg::*;
#(
    parameter int unsigned Entries = 64,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Spare entry and allocation
    output logic                     spare_valid_o,
    output logic    [IndexWidth-1:0] spare_index_o,
    input  logic                     alloc_valid_i,
    input  axi_id_t                  alloc_id_i,

    // Head of the ID passes to the next entry
    input logic                  release_valid_i,
    input logic [IndexWidth-1:0] release_index_i,

    // Entry returned
    input logic                  free_valid_i,
    input logic [IndexWidth-1:0] free_index_i,

    output logic [Entries-1:0] busy_o,
    output logic [Entries-1:0] head_o
);

  typedef logic [IndexWidth-1:0] index_t;

  logic [Entries-1:0] busy_d, busy_q;
  logic spare_valid_d, spare_valid_q;
  index_t spare_index_d, spare_index_q;
  logic   free_found;
  index_t free_index;
  logic   refill;

  // Pick the next spare entry
  au_prio_enc #(
      .Width(Entries)
  ) u_free_enc (
      .request_i(~busy_q),
      .valid_o  (free_found),
      .index_o  (free_index)
  );

  assign refill = !spare_valid_q || alloc_valid_i;

  always_comb begin
    spare_valid_d = spare_valid_q;
    spare_index_d = spare_index_q;
    if (refill) begin
      spare_valid_d = free_found;
      spare_index_d = free_index;
    end
  end

  // Claim the spare and return freed entries
  always_comb begin
    busy_d = busy_q;
    if (refill && free_found) begin
      busy_d[free_index] = 1'b1;
    end
    if (free_valid_i) begin
      busy_d[free_index_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      spare_valid_q <= 1'b0;
      spare_index_q <= '0;
    end else begin
      busy_q <= busy_d;
      spare_valid_q <= spare_valid_d;
      spare_index_q <= spare_index_d;
    end
  end

  // Per-ID order
  au_axi_order #(
      .Entries(Entries)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_index_i  (spare_index_q),
      .alloc_id_i     (alloc_id_i),
      .release_valid_i(release_valid_i),
      .release_index_i(release_index_i),
      .head_o         (head_o)
  );

  assign spare_valid_o = spare_valid_q;
  assign spare_index_o = spare_index_q;
  assign busy_o = busy_q;

  // Assertions
  `AU_ASSERT_INIT(entries_fit, (Entries >= 1) && (Entries <= MaxSlots))
  `AU_ASSERT_KNOWN(control_known, {alloc_valid_i, release_valid_i, free_valid_i})
  `AU_ASSERT(alloc_needs_spare, alloc_valid_i |-> spare_valid_q)
  `AU_ASSERT(spare_is_busy, spare_valid_q |-> busy_q[spare_index_q])
  `AU_ASSERT(free_busy_entry, free_valid_i |-> busy_q[free_index_i])
  `AU_ASSERT(free_not_spare, free_valid_i |-> !(spare_valid_q && (free_index_i == spare_index_q)))

endmodule
