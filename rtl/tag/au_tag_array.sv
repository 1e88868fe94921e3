// Tag state array

`include "au_assert.svh"

module au_tag_array
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned Sets = Cfg.NumSets,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned EntryBits = LineAddrWidth - SetBits + 3,
    localparam int unsigned CheckBits = au_secded_pkg::au_secded_check_width(EntryBits),
    localparam int unsigned PlruBits = Ways - 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Read in S1, entries in S2
    input  logic                               read_i,
    input  logic [ SetBits-1:0]                read_set_i,
    output logic [    Ways-1:0][EntryBits-1:0] raw_o,
    output logic [    Ways-1:0][EntryBits-1:0] corrected_o,
    output logic [    Ways-1:0][CheckBits-1:0] syndrome_o,
    output logic [    Ways-1:0]                single_error_o,
    output logic [    Ways-1:0]                double_error_o,
    output logic [PlruBits-1:0]                plru_o,

    // Tag write of the chosen ways
    input logic                              write_i,
    input logic [SetBits-1:0]                write_set_i,
    input logic [   Ways-1:0]                write_ways_i,
    input logic [   Ways-1:0][EntryBits-1:0] write_entries_i,

    // Pseudo-LRU write
    input logic                plru_write_i,
    input logic [ SetBits-1:0] plru_write_set_i,
    input logic [PlruBits-1:0] plru_write_state_i
);

  localparam int unsigned TagWordBits = EntryBits + CheckBits;
  localparam int unsigned RowBits = Ways * TagWordBits;

  logic init_write;
  logic [SetBits-1:0] init_set;

  logic ram_write;
  logic [SetBits-1:0] ram_write_set;
  logic [RowBits-1:0] ram_wdata;
  logic [RowBits-1:0] ram_wmask;
  logic [RowBits-1:0] ram_rdata;
  logic plru_ram_write;
  logic [SetBits-1:0] plru_ram_set;
  logic [PlruBits-1:0] plru_ram_wdata;

  logic [Ways-1:0][EntryBits-1:0] entries_to_encode;
  logic [Ways-1:0][CheckBits-1:0] check_bits;

  // Reset sequencer
  au_tag_init #(
      .Sets(Sets)
  ) u_init (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_o(init_write),
      .set_o  (init_set),
      .done_o (init_done_o)
  );

  // Encode the ways to write; the sequencer writes every way invalid
  for (genvar way = 0; way < Ways; way++) begin : g_encode
    assign entries_to_encode[way] = init_write ? '0 : write_entries_i[way];

    au_secded_enc #(
        .DataWidth(EntryBits)
    ) u_enc (
        .data_i (entries_to_encode[way]),
        .check_o(check_bits[way])
    );

    assign ram_wdata[way*TagWordBits+:TagWordBits] = {check_bits[way], entries_to_encode[way]};
    assign ram_wmask[way*TagWordBits+:TagWordBits] = {TagWordBits{init_write || write_ways_i[way]}};
  end

  assign ram_write = init_write || write_i;
  assign ram_write_set = init_write ? init_set : write_set_i;

  au_ram_1r1w #(
      .Depth(Sets),
      .Width(RowBits)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .write_i(ram_write),
      .waddr_i(ram_write_set),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .read_i (read_i),
      .raddr_i(read_set_i),
      .rdata_o(ram_rdata)
  );

  // Decode every way of the set read
  for (genvar way = 0; way < Ways; way++) begin : g_decode
    logic [EntryBits-1:0] raw_entry;
    logic [CheckBits-1:0] raw_check;

    assign {raw_check, raw_entry} = ram_rdata[way*TagWordBits+:TagWordBits];
    assign raw_o[way] = raw_entry;

    au_secded_dec #(
        .DataWidth(EntryBits)
    ) u_dec (
        .data_i        (raw_entry),
        .check_i       (raw_check),
        .data_o        (corrected_o[way]),
        .syndrome_o    (syndrome_o[way]),
        .single_error_o(single_error_o[way]),
        .double_error_o(double_error_o[way])
    );
  end

  // Pseudo-LRU bits
  assign plru_ram_write = init_write || plru_write_i;
  assign plru_ram_set   = init_write ? init_set : plru_write_set_i;
  assign plru_ram_wdata = init_write ? '0 : plru_write_state_i;

  au_ram_1r1w #(
      .Depth(Sets),
      .Width(PlruBits)
  ) u_plru_ram (
      .clk_i  (clk_i),
      .write_i(plru_ram_write),
      .waddr_i(plru_ram_set),
      .wdata_i(plru_ram_wdata),
      .wmask_i('1),
      .read_i (read_i),
      .raddr_i(read_set_i),
      .rdata_o(plru_o)
  );

  // Assertions
  `AU_ASSERT_INIT(ways_power_of_two, (Ways >= 2) && ((Ways & (Ways - 1)) == 0))
  `AU_ASSERT(no_access_during_init, !init_done_o |-> !(read_i || write_i || plru_write_i))
  `AU_ASSERT_KNOWN(write_known, {read_i, write_i, plru_write_i})

endmodule
