// One-read one-write RAM

`include "au_assert.svh"

// A read of the address written in the same cycle returns the old data
module au_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddressWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                    clk_i,
    input  logic                    write_i,
    input  logic [AddressWidth-1:0] waddr_i,
    input  logic [       Width-1:0] wdata_i,
    input  logic [       Width-1:0] wmask_i,
    input  logic                    read_i,
    input  logic [AddressWidth-1:0] raddr_i,
    output logic [       Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] rdata_q;

  // Merge the enabled bits into the stored word. A whole-word write keeps
  // Yosys at one write port, where a per-bit loop makes one port per bit.
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      memory_q[waddr_i] <= (memory_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // Read and hold until the next read
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rdata_q <= memory_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Assertions
`ifndef SYNTHESIS
  // Hold the checks off at the first clock edge. The wrapper has no reset, and
  // at that edge its drivers still show their power-up state, because their
  // asynchronous reset only takes effect on the edge itself.
  logic checks_on;
  initial checks_on = 1'b0;
  always @(posedge clk_i) checks_on <= 1'b1;
`endif

  `AU_ASSERT_INIT(size_nonzero, (Depth >= 1) && (Width >= 1))
  `AU_ASSERT_CLK(read_address_in_range, read_i |-> !$isunknown(raddr_i)
                                        && ({1'b0, raddr_i} < (AddressWidth + 1)'(Depth)), clk_i,
                 checks_on)
  `AU_ASSERT_CLK(write_address_in_range, write_i |-> !$isunknown(waddr_i)
                                         && ({1'b0, waddr_i} < (AddressWidth + 1)'(Depth)), clk_i,
                 checks_on)

endmodule
