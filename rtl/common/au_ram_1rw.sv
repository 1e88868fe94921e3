// Single-port RAM

`include "au_assert.svh"

module au_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned MaskGroupWidth = Width,
    localparam int unsigned AddressWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                    clk_i,
    input  logic                    req_i,
    input  logic                    write_i,
    input  logic [AddressWidth-1:0] addr_i,
    input  logic [       Width-1:0] wdata_i,
    input  logic [       Width-1:0] wmask_i,
    output logic [       Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] rdata_q;

  // Merge the enabled bits into the stored word in one write port
  always_ff @(posedge clk_i) begin
    if (req_i && write_i) begin
      memory_q[addr_i] <= (memory_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // Read and hold until the next read
  always_ff @(posedge clk_i) begin
    if (req_i && !write_i) begin
      rdata_q <= memory_q[addr_i];
    end
  end

  localparam int unsigned Groups = Width / MaskGroupWidth;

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
    localparam au_ram_macro_pkg::single_port_e Kind = au_ram_macro_pkg::pick_single_port(
        Depth, Width, MaskGroupWidth
    );
    localparam au_ram_macro_pkg::shape_t Shape = au_ram_macro_pkg::single_port_shape(Kind);
    localparam int unsigned MacroWidth = Shape.width;
    localparam int unsigned MacroAddressWidth = $clog2(Shape.depth);
    localparam int unsigned Rows = au_ram_macro_pkg::ceil_div(Depth, Shape.depth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned GroupColumns = au_ram_macro_pkg::group_columns(MaskGroupWidth, Shape);

    logic [MacroAddressWidth-1:0] macro_address;
    logic [RowWidth-1:0] access_row;
    logic [RowWidth-1:0] read_row_q;
    logic read_done_q;
    logic [Groups-1:0][GroupColumns-1:0][MacroWidth-1:0] tile_wdata;
    logic [Rows-1:0][Groups-1:0][GroupColumns-1:0][MacroWidth-1:0] tile_rdata;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] hold_q;

    // Split the address into macro row and macro address
    assign macro_address = MacroAddressWidth'(addr_i);
    if (Rows > 1) begin : g_rows
      assign access_row = RowWidth'(addr_i >> MacroAddressWidth);
    end else begin : g_one_row
      assign access_row = '0;
    end

    // Spread each mask group over its own macro columns
    always_comb begin
      tile_wdata = '0;
      for (int group = 0; group < Groups; group++) begin
        for (int bit_index = 0; bit_index < MaskGroupWidth; bit_index++) begin
          tile_wdata[group][bit_index/MacroWidth][bit_index%MacroWidth] =
              wdata_i[group*MaskGroupWidth+bit_index];
        end
      end
    end

    // Enable a written column only when its group is written
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar group = 0; group < Groups; group++) begin : g_group
        for (genvar column = 0; column < GroupColumns; column++) begin : g_column
          logic enable;

          assign enable = req_i && (access_row == RowWidth'(row)) &&
              (!write_i || wmask_i[group*MaskGroupWidth]);

          case (Kind)
            au_ram_macro_pkg::Fakeram7_128x64: begin : g_kind
              fakeram7_128x64 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_2048x39: begin : g_kind
              fakeram7_2048x39 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_256x256: begin : g_kind
              fakeram7_256x256 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_256x32: begin : g_kind
              fakeram7_256x32 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_256x34: begin : g_kind
              fakeram7_256x34 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_64x21: begin : g_kind
              fakeram7_64x21 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_64x25: begin : g_kind
              fakeram7_64x25 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_64x256: begin : g_kind
              fakeram7_64x256 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram7_64x28: begin : g_kind
              fakeram7_64x28 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram_256x128: begin : g_kind
              fakeram_256x128 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram_256x64: begin : g_kind
              fakeram_256x64 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram_32x46: begin : g_kind
              fakeram_32x46 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram_512x8: begin : g_kind
              fakeram_512x8 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram_64x20: begin : g_kind
              fakeram_64x20 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
            au_ram_macro_pkg::Fakeram_64x22: begin : g_kind
              fakeram_64x22 u_macro (
                  .clk    (clk_i),
                  .ce_in  (enable),
                  .we_in  (write_i),
                  .addr_in(macro_address),
                  .wd_in  (tile_wdata[group][column]),
                  .rd_out (tile_rdata[row][group][column])
              );
            end
          endcase
        end
      end
    end

    // Gather the row of the last read
    always_comb begin
      for (int group = 0; group < Groups; group++) begin
        for (int bit_index = 0; bit_index < MaskGroupWidth; bit_index++) begin
          macro_rdata[group*MaskGroupWidth+bit_index] =
              tile_rdata[read_row_q][group][bit_index/MacroWidth][bit_index%MacroWidth];
        end
      end
    end

    // Hold the read data across later writes, because the macro output
    // follows every enabled access. These flops only steer read data, which
    // is undefined before the first read, so they need no reset.
    always_ff @(posedge clk_i) begin
      read_done_q <= req_i && !write_i;
      if (req_i && !write_i) begin
        read_row_q <= access_row;
      end
      if (read_done_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_done_q ? macro_rdata : hold_q;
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
  `AU_ASSERT_INIT(mask_groups_fit, (MaskGroupWidth >= 1) && (Width % MaskGroupWidth == 0))
  `AU_ASSERT_CLK(access_known, req_i |-> !$isunknown({write_i, addr_i}), clk_i, checks_on)
  `AU_ASSERT_CLK(address_in_range, req_i |-> ({1'b0, addr_i} < (AddressWidth + 1)'(Depth)), clk_i,
                 checks_on)
  `AU_ASSERT_CLK(mask_groups_uniform, (req_i && write_i) |-> groups_uniform(wmask_i), clk_i, checks_on)

  // Check that every mask group is all ones or all zeros
  function automatic logic groups_uniform(logic [Width-1:0] mask);
    logic [MaskGroupWidth-1:0] group_mask;
    for (int group = 0; group < Groups; group++) begin
      group_mask = mask[group*MaskGroupWidth+:MaskGroupWidth];
      if ((group_mask != '0) && (group_mask != '1)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endmodule
