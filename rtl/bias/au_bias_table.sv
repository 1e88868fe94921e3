// Bias table

`include "au_assert.svh"

module au_bias_table
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Granules = Cfg.BiasGranules,
    // Pack enough bits per word that the clear takes no longer than the tag
    // array's own reset sequence, and never fewer than 64
    localparam int unsigned BiasWordBits = (Granules / Cfg.NumSets > 64) ?
        (Granules / Cfg.NumSets) : 64,
    localparam int unsigned Words = (Granules > BiasWordBits) ? (Granules / BiasWordBits) : 1,
    localparam int unsigned WordWidth = (Words > 1) ? $clog2(Words) : 1,
    localparam int unsigned BitWidth = $clog2(BiasWordBits)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Bit write from the flip engine
    input logic        write_valid_i,
    input granule_id_t write_granule_i,
    input logic        write_device_i,

    // Pipeline copy, answered one cycle later
    input  logic        pipe_read_i,
    input  granule_id_t pipe_granule_i,
    output logic        pipe_device_o,

    // Device-memory home copy, answered one cycle later
    input  logic        home_read_i,
    input  granule_id_t home_granule_i,
    output logic        home_device_o
);

  typedef logic [BiasWordBits-1:0] word_t;

  localparam logic [WordWidth-1:0] LastWord = WordWidth'(Words - 1);

  // Reset clear
  logic init_done_q;
  logic [WordWidth-1:0] init_word_q;

  // Shared write port of both copies
  logic ram_write;
  logic [WordWidth-1:0] ram_waddr;
  word_t ram_wdata;
  word_t ram_wmask;

  // Last cycle's write, for reads issued in the same cycle
  logic write_valid_q;
  granule_id_t write_granule_q;
  logic write_device_q;

  // Read ports
  granule_id_t pipe_granule_q;
  granule_id_t home_granule_q;
  word_t pipe_rdata;
  word_t home_rdata;

  function automatic logic [WordWidth-1:0] word_of(granule_id_t granule);
    return WordWidth'(granule >> BitWidth);
  endfunction

  function automatic logic [BitWidth-1:0] bit_of(granule_id_t granule);
    return granule[BitWidth-1:0];
  endfunction

  // Clear every word once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_word_q <= '0;
    end else if (!init_done_q) begin
      init_word_q <= init_word_q + 1'b1;
      if (init_word_q == LastWord) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // Merge the flip engine's single bit with the clear
  always_comb begin
    if (!init_done_q) begin
      ram_write = 1'b1;
      ram_waddr = init_word_q;
      ram_wdata = '0;
      ram_wmask = '1;
    end else begin
      ram_write = write_valid_i;
      ram_waddr = word_of(write_granule_i);
      ram_wdata = '0;
      ram_wmask = '0;
      ram_wdata[bit_of(write_granule_i)] = write_device_i;
      ram_wmask[bit_of(write_granule_i)] = 1'b1;
    end
  end

  au_ram_1r1w #(
      .Depth(Words),
      .Width(BiasWordBits)
  ) u_pipe_copy (
      .clk_i  (clk_i),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .read_i (pipe_read_i),
      .raddr_i(word_of(pipe_granule_i)),
      .rdata_o(pipe_rdata)
  );

  au_ram_1r1w #(
      .Depth(Words),
      .Width(BiasWordBits)
  ) u_home_copy (
      .clk_i  (clk_i),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .read_i (home_read_i),
      .raddr_i(word_of(home_granule_i)),
      .rdata_o(home_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q   <= 1'b0;
      write_granule_q <= '0;
      write_device_q  <= 1'b0;
      pipe_granule_q  <= '0;
      home_granule_q  <= '0;
    end else begin
      write_valid_q   <= write_valid_i && init_done_q;
      write_granule_q <= write_granule_i;
      write_device_q  <= write_device_i;
      if (pipe_read_i) begin
        pipe_granule_q <= pipe_granule_i;
      end
      if (home_read_i) begin
        home_granule_q <= home_granule_i;
      end
    end
  end

  // Forward a write made in the read's own cycle, because the RAM returns the
  // old word then
  always_comb begin
    pipe_device_o = pipe_rdata[bit_of(pipe_granule_q)];
    if (write_valid_q && (write_granule_q == pipe_granule_q)) begin
      pipe_device_o = write_device_q;
    end
    home_device_o = home_rdata[bit_of(home_granule_q)];
    if (write_valid_q && (write_granule_q == home_granule_q)) begin
      home_device_o = write_device_q;
    end
  end

  assign init_done_o = init_done_q;

  // Assertions
  `AU_ASSERT_INIT(
      table_shape,
      (Granules >= BiasWordBits) && ((Granules % BiasWordBits) == 0) && (Words <= Cfg.NumSets) && (Granules <= MaxGranules))
  `AU_ASSERT_KNOWN(known_done, init_done_q)
  `AU_ASSERT(write_after_clear, write_valid_i |-> init_done_q)
  `AU_ASSERT(pipe_granule_in_table, pipe_read_i |-> (32'(pipe_granule_i) < Granules))
  `AU_ASSERT(home_granule_in_table, home_read_i |-> (32'(home_granule_i) < Granules))
  `AU_ASSERT(write_granule_in_table, write_valid_i |-> (32'(write_granule_i) < Granules))

endmodule
