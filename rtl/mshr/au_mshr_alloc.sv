// MSHR allocation and merge

`include "au_assert.svh"

module au_mshr_alloc
  import au_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumMshrs,
    localparam int unsigned IdBits = $clog2(Entries),
    localparam int unsigned PositionBits = (Cfg.MshrMerges > 1) ? $clog2(Cfg.MshrMerges) : 1,
    localparam int unsigned ListAddrBits = IdBits + PositionBits
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input entry_t [Entries-1:0] entry_i,

    // Lookup from S1, and the entries whose line lies in the blocked granule
    input  line_addr_t                 lookup_addr_i,
    input  logic         [Entries-1:0] in_block_i,
    output mshr_lookup_t               lookup_o,

    // Allocation from S3, and the registered copy of the next cycle
    input  logic                    alloc_valid_i,
    output logic                    alloc_ready_o,
    input  line_addr_t              alloc_addr_i,
    input  logic                    alloc_device_i,
    output logic                    alloc_fire_o,
    output logic       [IdBits-1:0] alloc_index_o,
    output logic                    queue_valid_o,
    output logic                    queue_device_o,
    output logic       [IdBits-1:0] queue_index_o,
    output line_addr_t              queue_addr_o,

    // Merge from S3
    input  logic                  merge_valid_i,
    input  mshr_id_t              merge_id_i,
    input  mshr_op_t              merge_i,
    output logic                  merge_accept_o,
    output logic                  merge_fire_o,
    output logic     [IdBits-1:0] merge_index_o,

    // Freed ids
    input logic              free_valid_i,
    input logic [IdBits-1:0] free_id_i,

    // Merge list read by the runner
    input  logic                        list_read_i,
    input  logic     [ListAddrBits-1:0] list_read_addr_i,
    output mshr_op_t                    list_op_o
);

  localparam int unsigned ListDepth = Entries << PositionBits;
  localparam int unsigned FreshBits = $clog2(Entries + 1);
  localparam op_index_t MergeLimit = op_index_t'(Cfg.MshrMerges);
  localparam logic [FreshBits-1:0] FreshEnd = FreshBits'(Entries);

  typedef logic [IdBits-1:0] index_t;

  logic [Entries-1:0] mergeable;
  logic [FreshBits-1:0] fresh_q;
  logic fresh_left;
  logic recycled_valid;
  index_t recycled_id;
  logic alloc_fire;
  index_t alloc_index;
  logic queue_valid_q;
  logic queue_device_q;
  index_t queue_index_q;
  line_addr_t queue_addr_q;
  logic merge_fire;
  index_t merge_index;
  logic [PositionBits-1:0] merge_position;

  // Merge eligibility per entry
  for (genvar i = 0; i < Entries; i++) begin : g_mergeable
    assign mergeable[i] = entry_i[i].valid && entry_i[i].has_way
        && (entry_i[i].merges < MergeLimit) && !entry_i[i].closing && !entry_i[i].error
        && !entry_i[i].snooped;
  end

  // Line lookup
  au_mshr_lookup #(
      .Cfg(Cfg)
  ) u_lookup (
      .entry_i    (entry_i),
      .mergeable_i(mergeable),
      .in_block_i (in_block_i),
      .addr_i     (lookup_addr_i),
      .lookup_o   (lookup_o)
  );

  // Allocate fresh ids after reset, then recycled ones
  assign fresh_left = (fresh_q != FreshEnd);
  assign alloc_ready_o = fresh_left || recycled_valid;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign alloc_index = fresh_left ? index_t'(fresh_q) : recycled_id;

  au_fifo #(
      .T    (index_t),
      .Depth(Entries)
  ) u_free_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(free_valid_i),
      .push_ready_o(),
      .push_data_i (free_id_i),
      .pop_valid_o (recycled_valid),
      .pop_ready_i (alloc_fire && !fresh_left),
      .pop_data_o  (recycled_id),
      .count_o     ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (alloc_fire && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Queue each new entry one cycle after its allocation. The send and memory
  // queues read their RAM copy at the next head, and a push in the allocation
  // cycle would read the row while it is written, on a path that starts at S3.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q  <= 1'b0;
      queue_device_q <= 1'b0;
      queue_index_q  <= '0;
    end else begin
      queue_valid_q <= alloc_fire;
      if (alloc_fire) begin
        queue_device_q <= alloc_device_i;
        queue_index_q  <= alloc_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      queue_addr_q <= alloc_addr_i;
    end
  end

  // Accept merges into entries that still take them. A merge always finds
  // the entry its lookup saw: a tag write, which frees an entry, waits while
  // the set has an operation in S1 to S3, and an entry freed without one
  // refuses merges from the cycle after its GO on.
  assign merge_index = index_t'(merge_id_i);
  assign merge_accept_o = merge_valid_i && (int'(merge_id_i) < int'(Entries))
      && mergeable[merge_index];
  assign merge_fire = merge_accept_o;
  assign merge_position = entry_i[merge_index].merges[PositionBits-1:0];

  // Merged operations, one row per entry and position
  au_ram_1r1w #(
      .Depth(ListDepth),
      .Width($bits(mshr_op_t))
  ) u_list (
      .clk_i  (clk_i),
      .write_i(merge_fire),
      .waddr_i({merge_index, merge_position}),
      .wdata_i(merge_i),
      .wmask_i('1),
      .read_i (list_read_i),
      .raddr_i(list_read_addr_i),
      .rdata_o(list_op_o)
  );

  // Outputs
  assign alloc_fire_o   = alloc_fire;
  assign alloc_index_o  = alloc_index;
  assign queue_valid_o  = queue_valid_q;
  assign queue_device_o = queue_device_q;
  assign queue_index_o  = queue_index_q;
  assign queue_addr_o   = queue_addr_q;
  assign merge_fire_o   = merge_fire;
  assign merge_index_o  = merge_index;

  // Assertions
  `AU_ASSERT_INIT(entries_in_range, (Entries >= 2) && (Entries <= MaxMshrs))
  `AU_ASSERT_INIT(merges_in_range, (Cfg.MshrMerges >= 1) && (Cfg.MshrMerges <= MaxMerges))
  `AU_ASSERT(fresh_in_range, fresh_q <= FreshEnd)
  `AU_ASSERT(merge_to_live_entry, merge_fire |-> entry_i[merge_index].valid)
  `AU_ASSERT(no_merge_while_snooped, merge_fire |-> !entry_i[merge_index].snooped)

endmodule
