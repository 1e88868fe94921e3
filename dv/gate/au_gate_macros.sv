// ASAP7 RAM macro models for gate-level simulation

// One-port macro. Every enabled access returns the word's old contents,
// writes included, which the one-port wrapper does not rely on.
module au_gate_ram_1rw #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddressWidth = $clog2(Words)
) (
    input  logic                    clk,
    input  logic                    ce_in,
    input  logic                    we_in,
    input  logic [AddressWidth-1:0] addr_in,
    input  logic [        Bits-1:0] wd_in,
    output logic [        Bits-1:0] rd_out
);

  logic [Bits-1:0] memory_q[Words];

  // Access on the rising edge
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= memory_q[addr_in];
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end
    end
  end

endmodule

// One-read one-write macro with a bit write mask. A read of the word written
// on the same edge returns the old contents.
module au_gate_regfile #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddressWidth = $clog2(Words)
) (
    input  logic                    rclk,
    input  logic                    ren_in,
    input  logic [AddressWidth-1:0] raddr_in,
    output logic [        Bits-1:0] rdata_out,
    input  logic                    wclk,
    input  logic                    wen_in,
    input  logic [AddressWidth-1:0] waddr_in,
    input  logic [        Bits-1:0] wdata_in,
    input  logic [        Bits-1:0] wmask_in
);

  logic [Bits-1:0] memory_q[Words];

  // Read and hold until the next read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end
  end

  // Write the enabled bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule

module fakeram7_128x64 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(128),
      .Bits (64)
  ) u_model (.*);

endmodule

module fakeram7_2048x39 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(2048),
      .Bits (39)
  ) u_model (.*);

endmodule

module fakeram7_256x256 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(256),
      .Bits (256)
  ) u_model (.*);

endmodule

module fakeram7_256x32 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(256),
      .Bits (32)
  ) u_model (.*);

endmodule

module fakeram7_256x34 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(256),
      .Bits (34)
  ) u_model (.*);

endmodule

module fakeram7_64x21 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(64),
      .Bits (21)
  ) u_model (.*);

endmodule

module fakeram7_64x25 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(64),
      .Bits (25)
  ) u_model (.*);

endmodule

module fakeram7_64x256 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(64),
      .Bits (256)
  ) u_model (.*);

endmodule

module fakeram7_64x28 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(64),
      .Bits (28)
  ) u_model (.*);

endmodule

module fakeram_256x128 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(256),
      .Bits (128)
  ) u_model (.*);

endmodule

module fakeram_256x64 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(256),
      .Bits (64)
  ) u_model (.*);

endmodule

module fakeram_32x46 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(32),
      .Bits (46)
  ) u_model (.*);

endmodule

module fakeram_512x8 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 8:0] addr_in,
    input  logic [ 7:0] wd_in,
    output logic [ 7:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(512),
      .Bits (8)
  ) u_model (.*);

endmodule

module fakeram_64x20 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 5:0] addr_in,
    input  logic [19:0] wd_in,
    output logic [19:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(64),
      .Bits (20)
  ) u_model (.*);

endmodule

module fakeram_64x22 (
    input  logic           clk,
    input  logic           ce_in,
    input  logic           we_in,
    input  logic [ 5:0] addr_in,
    input  logic [21:0] wd_in,
    output logic [21:0] rd_out
);

  au_gate_ram_1rw #(
      .Words(64),
      .Bits (22)
  ) u_model (.*);

endmodule

module fakeregfile_128x64 (
    input  logic           rclk,
    input  logic           ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic           wclk,
    input  logic           wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  au_gate_regfile #(
      .Words(128),
      .Bits (64)
  ) u_model (.*);

endmodule

module fakeregfile_32x46 (
    input  logic           rclk,
    input  logic           ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic           wclk,
    input  logic           wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  au_gate_regfile #(
      .Words(32),
      .Bits (46)
  ) u_model (.*);

endmodule

module fakeregfile_64x64 (
    input  logic           rclk,
    input  logic           ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic           wclk,
    input  logic           wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  au_gate_regfile #(
      .Words(64),
      .Bits (64)
  ) u_model (.*);

endmodule
