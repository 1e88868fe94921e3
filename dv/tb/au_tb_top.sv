// Top-level testbench harness

module au_tb_top
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_tb_axi_pkg::*;
  import au_tb_dm_pkg::*;
#(
    parameter au_cfg_t Cfg = au_tb_cfg_pkg::TbCfg
);

  localparam int unsigned Ports = Cfg.NumPorts;
  localparam int unsigned PortData = Cfg.PortDataWidth;
  localparam int unsigned DataBytes = PortData / 8;
  localparam int unsigned MemData = Cfg.MemDataWidth;
  localparam int unsigned ReqLanes = Cfg.D2hReqLanes;
  localparam int unsigned RspLanes = Cfg.H2dRspLanes;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned NumSets = Cfg.NumSets;
  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned NumBanks = Cfg.NumBanks;

`ifndef AU_TB_SELFTEST
  import "DPI-C" function void au_host_read_line(
    input longint unsigned line_addr,
    output bit [511:0] data
  );
  import "DPI-C" function int au_host_knob(
    input string  name,
    input longint value
  );
  import "DPI-C" function int au_host_outstanding();
  import "DPI-C" function int au_host_errors();
  import "DPI-C" function int au_host_final_check();
  import "DPI-C" function longint unsigned au_host_count(input string name);
  import "DPI-C" function longint au_host_line_count(
    input longint unsigned line_addr,
    input string name
  );
  import "DPI-C" function void au_host_inject_go_err(input longint unsigned line_addr);
  import "DPI-C" function void au_host_inject_go_mismatch(input longint unsigned line_addr,
                                                          input int data_lead);
  import "DPI-C" function void au_host_inject_poison(input longint unsigned line_addr);
  import "DPI-C" function void au_host_inject_pull_drop(input longint unsigned line_addr);
  import "DPI-C" function void au_host_write_line(
    input longint unsigned line_addr,
    input bit [511:0] data
  );
  import "DPI-C" function void au_host_inject_snoop(
    input longint unsigned line_addr,
    input int snoop_opcode
  );
  import "DPI-C" function void au_host_inject_delay(
    input longint unsigned line_addr,
    input int unsigned cycles
  );
  import "DPI-C" function void au_host_peer_snoop(
    input longint unsigned line_addr,
    input int snoop_opcode
  );
  import "DPI-C" function void au_host_peer_range(
    input longint unsigned base_line,
    input longint unsigned lines
  );
  import "DPI-C" function void au_host_peer_read(
    input longint unsigned line_addr,
    input int snoop_opcode
  );
  import "DPI-C" function void au_host_peer_write(input longint unsigned line_addr);
  import "DPI-C" function void au_host_peer_avoid(
    input longint unsigned line_addr,
    input int avoid
  );
  import "DPI-C" function void au_host_error(input string message);
  import "DPI-C" function int au_host_line_poisoned(input longint unsigned line_addr);
  import "DPI-C" function int au_host_line_busy(input longint unsigned line_addr);
  import "DPI-C" function int au_host_snoop_random(input int uqid);
  import "DPI-C" function int au_host_peer_log_pending(input longint unsigned line_addr);
  import "DPI-C" function int au_host_observe_pop(
    output longint unsigned line_addr,
    output bit [511:0] data,
    output int has_data,
    output int poison,
    output longint unsigned start,
    output longint unsigned finish
  );
`endif

  // Clock and core reset
  logic clk;
  logic rst_n;
  logic pclk;
  logic presetn;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end
  initial begin
    pclk = 1'b0;
    forever #3 pclk = ~pclk;
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Accelerator ports, drivers and monitors
  au_tb_axi_if port_bus[Ports] (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  virtual au_tb_axi_if port_vif[MaxPorts];
  au_tb_axi_master masters[MaxPorts];

  for (genvar p = 0; p < Ports; p++) begin : g_port
    initial port_vif[p] = port_bus[p];

    au_tb_axi_monitor #(
        .Port(p)
    ) u_monitor (
        .bus   (port_bus[p]),
        .clk_i (clk),
        .rst_ni(rst_n)
    );
  end

  always @(negedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (masters[p] != null) masters[p].step();
    end
  end

`ifdef AU_TB_SELFTEST
  // Behavioral memory behind every port, one shared store
  for (genvar p = 0; p < Ports; p++) begin : g_mem
    au_tb_axi_mem #(
        .DataBytes(DataBytes),
        .Store(0),
        .Seed(64'h51 + p)
    ) u_mem (
        .bus   (port_bus[p]),
        .clk_i (clk),
        .rst_ni(rst_n)
    );
  end

  // Host-path memory behind a behavioral device-memory home
  logic m2s_req_valid;
  m2s_req_t m2s_req;
  logic m2s_req_credit;
  logic m2s_rwd_valid;
  m2s_rwd_t m2s_rwd;
  logic m2s_rwd_credit;
  logic s2m_ndr_valid;
  s2m_ndr_t s2m_ndr;
  logic s2m_ndr_credit;
  logic s2m_drs_valid;
  s2m_drs_t s2m_drs;
  logic s2m_drs_credit;

  au_tb_axi_if host_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  au_tb_dm_standin #(
      .Cfg(Cfg)
  ) u_dm_standin (
      .clk_i(clk),
      .rst_ni(rst_n),
      .m2s_req_valid_i(m2s_req_valid),
      .m2s_req_i(m2s_req),
      .m2s_req_credit_o(m2s_req_credit),
      .m2s_rwd_valid_i(m2s_rwd_valid),
      .m2s_rwd_i(m2s_rwd),
      .m2s_rwd_credit_o(m2s_rwd_credit),
      .s2m_ndr_valid_o(s2m_ndr_valid),
      .s2m_ndr_o(s2m_ndr),
      .s2m_ndr_credit_i(s2m_ndr_credit),
      .s2m_drs_valid_o(s2m_drs_valid),
      .s2m_drs_o(s2m_drs),
      .s2m_drs_credit_i(s2m_drs_credit),
      .bus(host_bus)
  );

  au_tb_mem_slave #(
      .DataBytes(MemData / 8),
      .Master(1),
      .Seed(64'h72)
  ) u_host_mem (
      .bus   (host_bus),
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  function automatic bit [511:0] image_line(longint unsigned line_addr);
    bit [511:0] value;
    longint key = longint'(line_addr);
    if (au_dm_in_window(longint'(line_addr)) != 0) begin
      au_dm_image_line(longint'(line_addr), value);
      return value;
    end
    if (mem_store.exists(key)) return mem_store[key];
    au_ref_init_line(longint'(line_addr), value);
    return value;
  endfunction

  function automatic void host_knob(string name, longint value);
  endfunction

  function automatic longint unsigned host_count(string name);
    return 0;
  endfunction

  function automatic int host_busy();
    return au_dm_outstanding();
  endfunction

  function automatic int host_final();
    return au_dm_final_check();
  endfunction
`else
  // Device under test
  logic [Ports-1:0] s_awvalid;
  logic [Ports-1:0] s_awready;
  logic [Ports-1:0][7:0] s_awid;
  logic [Ports-1:0][63:0] s_awaddr;
  logic [Ports-1:0][7:0] s_awlen;
  logic [Ports-1:0][2:0] s_awsize;
  logic [Ports-1:0][1:0] s_awburst;
  logic [Ports-1:0] s_awlock;
  logic [Ports-1:0][3:0] s_awcache;
  logic [Ports-1:0][2:0] s_awprot;
  logic [Ports-1:0] s_wvalid;
  logic [Ports-1:0] s_wready;
  logic [Ports-1:0][PortData-1:0] s_wdata;
  logic [Ports-1:0][PortData/8-1:0] s_wstrb;
  logic [Ports-1:0] s_wlast;
  logic [Ports-1:0] s_bvalid;
  logic [Ports-1:0] s_bready;
  logic [Ports-1:0][7:0] s_bid;
  logic [Ports-1:0][1:0] s_bresp;
  logic [Ports-1:0] s_arvalid;
  logic [Ports-1:0] s_arready;
  logic [Ports-1:0][7:0] s_arid;
  logic [Ports-1:0][63:0] s_araddr;
  logic [Ports-1:0][7:0] s_arlen;
  logic [Ports-1:0][2:0] s_arsize;
  logic [Ports-1:0][1:0] s_arburst;
  logic [Ports-1:0] s_arlock;
  logic [Ports-1:0][3:0] s_arcache;
  logic [Ports-1:0][2:0] s_arprot;
  logic [Ports-1:0] s_rvalid;
  logic [Ports-1:0] s_rready;
  logic [Ports-1:0][7:0] s_rid;
  logic [Ports-1:0][PortData-1:0] s_rdata;
  logic [Ports-1:0][1:0] s_rresp;
  logic [Ports-1:0] s_rlast;

  for (genvar p = 0; p < Ports; p++) begin : g_wire
    assign s_awvalid[p] = port_bus[p].awvalid;
    assign port_bus[p].awready = s_awready[p];
    assign s_awid[p] = port_bus[p].awid;
    assign s_awaddr[p] = port_bus[p].awaddr;
    assign s_awlen[p] = port_bus[p].awlen;
    assign s_awsize[p] = port_bus[p].awsize;
    assign s_awburst[p] = port_bus[p].awburst;
    assign s_awlock[p] = port_bus[p].awlock;
    assign s_awcache[p] = port_bus[p].awcache;
    assign s_awprot[p] = port_bus[p].awprot;
    assign s_wvalid[p] = port_bus[p].wvalid;
    assign port_bus[p].wready = s_wready[p];
    assign s_wdata[p] = port_bus[p].wdata[PortData-1:0];
    assign s_wstrb[p] = port_bus[p].wstrb[PortData/8-1:0];
    assign s_wlast[p] = port_bus[p].wlast;
    assign port_bus[p].bvalid = s_bvalid[p];
    assign s_bready[p] = port_bus[p].bready;
    assign port_bus[p].bid = s_bid[p];
    assign port_bus[p].bresp = s_bresp[p];
    assign s_arvalid[p] = port_bus[p].arvalid;
    assign port_bus[p].arready = s_arready[p];
    assign s_arid[p] = port_bus[p].arid;
    assign s_araddr[p] = port_bus[p].araddr;
    assign s_arlen[p] = port_bus[p].arlen;
    assign s_arsize[p] = port_bus[p].arsize;
    assign s_arburst[p] = port_bus[p].arburst;
    assign s_arlock[p] = port_bus[p].arlock;
    assign s_arcache[p] = port_bus[p].arcache;
    assign s_arprot[p] = port_bus[p].arprot;
    assign port_bus[p].rvalid = s_rvalid[p];
    assign s_rready[p] = port_bus[p].rready;
    assign port_bus[p].rid = s_rid[p];
    assign port_bus[p].rdata = 512'(s_rdata[p]);
    assign port_bus[p].rresp = s_rresp[p];
    assign port_bus[p].rlast = s_rlast[p];
    assign port_bus[p].ruser = 1'b0;
  end

  // Protocol channels
  logic [ReqLanes-1:0] d2h_req_valid;
  d2h_req_t [ReqLanes-1:0] d2h_req;
  logic [ReqLanes-1:0] d2h_req_credit;
  logic d2h_rsp_valid;
  d2h_rsp_t d2h_rsp;
  logic d2h_rsp_credit;
  logic d2h_data_valid;
  d2h_data_t d2h_data;
  logic d2h_data_credit;
  logic h2d_req_valid;
  h2d_req_t h2d_req;
  logic h2d_req_credit;
  logic [RspLanes-1:0] h2d_rsp_valid;
  h2d_rsp_t [RspLanes-1:0] h2d_rsp;
  logic [RspLanes-1:0] h2d_rsp_credit;
  logic h2d_data_valid;
  h2d_data_t h2d_data;
  logic h2d_data_credit;
  logic m2s_req_valid;
  m2s_req_t m2s_req;
  logic m2s_req_credit;
  logic m2s_rwd_valid;
  m2s_rwd_t m2s_rwd;
  logic m2s_rwd_credit;
  logic s2m_ndr_valid;
  s2m_ndr_t s2m_ndr;
  logic s2m_ndr_credit;
  logic s2m_drs_valid;
  s2m_drs_t s2m_drs;
  logic s2m_drs_credit;

  // Memory masters
  au_tb_axi_if cache_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  au_tb_axi_if host_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Configuration port, driven by the register tests
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  au_dcoh #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axi_awvalid_i(s_awvalid),
      .s_axi_awready_o(s_awready),
      .s_axi_awid_i(s_awid),
      .s_axi_awaddr_i(s_awaddr),
      .s_axi_awlen_i(s_awlen),
      .s_axi_awsize_i(s_awsize),
      .s_axi_awburst_i(s_awburst),
      .s_axi_awlock_i(s_awlock),
      .s_axi_awcache_i(s_awcache),
      .s_axi_awprot_i(s_awprot),
      .s_axi_wvalid_i(s_wvalid),
      .s_axi_wready_o(s_wready),
      .s_axi_wdata_i(s_wdata),
      .s_axi_wstrb_i(s_wstrb),
      .s_axi_wlast_i(s_wlast),
      .s_axi_bvalid_o(s_bvalid),
      .s_axi_bready_i(s_bready),
      .s_axi_bid_o(s_bid),
      .s_axi_bresp_o(s_bresp),
      .s_axi_arvalid_i(s_arvalid),
      .s_axi_arready_o(s_arready),
      .s_axi_arid_i(s_arid),
      .s_axi_araddr_i(s_araddr),
      .s_axi_arlen_i(s_arlen),
      .s_axi_arsize_i(s_arsize),
      .s_axi_arburst_i(s_arburst),
      .s_axi_arlock_i(s_arlock),
      .s_axi_arcache_i(s_arcache),
      .s_axi_arprot_i(s_arprot),
      .s_axi_rvalid_o(s_rvalid),
      .s_axi_rready_i(s_rready),
      .s_axi_rid_o(s_rid),
      .s_axi_rdata_o(s_rdata),
      .s_axi_rresp_o(s_rresp),
      .s_axi_rlast_o(s_rlast),
      .d2h_req_valid_o(d2h_req_valid),
      .d2h_req_o(d2h_req),
      .d2h_req_credit_i(d2h_req_credit),
      .d2h_rsp_valid_o(d2h_rsp_valid),
      .d2h_rsp_o(d2h_rsp),
      .d2h_rsp_credit_i(d2h_rsp_credit),
      .d2h_data_valid_o(d2h_data_valid),
      .d2h_data_o(d2h_data),
      .d2h_data_credit_i(d2h_data_credit),
      .h2d_req_valid_i(h2d_req_valid),
      .h2d_req_i(h2d_req),
      .h2d_req_credit_o(h2d_req_credit),
      .h2d_rsp_valid_i(h2d_rsp_valid),
      .h2d_rsp_i(h2d_rsp),
      .h2d_rsp_credit_o(h2d_rsp_credit),
      .h2d_data_valid_i(h2d_data_valid),
      .h2d_data_i(h2d_data),
      .h2d_data_credit_o(h2d_data_credit),
      .m2s_req_valid_i(m2s_req_valid),
      .m2s_req_i(m2s_req),
      .m2s_req_credit_o(m2s_req_credit),
      .m2s_rwd_valid_i(m2s_rwd_valid),
      .m2s_rwd_i(m2s_rwd),
      .m2s_rwd_credit_o(m2s_rwd_credit),
      .s2m_ndr_valid_o(s2m_ndr_valid),
      .s2m_ndr_o(s2m_ndr),
      .s2m_ndr_credit_i(s2m_ndr_credit),
      .s2m_drs_valid_o(s2m_drs_valid),
      .s2m_drs_o(s2m_drs),
      .s2m_drs_credit_i(s2m_drs_credit),
      .m_cache_awvalid_o(cache_bus.awvalid),
      .m_cache_awready_i(cache_bus.awready),
      .m_cache_awid_o(cache_bus.awid),
      .m_cache_awaddr_o(cache_bus.awaddr),
      .m_cache_awlen_o(cache_bus.awlen),
      .m_cache_awsize_o(cache_bus.awsize),
      .m_cache_awburst_o(cache_bus.awburst),
      .m_cache_awuser_o(cache_bus.awuser),
      .m_cache_wvalid_o(cache_bus.wvalid),
      .m_cache_wready_i(cache_bus.wready),
      .m_cache_wdata_o(cache_bus.wdata[MemData-1:0]),
      .m_cache_wstrb_o(cache_bus.wstrb[MemData/8-1:0]),
      .m_cache_wlast_o(cache_bus.wlast),
      .m_cache_wuser_o(cache_bus.wuser),
      .m_cache_bvalid_i(cache_bus.bvalid),
      .m_cache_bready_o(cache_bus.bready),
      .m_cache_bid_i(cache_bus.bid),
      .m_cache_bresp_i(cache_bus.bresp),
      .m_cache_arvalid_o(cache_bus.arvalid),
      .m_cache_arready_i(cache_bus.arready),
      .m_cache_arid_o(cache_bus.arid),
      .m_cache_araddr_o(cache_bus.araddr),
      .m_cache_arlen_o(cache_bus.arlen),
      .m_cache_arsize_o(cache_bus.arsize),
      .m_cache_arburst_o(cache_bus.arburst),
      .m_cache_rvalid_i(cache_bus.rvalid),
      .m_cache_rready_o(cache_bus.rready),
      .m_cache_rid_i(cache_bus.rid),
      .m_cache_rdata_i(cache_bus.rdata[MemData-1:0]),
      .m_cache_rresp_i(cache_bus.rresp),
      .m_cache_rlast_i(cache_bus.rlast),
      .m_cache_ruser_i(cache_bus.ruser),
      .m_host_awvalid_o(host_bus.awvalid),
      .m_host_awready_i(host_bus.awready),
      .m_host_awid_o(host_bus.awid),
      .m_host_awaddr_o(host_bus.awaddr),
      .m_host_awlen_o(host_bus.awlen),
      .m_host_awsize_o(host_bus.awsize),
      .m_host_awburst_o(host_bus.awburst),
      .m_host_awuser_o(host_bus.awuser),
      .m_host_wvalid_o(host_bus.wvalid),
      .m_host_wready_i(host_bus.wready),
      .m_host_wdata_o(host_bus.wdata[MemData-1:0]),
      .m_host_wstrb_o(host_bus.wstrb[MemData/8-1:0]),
      .m_host_wlast_o(host_bus.wlast),
      .m_host_wuser_o(host_bus.wuser),
      .m_host_bvalid_i(host_bus.bvalid),
      .m_host_bready_o(host_bus.bready),
      .m_host_bid_i(host_bus.bid),
      .m_host_bresp_i(host_bus.bresp),
      .m_host_arvalid_o(host_bus.arvalid),
      .m_host_arready_i(host_bus.arready),
      .m_host_arid_o(host_bus.arid),
      .m_host_araddr_o(host_bus.araddr),
      .m_host_arlen_o(host_bus.arlen),
      .m_host_arsize_o(host_bus.arsize),
      .m_host_arburst_o(host_bus.arburst),
      .m_host_rvalid_i(host_bus.rvalid),
      .m_host_rready_o(host_bus.rready),
      .m_host_rid_i(host_bus.rid),
      .m_host_rdata_i(host_bus.rdata[MemData-1:0]),
      .m_host_rresp_i(host_bus.rresp),
      .m_host_rlast_i(host_bus.rlast),
      .m_host_ruser_i(host_bus.ruser),
      .pclk_i(pclk),
      .presetn_i(presetn),
      .psel_i(apb_psel),
      .penable_i(apb_penable),
      .pwrite_i(apb_pwrite),
      .paddr_i(apb_paddr),
      .pwdata_i(apb_pwdata),
      .pstrb_i(apb_pstrb),
      .pprot_i(3'h0),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  // Device memory behind both memory masters, one image
  au_tb_mem_slave #(
      .DataBytes(MemData / 8),
      .Master(0),
      .Seed(64'h71)
  ) u_cache_mem (
      .bus   (cache_bus),
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  au_tb_mem_slave #(
      .DataBytes(MemData / 8),
      .Master(1),
      .Seed(64'h72)
  ) u_host_mem (
      .bus   (host_bus),
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Controller and host model
  au_tb_cxl #(
      .Cfg(Cfg)
  ) u_cxl (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d2h_req_valid_i(d2h_req_valid),
      .d2h_req_i(d2h_req),
      .d2h_req_credit_o(d2h_req_credit),
      .d2h_rsp_valid_i(d2h_rsp_valid),
      .d2h_rsp_i(d2h_rsp),
      .d2h_rsp_credit_o(d2h_rsp_credit),
      .d2h_data_valid_i(d2h_data_valid),
      .d2h_data_i(d2h_data),
      .d2h_data_credit_o(d2h_data_credit),
      .h2d_req_valid_o(h2d_req_valid),
      .h2d_req_o(h2d_req),
      .h2d_req_credit_i(h2d_req_credit),
      .h2d_rsp_valid_o(h2d_rsp_valid),
      .h2d_rsp_o(h2d_rsp),
      .h2d_rsp_credit_i(h2d_rsp_credit),
      .h2d_data_valid_o(h2d_data_valid),
      .h2d_data_o(h2d_data),
      .h2d_data_credit_i(h2d_data_credit),
      .m2s_req_valid_o(),
      .m2s_req_o(),
      .m2s_req_credit_i(1'b0),
      .m2s_rwd_valid_o(),
      .m2s_rwd_o(),
      .m2s_rwd_credit_i(1'b0),
      .s2m_ndr_valid_i(1'b0),
      .s2m_ndr_i('0),
      .s2m_ndr_credit_o(),
      .s2m_drs_valid_i(1'b0),
      .s2m_drs_i('0),
      .s2m_drs_credit_o()
  );

  import "DPI-C" function int au_host_peer_log_pop(
    output longint unsigned line_addr,
    output bit [511:0] data,
    output longint unsigned cycle
  );

  // Tell the reference model what the second agent saw and wrote, in host order
  typedef struct {
    longint unsigned line;
    longint unsigned cycle;
    bit [511:0] data;
    int has_data;
    int poison;
  } peer_event_t;

  bit [511:0] peer_last_write[longint unsigned];
  longint unsigned peer_write_cycle[longint unsigned];
  peer_event_t peer_seen[$];
  peer_event_t peer_written[$];

  always @(posedge clk) begin
    peer_event_t event_entry;
    longint unsigned peer_start;
    while (au_host_observe_pop(
        event_entry.line,
        event_entry.data,
        event_entry.has_data,
        event_entry.poison,
        peer_start,
        event_entry.cycle
    ) != 0) begin
      peer_seen.push_back(event_entry);
    end
    while (au_host_peer_log_pop(
        event_entry.line, event_entry.data, event_entry.cycle
    ) != 0) begin
      peer_written.push_back(event_entry);
    end

    // A transaction logs what it saw before what it wrote, in the same host cycle
    while (peer_seen.size() != 0 || peer_written.size() != 0) begin
      if (peer_written.size() != 0 &&
          (peer_seen.size() == 0 || peer_written[0].cycle < peer_seen[0].cycle)) begin
        event_entry = peer_written.pop_front();
        au_ref_peer_write(longint'(event_entry.line), event_entry.data, longint'(cycle_count));
        peer_last_write[event_entry.line] = event_entry.data;
        peer_write_cycle[event_entry.line] = cycle_count;
      end else begin
        event_entry = peer_seen.pop_front();
        void'(au_ref_peer_observe(longint'(event_entry.line), event_entry.data,
                                  event_entry.has_data, event_entry.poison,
                                  longint'(cycle_count)));
      end
    end
  end

  function automatic bit peer_wrote_since(longint unsigned line, longint unsigned since);
    return peer_write_cycle.exists(line) && peer_write_cycle[line] >= since;
  endfunction

  // Lines under a maintenance command or a flip, set by the tests while one runs. The steps
  // are not seen at the ports, so the whole range counts as walked until the end is reported.
  bit walk_active;
  longint unsigned walk_first;
  longint unsigned walk_last;

  function automatic bit walk_on_line(longint unsigned line);
    return walk_active && line >= walk_first && line <= walk_last;
  endfunction

  function automatic bit home_on_line(longint unsigned line);
    return au_dm_line_busy(longint'(line)) != 0;
  endfunction

  function automatic void walk_start(longint unsigned first, longint unsigned lines);
    walk_active = 1'b1;
    walk_first = first;
    walk_last = first + lines - 1;
  endfunction

  // Snoop monitor
  localparam int unsigned UqidCount = 1 << UqidWidth;
  localparam int unsigned CqidCount = 1 << CqidWidth;

  typedef struct {
    bit open;
    longint unsigned line;
    longint unsigned sent;
    bit conflict;
    bit random;
  } snoop_track_t;

  snoop_track_t snoop_track[UqidCount];
  int unsigned snoop_on_line[longint unsigned];
  longint unsigned snoop_data_line[int unsigned];
  int snoop_last_rsp[longint unsigned];
  bit [511:0] snoop_fwd_data[longint unsigned];
  bit snoop_fwd_poison[longint unsigned];
  longint unsigned snoop_measured;
  longint unsigned snoop_own_measured;
  longint unsigned snoop_latency_sum;
  longint unsigned snoop_conflicts;
  int unsigned snoop_worst;
  int unsigned snoop_last_latency;
  longint unsigned snoops_between_go_and_data;
  longint unsigned release_cycle;
  longint unsigned first_snoop_credit;
  longint unsigned first_snoop_sent;
  longint unsigned request_line[CqidCount];
  bit request_go[CqidCount];
  bit request_data[CqidCount];
  int unsigned request_on_line[longint unsigned];

  function automatic void clear_snoop_stats();
    snoop_measured = 0;
    snoop_own_measured = 0;
    snoop_latency_sum = 0;
    snoop_conflicts = 0;
    snoop_worst = 0;
    snoops_between_go_and_data = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UqidCount; u++) snoop_track[u].open = 1'b0;
      snoop_on_line.delete();
      snoop_data_line.delete();
      request_on_line.delete();
      release_cycle = cycle_count + 1;
      first_snoop_credit = 0;
      first_snoop_sent = 0;
    end else begin
      // Requests and their fill progress
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid[lane]) begin
          automatic longint unsigned line = longint'(d2h_req[lane].addr);
          automatic int unsigned cqid = int'(d2h_req[lane].cqid);
          // An eviction entry of the line meets the open snoop; a read request is either for an
          // operation that was already busy on the line when the snoop came, or for one behind it
          if (snoop_on_line.exists(line) &&
              d2h_req[lane].opcode inside {D2hDirtyEvict, D2hCleanEvict, D2hCleanEvictNoData}) begin
            snoop_track[snoop_on_line[line]].conflict = 1'b1;
          end
          if (d2h_req[lane].opcode inside {D2hRdCurr, D2hRdShared, D2hRdOwn}) begin
            request_line[cqid] = line;
            request_go[cqid] = 1'b0;
            request_data[cqid] = 1'b0;
            request_on_line[line] = cqid;
          end
        end
      end
      for (int lane = 0; lane < RspLanes; lane++) begin
        if (h2d_rsp_valid[lane]) request_go[int'(h2d_rsp[lane].cqid)] = 1'b1;
      end
      if (h2d_data_valid) request_data[int'(h2d_data.cqid)] = 1'b1;

      // First snoop credit and first snoop after reset
      if (h2d_req_credit && first_snoop_credit == 0) first_snoop_credit = cycle_count;

      // An accelerator operation taken in the snoop's own cycle may be ahead of it
      foreach (snoop_on_line[line]) begin
        automatic int unsigned uqid = snoop_on_line[line];
        if (snoop_track[uqid].sent == cycle_count - 1 && au_ref_line_busy(line) != 0) begin
          snoop_track[uqid].conflict = 1'b1;
        end
      end

      // Snoops sent, in conflict when the line has an operation of the block in flight
      if (h2d_req_valid) begin
        automatic longint unsigned line = longint'(h2d_req.addr);
        automatic int unsigned uqid = int'(h2d_req.uqid);
        automatic bit earlier_snoop = snoop_on_line.exists(line);
        if (first_snoop_sent == 0) first_snoop_sent = cycle_count;
        if (earlier_snoop) au_host_error("second snoop outstanding on one line");
        snoop_track[uqid].open = 1'b1;
        snoop_track[uqid].line = line;
        snoop_track[uqid].sent = cycle_count;
        snoop_track[uqid].random = au_host_snoop_random(int'(uqid)) != 0;
        snoop_track[uqid].conflict = earlier_snoop || au_host_line_busy(line) != 0 ||
            au_ref_line_busy(line) != 0 || walk_on_line(line) || home_on_line(line);
        snoop_on_line[line] = uqid;
        snoop_data_line[uqid] = line;
        if (request_on_line.exists(line) && request_go[request_on_line[line]] &&
            !request_data[request_on_line[line]] &&
            request_line[request_on_line[line]] == line) begin
          snoops_between_go_and_data++;
        end
        au_ref_snoop_open(longint'(line), longint'(cycle_count));
      end

      // Snoop data and responses
      if (d2h_data_valid && snoop_data_line.exists(int'(d2h_data.uqid))) begin
        automatic longint unsigned line = snoop_data_line[int'(d2h_data.uqid)];
        // Keep the answers of the tests' own snoops, which random ones of the second agent would
        // otherwise overwrite
        if (!snoop_track[int'(d2h_data.uqid)].random) begin
          snoop_fwd_data[line] = d2h_data.data;
          snoop_fwd_poison[line] = d2h_data.poison;
        end
        snoop_data_line.delete(int'(d2h_data.uqid));
      end
      if (d2h_rsp_valid && snoop_track[int'(d2h_rsp.uqid)].open) begin
        automatic int unsigned uqid = int'(d2h_rsp.uqid);
        automatic longint unsigned line = snoop_track[uqid].line;
        automatic int unsigned latency = int'(cycle_count - snoop_track[uqid].sent);
        if (!snoop_track[uqid].random) snoop_last_rsp[line] = int'(d2h_rsp.opcode);
        snoop_last_latency = latency;
        if (snoop_track[uqid].conflict) begin
          snoop_conflicts++;
        end else begin
          snoop_measured++;
          if (!snoop_track[uqid].random) snoop_own_measured++;
          snoop_latency_sum += latency;
          if (latency > snoop_worst) snoop_worst = latency;
        end
        snoop_track[uqid].open = 1'b0;
        snoop_on_line.delete(line);
        if (!(d2h_rsp.opcode inside {RspSFwdM, RspIFwdM, RspVFwdV})) snoop_data_line.delete(uqid);
      end
    end
  end

  function automatic bit [511:0] image_line(longint unsigned line_addr);
    bit [511:0] value;
    if (au_dm_in_window(longint'(line_addr)) != 0) au_dm_image_line(longint'(line_addr), value);
    else au_host_read_line(line_addr, value);
    return value;
  endfunction

  function automatic void host_knob(string name, longint value);
    void'(au_host_knob(name, value));
  endfunction

  function automatic longint unsigned host_count(string name);
    return au_host_count(name);
  endfunction

  function automatic int host_busy();
    return au_host_outstanding();
  endfunction

  function automatic int host_final();
    return au_host_final_check() + au_dm_final_check();
  endfunction
`endif

  // CXL.mem channels of the host
  au_tb_m2s #(
      .Cfg(Cfg)
  ) u_m2s (
      .clk_i(clk),
      .rst_ni(rst_n),
      .m2s_req_valid_o(m2s_req_valid),
      .m2s_req_o(m2s_req),
      .m2s_req_credit_i(m2s_req_credit),
      .m2s_rwd_valid_o(m2s_rwd_valid),
      .m2s_rwd_o(m2s_rwd),
      .m2s_rwd_credit_i(m2s_rwd_credit),
      .s2m_ndr_valid_i(s2m_ndr_valid),
      .s2m_ndr_i(s2m_ndr),
      .s2m_ndr_credit_o(s2m_ndr_credit),
      .s2m_drs_valid_i(s2m_drs_valid),
      .s2m_drs_i(s2m_drs),
      .s2m_drs_credit_o(s2m_drs_credit),
      .s2m_bisnp_valid_i(1'b0),
      .s2m_bisnp_i('0),
      .s2m_bisnp_credit_o(),
      .m2s_birsp_valid_o(),
      .m2s_birsp_o(),
      .m2s_birsp_credit_i(1'b0)
  );

  // Test sequences
  localparam bit LargeBuild = Cfg == AuCfgLarge;
  localparam bit SmallBuild = Cfg == AuCfgSmall;

  `include "au_tb_tests.svh"
  `include "au_tb_dm_tests.svh"
  `include "au_tb_pipe_tests.svh"
  `include "au_tb_live_tests.svh"
`ifndef AU_TB_SELFTEST
  `include "au_tb_cov_tests.svh"
  `include "au_tb_cover_tests.svh"
`endif
  `include "au_tb_corner_tests.svh"
  `include "au_tb_dm_corner_tests.svh"
  `include "au_tb_load_tests.svh"
  `include "au_tb_flip_tests.svh"
  `include "au_tb_flip_hang_tests.svh"
  `include "au_tb_dm_host_tests.svh"
  `include "au_tb_walk_tests.svh"
  `include "au_tb_maint_wait_tests.svh"

endmodule
