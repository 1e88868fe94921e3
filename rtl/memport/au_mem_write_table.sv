// Outstanding memory write table

`include "au_assert.svh"

module au_mem_write_table
  import au_pkg::*;
  import au_mem_pkg::*;
#(
    parameter int unsigned Slots = 32,
    parameter int unsigned Checks = 4,
    localparam int unsigned SlotIndexWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Same-line lookups of the masters' client requests
    input  line_addr_t [Checks-1:0] check_addr_i,
    output logic       [Checks-1:0] check_hit_o,

    // Allocation, the cache master from the low end and the host master from the high end
    input  logic             [1:0]                     alloc_valid_i,
    output logic             [1:0]                     alloc_ready_o,
    output logic             [1:0][SlotIndexWidth-1:0] alloc_slot_o,
    input  mem_write_entry_t [1:0]                     alloc_i,

    // Release at B
    input logic [1:0]                     free_valid_i,
    input logic [1:0][SlotIndexWidth-1:0] free_slot_i,

    output logic             [Slots-1:0] busy_o,
    output mem_write_entry_t [Slots-1:0] entry_o
);

  logic [Slots-1:0] busy_d, busy_q;
  mem_write_entry_t [Slots-1:0] entry_q;
  logic [Slots-1:0] free;
  logic [Slots-1:0] free_reversed;
  logic low_valid;
  logic high_valid;
  logic [SlotIndexWidth-1:0] low_slot;
  logic [SlotIndexWidth-1:0] high_slot_reversed;
  logic [SlotIndexWidth-1:0] high_slot;
  logic [1:0] alloc_fire;

  // Compare every lookup with every busy slot
  always_comb begin
    for (int check = 0; check < Checks; check++) begin
      check_hit_o[check] = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (busy_q[slot] && (entry_q[slot].addr == check_addr_i[check])) begin
          check_hit_o[check] = 1'b1;
        end
      end
    end
  end

  // Find the lowest and the highest free slot
  assign free = ~busy_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      free_reversed[slot] = free[Slots-1-slot];
    end
  end

  au_prio_enc #(
      .Width(Slots)
  ) u_low_enc (
      .request_i(free),
      .valid_o  (low_valid),
      .index_o  (low_slot)
  );

  au_prio_enc #(
      .Width(Slots)
  ) u_high_enc (
      .request_i(free_reversed),
      .valid_o  (high_valid),
      .index_o  (high_slot_reversed)
  );

  assign high_slot = SlotIndexWidth'(Slots - 1) - high_slot_reversed;

  // The host master takes the last free slot only when the cache master does not
  assign alloc_ready_o[0] = low_valid;
  assign alloc_ready_o[1] = high_valid && (!alloc_valid_i[0] || (high_slot != low_slot));
  assign alloc_slot_o[0] = low_slot;
  assign alloc_slot_o[1] = high_slot;
  assign alloc_fire = alloc_valid_i & alloc_ready_o;

  // Update the busy bits
  always_comb begin
    busy_d = busy_q;
    for (int master = 0; master < 2; master++) begin
      if (free_valid_i[master]) begin
        busy_d[free_slot_i[master]] = 1'b0;
      end
    end
    for (int master = 0; master < 2; master++) begin
      if (alloc_fire[master]) begin
        busy_d[alloc_slot_o[master]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int master = 0; master < 2; master++) begin
      if (alloc_fire[master]) begin
        entry_q[alloc_slot_o[master]] <= alloc_i[master];
      end
    end
  end

  assign busy_o  = busy_q;
  assign entry_o = entry_q;

  // Assertions
  `AU_ASSERT_INIT(slots_in_range, (Slots >= 2) && (Slots <= 256))
  `AU_ASSERT_KNOWN(control_known, {alloc_valid_i, free_valid_i})
  `AU_ASSERT(alloc_from_free_slot, alloc_fire[0] |-> !busy_q[alloc_slot_o[0]])
  `AU_ASSERT(alloc_distinct, (&alloc_fire) |-> (alloc_slot_o[0] != alloc_slot_o[1]))
  `AU_ASSERT(free_busy_slot_0, free_valid_i[0] |-> busy_q[free_slot_i[0]])
  `AU_ASSERT(free_busy_slot_1, free_valid_i[1] |-> busy_q[free_slot_i[1]])
  `AU_ASSERT(free_distinct, (&free_valid_i) |-> (free_slot_i[0] != free_slot_i[1]))
  `AU_ASSERT(free_own_master_0,
             free_valid_i[0] |-> (entry_q[free_slot_i[0]].master == MemMasterCache))
  `AU_ASSERT(free_own_master_1,
             free_valid_i[1] |-> (entry_q[free_slot_i[1]].master == MemMasterHost))

`ifndef SYNTHESIS
  // A write allocates only a line without an outstanding write, and the two
  // masters never allocate one line together
  logic [1:0] alloc_line_busy;

  always_comb begin
    for (int master = 0; master < 2; master++) begin
      alloc_line_busy[master] = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (busy_q[slot] && (entry_q[slot].addr == alloc_i[master].addr)) begin
          alloc_line_busy[master] = 1'b1;
        end
      end
    end
  end

  `AU_ASSERT(alloc_line_free_0, alloc_fire[0] |-> !alloc_line_busy[0])
  `AU_ASSERT(alloc_line_free_1, alloc_fire[1] |-> !alloc_line_busy[1])
  `AU_ASSERT(alloc_lines_differ, (&alloc_fire) |-> (alloc_i[0].addr != alloc_i[1].addr))

  // At most one outstanding write per line
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int other = slot + 1; other < Slots; other++) begin
          assert (!(busy_q[slot] && busy_q[other] && (entry_q[slot].addr == entry_q[other].addr)))
          else $error("%m: two outstanding writes to line %h", entry_q[slot].addr);
        end
      end
    end
  end
`endif

endmodule
