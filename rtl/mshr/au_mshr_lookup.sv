// MSHR line lookup

`include "au_assert.svh"

module au_mshr_lookup
  import au_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumMshrs
) (
    input  entry_t       [Entries-1:0] entry_i,
    input  logic         [Entries-1:0] mergeable_i,
    input  logic         [Entries-1:0] in_block_i,
    input  line_addr_t                 addr_i,
    output mshr_lookup_t               lookup_o
);

  localparam int unsigned SetBits = $clog2(Cfg.NumSets);

  logic      [Entries-1:0] match;
  way_mask_t [Entries-1:0] held_way;
  way_mask_t [Entries-1:0] block_way;
  mshr_id_t  [Entries-1:0] match_id;
  way_t      [Entries-1:0] match_way;

  // Compare every entry's line and set
  for (genvar i = 0; i < Entries; i++) begin : g_compare
    logic same_set;

    assign match[i] = entry_i[i].valid && (entry_i[i].addr == addr_i);
    assign same_set = entry_i[i].valid && entry_i[i].has_way
        && (entry_i[i].addr[SetBits-1:0] == addr_i[SetBits-1:0]);
    assign held_way[i] = same_set ? (way_mask_t'(1) << entry_i[i].way) : '0;
    assign block_way[i] = in_block_i[i] ? held_way[i] : '0;
    assign match_id[i] = match[i] ? mshr_id_t'(i) : '0;
    assign match_way[i] = match[i] ? entry_i[i].way : '0;
  end

  // Reduce to one answer; at most one entry holds a line
  always_comb begin
    lookup_o = '0;
    for (int i = 0; i < Entries; i++) begin
      lookup_o.hit = lookup_o.hit | match[i];
      lookup_o.id = lookup_o.id | match_id[i];
      lookup_o.can_merge = lookup_o.can_merge | (match[i] && mergeable_i[i]);
      lookup_o.has_go = lookup_o.has_go | (match[i] && entry_i[i].go);
      lookup_o.no_way = lookup_o.no_way | (match[i] && !entry_i[i].has_way);
      lookup_o.way = lookup_o.way | match_way[i];
      lookup_o.reserved_ways = lookup_o.reserved_ways | held_way[i];
      lookup_o.granule_ways = lookup_o.granule_ways | block_way[i];
    end
    lookup_o.write_merge_ok = lookup_o.can_merge;
  end

  // Assertions
  `AU_ASSERT_INIT(sets_power_of_two, (Cfg.NumSets & (Cfg.NumSets - 1)) == 0)
  `AU_ASSERT_COMB(one_entry_per_line, $isunknown(match) || $onehot0(match))
  `AU_ASSERT_COMB(granule_ways_reserved, $isunknown(lookup_o)
                  || ((lookup_o.granule_ways & ~lookup_o.reserved_ways) == '0))

endmodule
