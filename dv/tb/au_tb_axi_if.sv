// Accelerator-side AXI4 bundle

interface au_tb_axi_if (
    input logic clk_i,
    input logic rst_ni
);

  // Widest build; narrower ports use the low lanes
  localparam int unsigned DataBits = 512;
  localparam int unsigned StrbBits = DataBits / 8;

  logic                awvalid;
  logic                awready;
  logic [         7:0] awid;
  logic [        63:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                awuser;

  logic                wvalid;
  logic                wready;
  logic [DataBits-1:0] wdata;
  logic [StrbBits-1:0] wstrb;
  logic                wlast;
  logic                wuser;

  logic                bvalid;
  logic                bready;
  logic [         7:0] bid;
  logic [         1:0] bresp;

  logic                arvalid;
  logic                arready;
  logic [         7:0] arid;
  logic [        63:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;

  logic                rvalid;
  logic                rready;
  logic [         7:0] rid;
  logic [DataBits-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                ruser;

  // Handshakes of the last edge, read by the drivers between edges
  logic                aw_fire;
  logic                w_fire;
  logic                b_fire;
  logic                ar_fire;
  logic                r_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_fire <= 1'b0;
      w_fire  <= 1'b0;
      b_fire  <= 1'b0;
      ar_fire <= 1'b0;
      r_fire  <= 1'b0;
    end else begin
      aw_fire <= awvalid && awready;
      w_fire  <= wvalid && wready;
      b_fire  <= bvalid && bready;
      ar_fire <= arvalid && arready;
      r_fire  <= rvalid && rready;
    end
  end

endinterface
