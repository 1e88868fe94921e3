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

  T ram_rdata;
  logic bypass_q;
  T bypass_data_q;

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
      .rdata_o(ram_rdata)
  );

  // Return the written entry when the read meets its allocation. The RAM
  // gives the old row then, and a queue can pop an id in the cycle after it
  // was allocated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else if (read_i) begin
      bypass_q <= write_i && (waddr_i == raddr_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i && write_i && (waddr_i == raddr_i)) begin
      bypass_data_q <= wdata_i;
    end
  end

  assign rdata_o = bypass_q ? bypass_data_q : ram_rdata;

  // Assertions
  `AU_ASSERT_INIT(entries_valid, Entries >= 2)
  `AU_ASSERT_KNOWN(control_known, {write_i, read_i})

endmodule
