// Cache-path and host-path memory masters

`include "au_assert.svh"

module au_mem_port
  import au_pkg::*;
  import au_mem_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned CacheClients = MemCacheClients,
    parameter int unsigned HostClients = MemHostClients,
    parameter int unsigned CacheReadSlots = Cfg.MemCacheReadSlots,
    parameter int unsigned HostReadSlots = Cfg.MemHostReadSlots,
    localparam int unsigned MemData = Cfg.MemDataWidth,
    localparam int unsigned MemStrb = Cfg.MemDataWidth / 8
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t cfg_i,

    // Cache-path clients
    input  logic        [CacheClients-1:0] cache_req_valid_i,
    output logic        [CacheClients-1:0] cache_req_ready_o,
    input  mem_req_t    [CacheClients-1:0] cache_req_i,
    output logic        [CacheClients-1:0] cache_rd_rsp_valid_o,
    input  logic        [CacheClients-1:0] cache_rd_rsp_ready_i,
    output mem_rd_rsp_t                    cache_rd_rsp_o,
    output logic        [CacheClients-1:0] cache_wr_rsp_valid_o,
    input  logic        [CacheClients-1:0] cache_wr_rsp_ready_i,
    output mem_wr_rsp_t                    cache_wr_rsp_o,

    // Host-path clients
    input  logic        [HostClients-1:0] host_req_valid_i,
    output logic        [HostClients-1:0] host_req_ready_o,
    input  mem_req_t    [HostClients-1:0] host_req_i,
    output logic        [HostClients-1:0] host_rd_rsp_valid_o,
    input  logic        [HostClients-1:0] host_rd_rsp_ready_i,
    output mem_rd_rsp_t                   host_rd_rsp_o,
    output logic        [HostClients-1:0] host_wr_rsp_valid_o,
    input  logic        [HostClients-1:0] host_wr_rsp_ready_i,
    output mem_wr_rsp_t                   host_wr_rsp_o,

    // Cache-path master
    output logic                    m_cache_awvalid_o,
    input  logic                    m_cache_awready_i,
    output logic [  MemIdWidth-1:0] m_cache_awid_o,
    output logic [AxiAddrWidth-1:0] m_cache_awaddr_o,
    output logic [             7:0] m_cache_awlen_o,
    output logic [             2:0] m_cache_awsize_o,
    output logic [             1:0] m_cache_awburst_o,
    output logic                    m_cache_awuser_o,
    output logic                    m_cache_wvalid_o,
    input  logic                    m_cache_wready_i,
    output logic [     MemData-1:0] m_cache_wdata_o,
    output logic [     MemStrb-1:0] m_cache_wstrb_o,
    output logic                    m_cache_wlast_o,
    output logic                    m_cache_wuser_o,
    input  logic                    m_cache_bvalid_i,
    output logic                    m_cache_bready_o,
    input  logic [  MemIdWidth-1:0] m_cache_bid_i,
    input  logic [             1:0] m_cache_bresp_i,
    output logic                    m_cache_arvalid_o,
    input  logic                    m_cache_arready_i,
    output logic [  MemIdWidth-1:0] m_cache_arid_o,
    output logic [AxiAddrWidth-1:0] m_cache_araddr_o,
    output logic [             7:0] m_cache_arlen_o,
    output logic [             2:0] m_cache_arsize_o,
    output logic [             1:0] m_cache_arburst_o,
    input  logic                    m_cache_rvalid_i,
    output logic                    m_cache_rready_o,
    input  logic [  MemIdWidth-1:0] m_cache_rid_i,
    input  logic [     MemData-1:0] m_cache_rdata_i,
    input  logic [             1:0] m_cache_rresp_i,
    input  logic                    m_cache_rlast_i,
    input  logic                    m_cache_ruser_i,

    // Host-path master
    output logic                    m_host_awvalid_o,
    input  logic                    m_host_awready_i,
    output logic [  MemIdWidth-1:0] m_host_awid_o,
    output logic [AxiAddrWidth-1:0] m_host_awaddr_o,
    output logic [             7:0] m_host_awlen_o,
    output logic [             2:0] m_host_awsize_o,
    output logic [             1:0] m_host_awburst_o,
    output logic                    m_host_awuser_o,
    output logic                    m_host_wvalid_o,
    input  logic                    m_host_wready_i,
    output logic [     MemData-1:0] m_host_wdata_o,
    output logic [     MemStrb-1:0] m_host_wstrb_o,
    output logic                    m_host_wlast_o,
    output logic                    m_host_wuser_o,
    input  logic                    m_host_bvalid_i,
    output logic                    m_host_bready_o,
    input  logic [  MemIdWidth-1:0] m_host_bid_i,
    input  logic [             1:0] m_host_bresp_i,
    output logic                    m_host_arvalid_o,
    input  logic                    m_host_arready_i,
    output logic [  MemIdWidth-1:0] m_host_arid_o,
    output logic [AxiAddrWidth-1:0] m_host_araddr_o,
    output logic [             7:0] m_host_arlen_o,
    output logic [             2:0] m_host_arsize_o,
    output logic [             1:0] m_host_arburst_o,
    input  logic                    m_host_rvalid_i,
    output logic                    m_host_rready_o,
    input  logic [  MemIdWidth-1:0] m_host_rid_i,
    input  logic [     MemData-1:0] m_host_rdata_i,
    input  logic [             1:0] m_host_rresp_i,
    input  logic                    m_host_rlast_i,
    input  logic                    m_host_ruser_i,

    // Write errors, one event source per master
    output logic       cache_err_valid_o,
    output err_event_t cache_err_o,
    output logic       host_err_valid_o,
    output err_event_t host_err_o
);

  localparam int unsigned WriteSlots = Cfg.MemWriteSlots;
  localparam int unsigned WriteSlotWidth = (WriteSlots > 1) ? $clog2(WriteSlots) : 1;
  localparam int unsigned Checks = CacheClients + HostClients;

  line_addr_t [Checks-1:0] check_addr;
  logic [Checks-1:0] check_hit;
  logic [1:0] alloc_valid;
  logic [1:0] alloc_ready;
  logic [1:0][WriteSlotWidth-1:0] alloc_slot;
  mem_write_entry_t [1:0] alloc;
  logic [1:0] free_valid;
  logic [1:0][WriteSlotWidth-1:0] free_slot;
  mem_write_entry_t [WriteSlots-1:0] write_entry;
  logic [CacheClients-1:0] cache_blocked;
  logic [HostClients-1:0] host_blocked;

  // Look up every client request in the write table
  always_comb begin
    for (int client = 0; client < CacheClients; client++) begin
      check_addr[client] = cache_req_i[client].addr;
    end
    for (int client = 0; client < HostClients; client++) begin
      check_addr[CacheClients+client] = host_req_i[client].addr;
    end
  end

  au_mem_write_table #(
      .Slots (WriteSlots),
      .Checks(Checks)
  ) u_write_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .check_addr_i (check_addr),
      .check_hit_o  (check_hit),
      .alloc_valid_i(alloc_valid),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o (alloc_slot),
      .alloc_i      (alloc),
      .free_valid_i (free_valid),
      .free_slot_i  (free_slot),
      .busy_o       (),
      .entry_o      (write_entry)
  );

  // Requests that meet in one cycle on one line, with a write among them,
  // go cache path first, and host write before host read. The one held
  // back waits a cycle and then finds the write in the table.
  always_comb begin
    for (int client = 0; client < CacheClients; client++) begin
      cache_blocked[client] = check_hit[client];
    end
    for (int client = 0; client < HostClients; client++) begin
      host_blocked[client] = check_hit[CacheClients+client];
      for (int other = 0; other < CacheClients; other++) begin
        if (cache_req_valid_i[other] && (cache_req_i[other].addr == host_req_i[client].addr) &&
            (cache_req_i[other].write || host_req_i[client].write)) begin
          host_blocked[client] = 1'b1;
        end
      end
      for (int other = 0; other < HostClients; other++) begin
        if ((other != client) && host_req_valid_i[other] && host_req_i[other].write &&
            !host_req_i[client].write && (host_req_i[other].addr == host_req_i[client].addr)) begin
          host_blocked[client] = 1'b1;
        end
      end
    end
  end

  // Cache-path master
  au_mem_master #(
      .Cfg      (Cfg),
      .Clients  (CacheClients),
      .ReadSlots(CacheReadSlots),
      .Master   (MemMasterCache)
  ) u_cache (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .req_valid_i     (cache_req_valid_i),
      .req_ready_o     (cache_req_ready_o),
      .req_i           (cache_req_i),
      .req_blocked_i   (cache_blocked),
      .wr_alloc_ready_i(alloc_ready[0]),
      .wr_alloc_slot_i (alloc_slot[0]),
      .wr_alloc_valid_o(alloc_valid[0]),
      .wr_alloc_o      (alloc[0]),
      .wr_free_valid_o (free_valid[0]),
      .wr_free_slot_o  (free_slot[0]),
      .wr_entry_i      (write_entry),
      .rd_rsp_valid_o  (cache_rd_rsp_valid_o),
      .rd_rsp_ready_i  (cache_rd_rsp_ready_i),
      .rd_rsp_o        (cache_rd_rsp_o),
      .wr_rsp_valid_o  (cache_wr_rsp_valid_o),
      .wr_rsp_ready_i  (cache_wr_rsp_ready_i),
      .wr_rsp_o        (cache_wr_rsp_o),
      .m_awvalid_o     (m_cache_awvalid_o),
      .m_awready_i     (m_cache_awready_i),
      .m_awid_o        (m_cache_awid_o),
      .m_awaddr_o      (m_cache_awaddr_o),
      .m_awlen_o       (m_cache_awlen_o),
      .m_awsize_o      (m_cache_awsize_o),
      .m_awburst_o     (m_cache_awburst_o),
      .m_awuser_o      (m_cache_awuser_o),
      .m_wvalid_o      (m_cache_wvalid_o),
      .m_wready_i      (m_cache_wready_i),
      .m_wdata_o       (m_cache_wdata_o),
      .m_wstrb_o       (m_cache_wstrb_o),
      .m_wlast_o       (m_cache_wlast_o),
      .m_wuser_o       (m_cache_wuser_o),
      .m_bvalid_i      (m_cache_bvalid_i),
      .m_bready_o      (m_cache_bready_o),
      .m_bid_i         (m_cache_bid_i),
      .m_bresp_i       (m_cache_bresp_i),
      .m_arvalid_o     (m_cache_arvalid_o),
      .m_arready_i     (m_cache_arready_i),
      .m_arid_o        (m_cache_arid_o),
      .m_araddr_o      (m_cache_araddr_o),
      .m_arlen_o       (m_cache_arlen_o),
      .m_arsize_o      (m_cache_arsize_o),
      .m_arburst_o     (m_cache_arburst_o),
      .m_rvalid_i      (m_cache_rvalid_i),
      .m_rready_o      (m_cache_rready_o),
      .m_rid_i         (m_cache_rid_i),
      .m_rdata_i       (m_cache_rdata_i),
      .m_rresp_i       (m_cache_rresp_i),
      .m_rlast_i       (m_cache_rlast_i),
      .m_ruser_i       (m_cache_ruser_i),
      .err_valid_o     (cache_err_valid_o),
      .err_o           (cache_err_o)
  );

  // Host-path master
  au_mem_master #(
      .Cfg      (Cfg),
      .Clients  (HostClients),
      .ReadSlots(HostReadSlots),
      .Master   (MemMasterHost)
  ) u_host (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .req_valid_i     (host_req_valid_i),
      .req_ready_o     (host_req_ready_o),
      .req_i           (host_req_i),
      .req_blocked_i   (host_blocked),
      .wr_alloc_ready_i(alloc_ready[1]),
      .wr_alloc_slot_i (alloc_slot[1]),
      .wr_alloc_valid_o(alloc_valid[1]),
      .wr_alloc_o      (alloc[1]),
      .wr_free_valid_o (free_valid[1]),
      .wr_free_slot_o  (free_slot[1]),
      .wr_entry_i      (write_entry),
      .rd_rsp_valid_o  (host_rd_rsp_valid_o),
      .rd_rsp_ready_i  (host_rd_rsp_ready_i),
      .rd_rsp_o        (host_rd_rsp_o),
      .wr_rsp_valid_o  (host_wr_rsp_valid_o),
      .wr_rsp_ready_i  (host_wr_rsp_ready_i),
      .wr_rsp_o        (host_wr_rsp_o),
      .m_awvalid_o     (m_host_awvalid_o),
      .m_awready_i     (m_host_awready_i),
      .m_awid_o        (m_host_awid_o),
      .m_awaddr_o      (m_host_awaddr_o),
      .m_awlen_o       (m_host_awlen_o),
      .m_awsize_o      (m_host_awsize_o),
      .m_awburst_o     (m_host_awburst_o),
      .m_awuser_o      (m_host_awuser_o),
      .m_wvalid_o      (m_host_wvalid_o),
      .m_wready_i      (m_host_wready_i),
      .m_wdata_o       (m_host_wdata_o),
      .m_wstrb_o       (m_host_wstrb_o),
      .m_wlast_o       (m_host_wlast_o),
      .m_wuser_o       (m_host_wuser_o),
      .m_bvalid_i      (m_host_bvalid_i),
      .m_bready_o      (m_host_bready_o),
      .m_bid_i         (m_host_bid_i),
      .m_bresp_i       (m_host_bresp_i),
      .m_arvalid_o     (m_host_arvalid_o),
      .m_arready_i     (m_host_arready_i),
      .m_arid_o        (m_host_arid_o),
      .m_araddr_o      (m_host_araddr_o),
      .m_arlen_o       (m_host_arlen_o),
      .m_arsize_o      (m_host_arsize_o),
      .m_arburst_o     (m_host_arburst_o),
      .m_rvalid_i      (m_host_rvalid_i),
      .m_rready_o      (m_host_rready_o),
      .m_rid_i         (m_host_rid_i),
      .m_rdata_i       (m_host_rdata_i),
      .m_rresp_i       (m_host_rresp_i),
      .m_rlast_i       (m_host_rlast_i),
      .m_ruser_i       (m_host_ruser_i),
      .err_valid_o     (host_err_valid_o),
      .err_o           (host_err_o)
  );

  // Assertions
  `AU_ASSERT_INIT(write_slots_fit, (WriteSlots >= 2) && (WriteSlots <= 256))
  `AU_ASSERT_INIT(read_slots_fit, (CacheReadSlots <= 256) && (HostReadSlots <= 256))
  `AU_ASSERT_KNOWN(request_valid_known, {cache_req_valid_i, host_req_valid_i})
  `AU_ASSERT_STABLE_VALID(cache_request_held, cache_req_valid_i[0], cache_req_ready_o[0],
                          cache_req_i[0])
  `AU_ASSERT_STABLE_VALID(host_request_held, host_req_valid_i[0], host_req_ready_o[0],
                          host_req_i[0])
  `AU_ASSERT_STABLE_VALID(host_last_request_held, host_req_valid_i[HostClients-1],
                          host_req_ready_o[HostClients-1], host_req_i[HostClients-1])
  for (genvar client = 0; client < HostClients; client++) begin : g_host_write_first
    for (genvar other = 0; other < HostClients; other++) begin : g_other
      if (other != client) begin : g_check
        `AU_ASSERT(write_first,
                   (host_req_ready_o[client] && !host_req_i[client].write &&
                    host_req_valid_i[other] && host_req_i[other].write) |->
                       (host_req_i[other].addr != host_req_i[client].addr))
      end
    end
  end

endmodule
