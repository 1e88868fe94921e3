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

  // Use macros only when a macro platform is named, so that the elaboration
  // checks run without the PDK. The behavioural array above is then left
  // unread, and synthesis removes it.
`ifdef SYNTHESIS
`ifdef AU_ASAP7_MACROS
  localparam bit UseMacros = (Depth * Width) > au_ram_macro_pkg::FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
`ifdef SYNTHESIS
`ifdef AU_ASAP7_MACROS
    localparam au_ram_macro_pkg::register_file_e Kind = au_ram_macro_pkg::pick_register_file(
        Depth, Width
    );
    localparam au_ram_macro_pkg::shape_t Shape = au_ram_macro_pkg::register_file_shape(Kind);
    localparam int unsigned MacroWidth = Shape.width;
    localparam int unsigned MacroAddressWidth = $clog2(Shape.depth);
    localparam int unsigned Rows = au_ram_macro_pkg::ceil_div(Depth, Shape.depth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned Columns = au_ram_macro_pkg::ceil_div(Width, MacroWidth);

    logic [MacroAddressWidth-1:0] read_address;
    logic [MacroAddressWidth-1:0] write_address;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;
    logic [Columns*MacroWidth-1:0] padded_rdata;
    logic [Columns-1:0][MacroWidth-1:0] tile_wdata;
    logic [Columns-1:0][MacroWidth-1:0] tile_wmask;
    logic [Rows-1:0][Columns-1:0][MacroWidth-1:0] tile_rdata;

    // Split both addresses into macro row and macro address
    assign read_address  = MacroAddressWidth'(raddr_i);
    assign write_address = MacroAddressWidth'(waddr_i);
    if (Rows > 1) begin : g_rows
      assign read_row  = RowWidth'(raddr_i >> MacroAddressWidth);
      assign write_row = RowWidth'(waddr_i >> MacroAddressWidth);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Pad the last column
    assign tile_wdata = (Columns * MacroWidth)'(wdata_i);
    assign tile_wmask = (Columns * MacroWidth)'(wmask_i);

    // Enable only the addressed row
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = read_i && (read_row == RowWidth'(row));
      assign write_enable = write_i && (write_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        case (Kind)
          au_ram_macro_pkg::Fakeregfile_128x64: begin : g_kind
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_address),
                .rdata_out(tile_rdata[row][column]),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (write_address),
                .wdata_in (tile_wdata[column]),
                .wmask_in (tile_wmask[column])
            );
          end
          au_ram_macro_pkg::Fakeregfile_32x46: begin : g_kind
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_address),
                .rdata_out(tile_rdata[row][column]),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (write_address),
                .wdata_in (tile_wdata[column]),
                .wmask_in (tile_wmask[column])
            );
          end
          au_ram_macro_pkg::Fakeregfile_64x64: begin : g_kind
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (read_address),
                .rdata_out(tile_rdata[row][column]),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (write_address),
                .wdata_in (tile_wdata[column]),
                .wmask_in (tile_wmask[column])
            );
          end
        endcase
      end
    end

    // Select the row of the last read. The register file holds its output
    // between reads, and this select only steers read data, which is
    // undefined before the first read, so it needs no reset.
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= read_row;
      end
    end

    assign padded_rdata = tile_rdata[read_row_q];
    assign rdata_o = padded_rdata[Width-1:0];
`endif
`endif
  end else begin : g_flop
    assign rdata_o = rdata_q;
  end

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
