// MSHR entry information copy

`include "au_assert.svh"

module au_mshr_info_ram #(
    parameter type T = logic,
    parameter int unsigned Entries = 8,
    localparam int unsigned IdBits = $clog2(Entries)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              write_i,
    input  logic [IdBits-1:0] waddr_i,
    input  T                  wdata_i,
    input  logic              read_i,
    input  logic [IdBits-1:0] raddr_i,
    output T                  rdata_o
);

  au_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(T))
  ) u_ram (
      .clk_i  (clk_i),
      .write_i(write_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .wmask_i('1),
      .read_i (read_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

  // Assertions
  `AU_ASSERT_INIT(entries_valid, Entries >= 2)
  `AU_ASSERT_KNOWN(control_known, {write_i, read_i})
  `AU_ASSERT(no_read_of_written_row, (read_i && write_i) |-> (raddr_i != waddr_i))

endmodule
