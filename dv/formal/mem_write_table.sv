// Memory write table harness

module mem_write_table_fv
  import au_pkg::*;
  import au_mem_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input line_addr_t       [1:0] check_addr_i,
    input logic             [1:0] alloc_valid_i,
    input mem_write_entry_t [1:0] alloc_i,
    input logic             [1:0] free_valid_i,
    input logic             [1:0] [1:0] free_slot_i,
    input line_addr_t             watched_i
);

  localparam int unsigned Slots = 4;
  localparam int unsigned Checks = 2;

  logic [Checks-1:0] check_hit;
  logic [1:0] alloc_ready;
  logic [1:0][1:0] alloc_slot;
  logic [Slots-1:0] busy;
  mem_write_entry_t [Slots-1:0] entry;
  logic [1:0] alloc_fire;

  au_mem_write_table #(
      .Slots (Slots),
      .Checks(Checks)
  ) u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .check_addr_i (check_addr_i),
      .check_hit_o  (check_hit),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o (alloc_slot),
      .alloc_i      (alloc_i),
      .free_valid_i (free_valid_i),
      .free_slot_i  (free_slot_i),
      .busy_o       (busy),
      .entry_o      (entry)
  );

  assign alloc_fire = alloc_valid_i & alloc_ready;

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // One arbitrary line is watched for the whole run
  line_addr_t watched_q;
  always_ff @(posedge clk_i) begin
    if (first_q) watched_q <= watched_i;
  end

  // Writes of the watched line from allocation to B, and their slots
  logic [Slots-1:0] holds_q;
  logic [1:0] outstanding_q;
  logic [1:0][1:0] alloc_count;
  always_comb begin
    alloc_count = '0;
    for (int master = 0; master < 2; master++) begin
      alloc_count[master] = (alloc_fire[master] && (alloc_i[master].addr == watched_q)) ? 2'd1 : 2'd0;
    end
  end

  logic [2:0] freed_count;
  always_comb begin
    freed_count = '0;
    for (int master = 0; master < 2; master++) begin
      if (free_valid_i[master] && holds_q[free_slot_i[master]]) freed_count = freed_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      holds_q <= '0;
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + alloc_count[0] + alloc_count[1] - freed_count[1:0];
      for (int master = 0; master < 2; master++) begin
        if (free_valid_i[master]) holds_q[free_slot_i[master]] <= 1'b0;
      end
      for (int master = 0; master < 2; master++) begin
        if (alloc_fire[master]) holds_q[alloc_slot[master]] <= (alloc_i[master].addr == watched_q);
      end
    end
  end

  // Master rules. Each master allocates a write only after its own check of
  // the line missed, the two masters never allocate one line in the same
  // cycle (the port holds the host master back a cycle), each names its own
  // master, and each frees a slot of its own at B.
  always_comb begin
    if (rst_ni) begin
      for (int master = 0; master < 2; master++) begin
        if (alloc_valid_i[master]) begin
          assume (check_addr_i[master] == alloc_i[master].addr);
          assume (!check_hit[master]);
          assume (alloc_i[master].master == mem_master_e'(master));
        end
        if (free_valid_i[master]) begin
          assume (busy[free_slot_i[master]]);
          assume (entry[free_slot_i[master]].master == mem_master_e'(master));
        end
      end
      if (&alloc_valid_i) assume (alloc_i[0].addr != alloc_i[1].addr);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (outstanding_q <= 1);
      assert ((outstanding_q != 0) == (holds_q != '0));
      for (int slot = 0; slot < Slots; slot++) begin
        assert (holds_q[slot] == (busy[slot] && (entry[slot].addr == watched_q)));
        for (int other = slot + 1; other < Slots; other++) begin
          assert (!(busy[slot] && busy[other] && (entry[slot].addr == entry[other].addr)));
        end
      end
      for (int check = 0; check < Checks; check++) begin
        if (check_addr_i[check] == watched_q) assert (check_hit[check] == (outstanding_q != 0));
      end
      if (&alloc_fire) assert (alloc_slot[0] != alloc_slot[1]);
    end
  end

endmodule
