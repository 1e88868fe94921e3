// Device coherency engine top level

`include "au_assert.svh"

module au_dcoh
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_dm_pkg::host_line_t;
  import au_mem_pkg::mem_req_t;
  import au_mem_pkg::mem_rd_rsp_t;
  import au_mem_pkg::mem_wr_rsp_t;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ports = Cfg.NumPorts,
    localparam int unsigned PortData = Cfg.PortDataWidth,
    localparam int unsigned PortStrb = Cfg.PortDataWidth / 8,
    localparam int unsigned ReqLanes = Cfg.D2hReqLanes,
    localparam int unsigned RspLanes = Cfg.H2dRspLanes,
    localparam int unsigned MemData = Cfg.MemDataWidth,
    localparam int unsigned MemStrb = Cfg.MemDataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Accelerator ports: write address
    input  logic [Ports-1:0]                   s_axi_awvalid_i,
    output logic [Ports-1:0]                   s_axi_awready_o,
    input  logic [Ports-1:0][  AxiIdWidth-1:0] s_axi_awid_i,
    input  logic [Ports-1:0][AxiAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [Ports-1:0][             7:0] s_axi_awlen_i,
    input  logic [Ports-1:0][             2:0] s_axi_awsize_i,
    input  logic [Ports-1:0][             1:0] s_axi_awburst_i,
    input  logic [Ports-1:0]                   s_axi_awlock_i,
    input  logic [Ports-1:0][             3:0] s_axi_awcache_i,
    input  logic [Ports-1:0][             2:0] s_axi_awprot_i,

    // Accelerator ports: write data
    input  logic [Ports-1:0]               s_axi_wvalid_i,
    output logic [Ports-1:0]               s_axi_wready_o,
    input  logic [Ports-1:0][PortData-1:0] s_axi_wdata_i,
    input  logic [Ports-1:0][PortStrb-1:0] s_axi_wstrb_i,
    input  logic [Ports-1:0]               s_axi_wlast_i,

    // Accelerator ports: write response
    output logic [Ports-1:0]                 s_axi_bvalid_o,
    input  logic [Ports-1:0]                 s_axi_bready_i,
    output logic [Ports-1:0][AxiIdWidth-1:0] s_axi_bid_o,
    output logic [Ports-1:0][           1:0] s_axi_bresp_o,

    // Accelerator ports: read address
    input  logic [Ports-1:0]                   s_axi_arvalid_i,
    output logic [Ports-1:0]                   s_axi_arready_o,
    input  logic [Ports-1:0][  AxiIdWidth-1:0] s_axi_arid_i,
    input  logic [Ports-1:0][AxiAddrWidth-1:0] s_axi_araddr_i,
    input  logic [Ports-1:0][             7:0] s_axi_arlen_i,
    input  logic [Ports-1:0][             2:0] s_axi_arsize_i,
    input  logic [Ports-1:0][             1:0] s_axi_arburst_i,
    input  logic [Ports-1:0]                   s_axi_arlock_i,
    input  logic [Ports-1:0][             3:0] s_axi_arcache_i,
    input  logic [Ports-1:0][             2:0] s_axi_arprot_i,

    // Accelerator ports: read data
    output logic [Ports-1:0]                 s_axi_rvalid_o,
    input  logic [Ports-1:0]                 s_axi_rready_i,
    output logic [Ports-1:0][AxiIdWidth-1:0] s_axi_rid_o,
    output logic [Ports-1:0][  PortData-1:0] s_axi_rdata_o,
    output logic [Ports-1:0][           1:0] s_axi_rresp_o,
    output logic [Ports-1:0]                 s_axi_rlast_o,

    // D2H request
    output logic     [ReqLanes-1:0] d2h_req_valid_o,
    output d2h_req_t [ReqLanes-1:0] d2h_req_o,
    input  logic     [ReqLanes-1:0] d2h_req_credit_i,

    // D2H response
    output logic     d2h_rsp_valid_o,
    output d2h_rsp_t d2h_rsp_o,
    input  logic     d2h_rsp_credit_i,

    // D2H data
    output logic      d2h_data_valid_o,
    output d2h_data_t d2h_data_o,
    input  logic      d2h_data_credit_i,

    // H2D request
    input  logic     h2d_req_valid_i,
    input  h2d_req_t h2d_req_i,
    output logic     h2d_req_credit_o,

    // H2D response
    input  logic     [RspLanes-1:0] h2d_rsp_valid_i,
    input  h2d_rsp_t [RspLanes-1:0] h2d_rsp_i,
    output logic     [RspLanes-1:0] h2d_rsp_credit_o,

    // H2D data
    input  logic      h2d_data_valid_i,
    input  h2d_data_t h2d_data_i,
    output logic      h2d_data_credit_o,

    // M2S request
    input  logic     m2s_req_valid_i,
    input  m2s_req_t m2s_req_i,
    output logic     m2s_req_credit_o,

    // M2S request with data
    input  logic     m2s_rwd_valid_i,
    input  m2s_rwd_t m2s_rwd_i,
    output logic     m2s_rwd_credit_o,

    // S2M no-data response
    output logic     s2m_ndr_valid_o,
    output s2m_ndr_t s2m_ndr_o,
    input  logic     s2m_ndr_credit_i,

    // S2M data response
    output logic     s2m_drs_valid_o,
    output s2m_drs_t s2m_drs_o,
    input  logic     s2m_drs_credit_i,

    // Cache-path memory master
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

    // Host-path memory master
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

    // Configuration port
    input  logic        pclk_i,
    input  logic        presetn_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    output logic irq_o
);

  localparam int unsigned DoneSources = 3;

  // Reset sequencing
  logic                              init_done;
  logic                              tag_init_done;

  // Port to arbiter
  logic          [        Ports-1:0] port_op_valid;
  logic          [        Ports-1:0] port_op_ready;
  line_op_t      [        Ports-1:0] port_op;

  // Write buffer reads
  logic                              pipe_wbuf_read;
  port_id_t                          pipe_wbuf_port;
  slot_t                             pipe_wbuf_slot;
  line_data_t    [        Ports-1:0] pipe_wbuf_data;
  line_mask_t    [        Ports-1:0] pipe_wbuf_mask;
  logic                              mshr_wbuf_read;
  port_id_t                          mshr_wbuf_port;
  slot_t                             mshr_wbuf_slot;
  logic          [        Ports-1:0] mshr_wbuf_ready;
  line_data_t    [        Ports-1:0] mshr_wbuf_data;
  line_mask_t    [        Ports-1:0] mshr_wbuf_mask;

  // Completions
  logic                              read_return_valid;
  read_return_t                      read_return;
  logic          [  DoneSources-1:0] write_done_valid;
  write_done_t   [  DoneSources-1:0] write_done;

  // Arbiter and pipeline
  logic                              issue_valid;
  pipe_op_t                          issue_op;
  logic          [              3:0] stage_valid;
  line_addr_t    [              3:0] stage_addr;
  logic          [              2:0] stage_accel;
  logic                              fill_pending;
  line_addr_t                        fill_pending_addr;
  logic                              result_valid;
  pipe_result_t                      result;
  line_addr_t                        replay_lookup_addr;
  logic                              replay_lookup_hit;
  logic                              scrub_valid;
  logic                              scrub_ready;
  scrub_t                            scrub;

  // MSHR file
  line_addr_t                        mshr_lookup_addr;
  mshr_lookup_t                      mshr_lookup;
  logic                              mshr_alloc_valid;
  logic                              mshr_alloc_ready;
  mshr_alloc_t                       mshr_alloc;
  logic                              mshr_merge_valid;
  mshr_id_t                          mshr_merge_id;
  mshr_op_t                          mshr_merge;
  logic                              mshr_merge_accept;
  logic                              tag_write_valid;
  logic                              tag_write_ready;
  tag_write_t                        tag_write;
  logic                              fill_next_valid;
  line_addr_t                        fill_next_addr;
  logic                              mshr_release_valid;
  line_addr_t                        mshr_release_addr;
  logic                              mshr_req_valid;
  logic                              mshr_req_ready;
  d2h_req_t                          mshr_req;
  logic          [     RspLanes-1:0] mshr_go_valid;
  mshr_go_t      [     RspLanes-1:0] mshr_go;
  logic                              mshr_data_valid;
  logic                              mshr_data_ready;
  mshr_data_t                        mshr_data;
  logic          [ Cfg.NumMshrs-1:0] mshr_expect_go;
  logic          [ Cfg.NumMshrs-1:0] mshr_expect_data;

  // Eviction buffer
  line_addr_t                        evict_lookup_addr;
  evict_lookup_t                     evict_lookup;
  logic                              evict_alloc_valid;
  evict_ready_t                      evict_alloc_ready;
  evict_id_t                         evict_alloc_id;
  evict_alloc_t                      evict_alloc;
  logic                              evict_merge_valid;
  evict_merge_t                      evict_merge;
  logic                              evict_release_valid;
  line_addr_t                        evict_release_addr;
  logic                              evict_req_valid;
  logic                              evict_req_ready;
  d2h_req_t                          evict_req;
  logic          [     RspLanes-1:0] evict_go_valid;
  evict_go_t     [     RspLanes-1:0] evict_go;
  logic                              evict_data_valid;
  logic                              evict_data_ready;
  d2h_data_t                         evict_data;
  logic          [Cfg.NumEvicts-1:0] evict_expect_go;

  // Cache-path memory clients, granule checks and recalls
  logic                              mshr_mem_req_valid;
  logic                              mshr_mem_req_ready;
  mem_req_t                          mshr_mem_req;
  logic                              mshr_mem_rsp_valid;
  logic                              mshr_mem_rsp_ready;
  logic                              evict_mem_req_valid;
  logic                              evict_mem_req_ready;
  mem_req_t                          evict_mem_req;
  logic                              evict_mem_rsp_valid;
  logic                              evict_mem_rsp_ready;
  mem_rd_rsp_t                       cache_rd_rsp;
  mem_wr_rsp_t                       cache_wr_rsp;
  logic                              block_valid;
  line_addr_t                        block_base;
  line_addr_t                        block_mask;
  logic                              mshr_in_granule;
  logic                              evict_in_granule;
  logic                              recall_valid;
  logic                              recall_ready;
  d2h_req_t                          recall;
  logic          [     RspLanes-1:0] recall_go_valid;
  h2d_rsp_t      [     RspLanes-1:0] recall_go;

  // Data array
  logic                              array_req_valid;
  array_req_t                        array_req;
  logic          [ Cfg.NumBanks-1:0] array_bank_ready;
  logic                              fill_valid;
  logic                              fill_ready;
  fill_req_t                         fill;
  logic                              victim_valid;
  victim_data_t                      victim;

  // Snoop engine
  logic                              snoop_req_valid;
  logic                              snoop_req_ready;
  h2d_req_t                          snoop_req;
  logic                              snoop_done;
  logic                              snoop_rsp_valid;
  logic                              snoop_rsp_ready;
  d2h_rsp_t                          snoop_rsp;
  logic                              snoop_data_valid;
  logic                              snoop_data_ready;
  d2h_data_t                         snoop_data;
  logic                              snoop_op_valid;
  logic                              snoop_op_ready;
  pipe_op_t                          snoop_op;
  logic                              snoop_result_valid;
  snoop_result_t                     snoop_result;
  logic                              array_snoop_valid;
  array_snoop_t                      array_snoop;
  logic          [ Cfg.NumBanks-1:0] array_snoop_ready;
  logic                              snoop_return_valid;
  logic                              snoop_return_ready;
  snoop_return_t                     snoop_return;
  logic                              evict_snoop_valid;
  logic                              evict_snoop_ready;
  evict_snoop_t                      evict_snoop;
  logic                              evict_answer_valid;
  evict_answer_t                     evict_answer;
  logic                              evict_answer_data_wait;
  logic          [Cfg.NumEvicts-1:0] evict_data_wake;
  logic                              pipe_evict_snoop_ready;
  logic                              stage_snoop_valid;
  evict_snoop_t                      stage_snoop;
  logic                              mshr_snoop_valid;
  mshr_id_t                          mshr_snoop_id;
  line_addr_t                        mshr_snoop_addr;

  // Error events
  logic                              tag_err_valid;
  err_event_t                        tag_err;
  logic                              array_err_valid;
  err_event_t                        array_err;
  logic                              mshr_err_valid;
  err_event_t                        mshr_err;
  logic                              evict_err_valid;
  err_event_t                        evict_err;
  logic                              host_err_valid;
  err_event_t                        host_err;
  logic                              snoop_err_valid;
  err_event_t                        snoop_err;
  logic          [   ErrSources-1:0] err_valid;
  err_event_t    [   ErrSources-1:0] err;

  // Registers
  csr_cfg_t                          csr;

  // Bias table, walker and maintenance engine
  logic                              bias_init_done;
  logic                              bias_err_valid;
  err_event_t                        bias_err;
  logic                              flip_req_valid;
  logic                              flip_req_ready;
  flip_req_t                         flip_req;
  flip_status_t                      flip_status;
  logic                              bias_query_valid;
  logic                              bias_query_ready;
  granule_id_t                       bias_query;
  logic                              bias_answer_valid;
  logic                              bias_answer_device;
  logic                              maint_cmd_valid;
  logic                              maint_cmd_ready;
  maint_cmd_t                        maint_cmd;
  maint_status_t                     maint_status;
  logic          [              1:0] walk_req_valid;
  logic          [              1:0] walk_req_ready;
  walk_req_t     [              1:0] walk_req;
  logic          [              1:0] walk_done;
  logic                              walk_op_valid;
  logic                              walk_op_ready;
  pipe_op_t                          walk_op;
  walk_range_t                       walk_range;
  logic                              walk_hold;
  line_addr_t                        walk_hold_addr;
  walk_claims_t                      walk_claims;
  walk_ranks_t                       walk_ranks;
  logic                              walk_wb_valid;
  line_addr_t                        walk_wb_addr;
  walk_stats_t                       walk_stats;
  logic                              walk_stats_clear;

  // Pipeline side of device memory
  logic                              bias_pipe_read;
  granule_id_t                       bias_pipe_granule;
  logic                              bias_pipe_device;
  logic                              bias_pipe_blocked;
  logic                              flip_end_valid;
  logic                              granule_wake;
  granule_id_t                       flip_end_granule;
  logic                              home_op_valid;
  logic                              home_op_ready;
  pipe_op_t                          home_op;
  line_addr_t                        home_lookup_addr;
  tracker_id_t                       home_lookup_tracker;
  logic                              home_lookup_hit;
  logic                              home_lookup_write_hit;
  logic                              home_release_valid;
  line_addr_t                        home_release_addr;
  logic                              home_slot_valid;
  logic                              home_slot_ready;
  logic                              snoop_array_ready;
  logic                              host_line_valid;
  host_line_t                        host_line;

  // Accelerator ports
  for (genvar p = 0; p < Ports; p++) begin : g_port
    logic                   port_read_return_valid;
    logic [DoneSources-1:0] port_write_done_valid;

    assign port_read_return_valid = read_return_valid && (read_return.port == port_id_t'(p));

    for (genvar s = 0; s < DoneSources; s++) begin : g_done
      assign port_write_done_valid[s] = write_done_valid[s] && (write_done[s].port == port_id_t'(p));
    end

    au_axi_port #(
        .Cfg      (Cfg),
        .PortIndex(p)
    ) u_port (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .init_done_i        (init_done),
        .s_axi_awvalid_i    (s_axi_awvalid_i[p]),
        .s_axi_awready_o    (s_axi_awready_o[p]),
        .s_axi_awid_i       (s_axi_awid_i[p]),
        .s_axi_awaddr_i     (s_axi_awaddr_i[p]),
        .s_axi_awlen_i      (s_axi_awlen_i[p]),
        .s_axi_awsize_i     (s_axi_awsize_i[p]),
        .s_axi_awburst_i    (s_axi_awburst_i[p]),
        .s_axi_awlock_i     (s_axi_awlock_i[p]),
        .s_axi_awcache_i    (s_axi_awcache_i[p]),
        .s_axi_awprot_i     (s_axi_awprot_i[p]),
        .s_axi_wvalid_i     (s_axi_wvalid_i[p]),
        .s_axi_wready_o     (s_axi_wready_o[p]),
        .s_axi_wdata_i      (s_axi_wdata_i[p]),
        .s_axi_wstrb_i      (s_axi_wstrb_i[p]),
        .s_axi_wlast_i      (s_axi_wlast_i[p]),
        .s_axi_bvalid_o     (s_axi_bvalid_o[p]),
        .s_axi_bready_i     (s_axi_bready_i[p]),
        .s_axi_bid_o        (s_axi_bid_o[p]),
        .s_axi_bresp_o      (s_axi_bresp_o[p]),
        .s_axi_arvalid_i    (s_axi_arvalid_i[p]),
        .s_axi_arready_o    (s_axi_arready_o[p]),
        .s_axi_arid_i       (s_axi_arid_i[p]),
        .s_axi_araddr_i     (s_axi_araddr_i[p]),
        .s_axi_arlen_i      (s_axi_arlen_i[p]),
        .s_axi_arsize_i     (s_axi_arsize_i[p]),
        .s_axi_arburst_i    (s_axi_arburst_i[p]),
        .s_axi_arlock_i     (s_axi_arlock_i[p]),
        .s_axi_arcache_i    (s_axi_arcache_i[p]),
        .s_axi_arprot_i     (s_axi_arprot_i[p]),
        .s_axi_rvalid_o     (s_axi_rvalid_o[p]),
        .s_axi_rready_i     (s_axi_rready_i[p]),
        .s_axi_rid_o        (s_axi_rid_o[p]),
        .s_axi_rdata_o      (s_axi_rdata_o[p]),
        .s_axi_rresp_o      (s_axi_rresp_o[p]),
        .s_axi_rlast_o      (s_axi_rlast_o[p]),
        .op_valid_o         (port_op_valid[p]),
        .op_ready_i         (port_op_ready[p]),
        .op_o               (port_op[p]),
        .pipe_wbuf_read_i   (pipe_wbuf_read && (pipe_wbuf_port == port_id_t'(p))),
        .pipe_wbuf_slot_i   (pipe_wbuf_slot),
        .pipe_wbuf_data_o   (pipe_wbuf_data[p]),
        .pipe_wbuf_mask_o   (pipe_wbuf_mask[p]),
        .mshr_wbuf_read_i   (mshr_wbuf_read && (mshr_wbuf_port == port_id_t'(p))),
        .mshr_wbuf_ready_o  (mshr_wbuf_ready[p]),
        .mshr_wbuf_slot_i   (mshr_wbuf_slot),
        .mshr_wbuf_data_o   (mshr_wbuf_data[p]),
        .mshr_wbuf_mask_o   (mshr_wbuf_mask[p]),
        .read_return_valid_i(port_read_return_valid),
        .read_return_i      (read_return),
        .write_done_valid_i (port_write_done_valid),
        .write_done_i       (write_done)
    );
  end

  // Request arbiter
  au_req_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_i          (init_done),
      .port_op_valid_i      (port_op_valid),
      .port_op_ready_o      (port_op_ready),
      .port_op_i            (port_op),
      .snoop_op_valid_i     (snoop_op_valid),
      .snoop_op_ready_o     (snoop_op_ready),
      .snoop_op_i           (snoop_op),
      .host_op_valid_i      (home_op_valid),
      .host_op_ready_o      (home_op_ready),
      .host_op_i            (home_op),
      .walk_op_valid_i      (walk_op_valid),
      .walk_op_ready_o      (walk_op_ready),
      .walk_op_i            (walk_op),
      .scrub_valid_i        (scrub_valid),
      .scrub_ready_o        (scrub_ready),
      .scrub_i              (scrub),
      .stage_valid_i        (stage_valid),
      .stage_addr_i         (stage_addr),
      .stage_accel_i        (stage_accel),
      .fill_pending_i       (fill_pending),
      .fill_pending_addr_i  (fill_pending_addr),
      .fill_next_valid_i    (fill_next_valid),
      .fill_next_addr_i     (fill_next_addr),
      .issue_valid_o        (issue_valid),
      .issue_o              (issue_op),
      .result_valid_i       (result_valid),
      .result_i             (result),
      .replay_lookup_addr_i (replay_lookup_addr),
      .replay_lookup_hit_o  (replay_lookup_hit),
      .mshr_release_valid_i (mshr_release_valid),
      .mshr_release_addr_i  (mshr_release_addr),
      .evict_release_valid_i(evict_release_valid),
      .evict_release_addr_i (evict_release_addr),
      .home_release_valid_i (home_release_valid),
      .home_release_addr_i  (home_release_addr),
      .flip_end_valid_i     (granule_wake)
  );

  // Tag pipeline
  au_tag_pipe #(
      .Cfg(Cfg)
  ) u_tag_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_o         (tag_init_done),
      .cfg_i               (csr),
      .issue_valid_i       (issue_valid),
      .issue_i             (issue_op),
      .stage_valid_o       (stage_valid),
      .stage_addr_o        (stage_addr),
      .stage_accel_o       (stage_accel),
      .fill_pending_o      (fill_pending),
      .fill_pending_addr_o (fill_pending_addr),
      .mshr_lookup_addr_o  (mshr_lookup_addr),
      .mshr_lookup_i       (mshr_lookup),
      .evict_lookup_addr_o (evict_lookup_addr),
      .evict_lookup_i      (evict_lookup),
      .replay_lookup_addr_o(replay_lookup_addr),
      .replay_lookup_hit_i (replay_lookup_hit),
      .home_lookup_addr_o  (home_lookup_addr),
      .home_lookup_id_o    (home_lookup_tracker),
      .home_lookup_hit_i   (home_lookup_hit),
      .home_lookup_wr_hit_i(home_lookup_write_hit),
      .bias_read_o         (bias_pipe_read),
      .bias_granule_o      (bias_pipe_granule),
      .bias_device_i       (bias_pipe_device),
      .bias_blocked_i      (bias_pipe_blocked),
      .wbuf_read_valid_o   (pipe_wbuf_read),
      .wbuf_read_port_o    (pipe_wbuf_port),
      .wbuf_read_slot_o    (pipe_wbuf_slot),
      .wbuf_data_i         (pipe_wbuf_data),
      .wbuf_mask_i         (pipe_wbuf_mask),
      .result_valid_o      (result_valid),
      .result_o            (result),
      .mshr_alloc_valid_o  (mshr_alloc_valid),
      .mshr_alloc_ready_i  (mshr_alloc_ready),
      .mshr_alloc_o        (mshr_alloc),
      .mshr_merge_valid_o  (mshr_merge_valid),
      .mshr_merge_id_o     (mshr_merge_id),
      .mshr_merge_o        (mshr_merge),
      .mshr_merge_accept_i (mshr_merge_accept),
      .evict_alloc_valid_o (evict_alloc_valid),
      .evict_alloc_ready_i (evict_alloc_ready),
      .evict_alloc_id_i    (evict_alloc_id),
      .evict_alloc_o       (evict_alloc),
      .array_req_valid_o   (array_req_valid),
      .array_req_o         (array_req),
      .array_bank_ready_i  (array_bank_ready),
      .snoop_result_valid_o(snoop_result_valid),
      .snoop_result_o      (snoop_result),
      .array_snoop_valid_o (array_snoop_valid),
      .array_snoop_o       (array_snoop),
      .array_snoop_ready_i (array_snoop_ready),
      .evict_snoop_valid_o (evict_snoop_valid),
      .evict_snoop_o       (evict_snoop),
      .evict_snoop_ready_i (pipe_evict_snoop_ready),
      .mshr_snoop_valid_o  (mshr_snoop_valid),
      .mshr_snoop_id_o     (mshr_snoop_id),
      .mshr_snoop_addr_o   (mshr_snoop_addr),
      .home_slot_valid_i   (home_slot_valid),
      .home_slot_ready_o   (home_slot_ready),
      .home_slot_i         (snoop_return),
      .host_line_valid_o   (host_line_valid),
      .host_line_o         (host_line),
      .walk_range_i        (walk_range),
      .walk_hold_i         (walk_hold),
      .walk_hold_addr_i    (walk_hold_addr),
      .walk_claims_i       (walk_claims),
      .walk_ranks_i        (walk_ranks),
      .walk_wb_valid_o     (walk_wb_valid),
      .walk_wb_addr_o      (walk_wb_addr),
      .write_done_valid_o  (write_done_valid[0]),
      .write_done_o        (write_done[0]),
      .tag_write_valid_i   (tag_write_valid),
      .tag_write_ready_o   (tag_write_ready),
      .tag_write_i         (tag_write),
      .err_valid_o         (tag_err_valid),
      .err_o               (tag_err)
  );

  // Data array
  au_data_array #(
      .Cfg(Cfg)
  ) u_data_array (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (array_req_valid),
      .req_i               (array_req),
      .bank_ready_o        (array_bank_ready),
      .fill_valid_i        (fill_valid),
      .fill_ready_o        (fill_ready),
      .fill_i              (fill),
      .snoop_valid_i       (array_snoop_valid),
      .snoop_i             (array_snoop),
      .snoop_ready_o       (array_snoop_ready),
      .snoop_return_valid_o(snoop_return_valid),
      .snoop_return_ready_i(snoop_return_ready),
      .snoop_return_o      (snoop_return),
      .read_return_valid_o (read_return_valid),
      .read_return_o       (read_return),
      .victim_valid_o      (victim_valid),
      .victim_o            (victim),
      .scrub_valid_o       (scrub_valid),
      .scrub_ready_i       (scrub_ready),
      .scrub_o             (scrub),
      .err_valid_o         (array_err_valid),
      .err_o               (array_err)
  );

  // MSHR file
  au_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_addr_i      (mshr_lookup_addr),
      .lookup_o           (mshr_lookup),
      .alloc_valid_i      (mshr_alloc_valid),
      .alloc_ready_o      (mshr_alloc_ready),
      .alloc_i            (mshr_alloc),
      .merge_valid_i      (mshr_merge_valid),
      .merge_id_i         (mshr_merge_id),
      .merge_i            (mshr_merge),
      .merge_accept_o     (mshr_merge_accept),
      .snoop_valid_i      (mshr_snoop_valid),
      .snoop_id_i         (mshr_snoop_id),
      .snoop_addr_i       (mshr_snoop_addr),
      .req_valid_o        (mshr_req_valid),
      .req_ready_i        (mshr_req_ready),
      .req_o              (mshr_req),
      .go_valid_i         (mshr_go_valid),
      .go_i               (mshr_go),
      .data_valid_i       (mshr_data_valid),
      .data_ready_o       (mshr_data_ready),
      .data_i             (mshr_data),
      .expect_go_o        (mshr_expect_go),
      .expect_data_o      (mshr_expect_data),
      .fill_valid_o       (fill_valid),
      .fill_ready_i       (fill_ready),
      .fill_o             (fill),
      .wbuf_read_valid_o  (mshr_wbuf_read),
      .wbuf_read_port_o   (mshr_wbuf_port),
      .wbuf_read_slot_o   (mshr_wbuf_slot),
      .wbuf_read_ready_i  (mshr_wbuf_ready),
      .wbuf_data_i        (mshr_wbuf_data),
      .wbuf_mask_i        (mshr_wbuf_mask),
      .tag_write_valid_o  (tag_write_valid),
      .tag_write_ready_i  (tag_write_ready),
      .tag_write_o        (tag_write),
      .fill_next_valid_o  (fill_next_valid),
      .fill_next_addr_o   (fill_next_addr),
      .evict_merge_valid_o(evict_merge_valid),
      .evict_merge_o      (evict_merge),
      .write_done_valid_o (write_done_valid[1]),
      .write_done_o       (write_done[1]),
      .release_valid_o    (mshr_release_valid),
      .release_addr_o     (mshr_release_addr),
      .mem_req_valid_o    (mshr_mem_req_valid),
      .mem_req_ready_i    (mshr_mem_req_ready),
      .mem_req_o          (mshr_mem_req),
      .mem_rsp_valid_i    (mshr_mem_rsp_valid),
      .mem_rsp_ready_o    (mshr_mem_rsp_ready),
      .mem_rsp_i          (cache_rd_rsp),
      .block_valid_i      (block_valid),
      .block_base_i       (block_base),
      .block_mask_i       (block_mask),
      .in_granule_o       (mshr_in_granule),
      .err_valid_o        (mshr_err_valid),
      .err_o              (mshr_err)
  );

  // Eviction buffer
  au_evict #(
      .Cfg(Cfg)
  ) u_evict (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cfg_clean_evict_i       (csr.clean_evict),
      .lookup_addr_i           (evict_lookup_addr),
      .lookup_o                (evict_lookup),
      .alloc_valid_i           (evict_alloc_valid),
      .alloc_ready_o           (evict_alloc_ready),
      .alloc_id_o              (evict_alloc_id),
      .alloc_i                 (evict_alloc),
      .claims_i                (walk_claims),
      .claims_device_i         (walk_range.blocked),
      .snoop_valid_i           (evict_snoop_valid || (stage_snoop_valid && evict_snoop_ready)),
      .snoop_ready_o           (evict_snoop_ready),
      .snoop_i                 (stage_snoop_valid ? stage_snoop : evict_snoop),
      .snoop_answer_valid_o    (evict_answer_valid),
      .snoop_answer_o          (evict_answer),
      .snoop_answer_data_wait_o(evict_answer_data_wait),
      .snoop_data_wake_o       (evict_data_wake),
      .victim_valid_i          (victim_valid),
      .victim_i                (victim),
      .merge_valid_i           (evict_merge_valid),
      .merge_i                 (evict_merge),
      .req_valid_o             (evict_req_valid),
      .req_ready_i             (evict_req_ready),
      .req_o                   (evict_req),
      .go_valid_i              (evict_go_valid),
      .go_i                    (evict_go),
      .expect_go_o             (evict_expect_go),
      .data_valid_o            (evict_data_valid),
      .data_ready_i            (evict_data_ready),
      .data_o                  (evict_data),
      .mem_req_valid_o         (evict_mem_req_valid),
      .mem_req_ready_i         (evict_mem_req_ready),
      .mem_req_o               (evict_mem_req),
      .mem_rsp_valid_i         (evict_mem_rsp_valid),
      .mem_rsp_ready_o         (evict_mem_rsp_ready),
      .mem_rsp_i               (cache_wr_rsp),
      .block_valid_i           (block_valid),
      .block_base_i            (block_base),
      .block_mask_i            (block_mask),
      .in_granule_o            (evict_in_granule),
      .write_done_valid_o      (write_done_valid[2]),
      .write_done_o            (write_done[2]),
      .release_valid_o         (evict_release_valid),
      .release_addr_o          (evict_release_addr),
      .err_valid_o             (evict_err_valid),
      .err_o                   (evict_err)
  );

  // Host request agent
  au_host_agent #(
      .Cfg(Cfg)
  ) u_host_agent (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done),
      .d2h_req_valid_o   (d2h_req_valid_o),
      .d2h_req_o         (d2h_req_o),
      .d2h_req_credit_i  (d2h_req_credit_i),
      .d2h_rsp_valid_o   (d2h_rsp_valid_o),
      .d2h_rsp_o         (d2h_rsp_o),
      .d2h_rsp_credit_i  (d2h_rsp_credit_i),
      .d2h_data_valid_o  (d2h_data_valid_o),
      .d2h_data_o        (d2h_data_o),
      .d2h_data_credit_i (d2h_data_credit_i),
      .h2d_req_valid_i   (h2d_req_valid_i),
      .h2d_req_i         (h2d_req_i),
      .h2d_req_credit_o  (h2d_req_credit_o),
      .h2d_rsp_valid_i   (h2d_rsp_valid_i),
      .h2d_rsp_i         (h2d_rsp_i),
      .h2d_rsp_credit_o  (h2d_rsp_credit_o),
      .h2d_data_valid_i  (h2d_data_valid_i),
      .h2d_data_i        (h2d_data_i),
      .h2d_data_credit_o (h2d_data_credit_o),
      .mshr_req_valid_i  (mshr_req_valid),
      .mshr_req_ready_o  (mshr_req_ready),
      .mshr_req_i        (mshr_req),
      .evict_req_valid_i (evict_req_valid),
      .evict_req_ready_o (evict_req_ready),
      .evict_req_i       (evict_req),
      .recall_valid_i    (recall_valid),
      .recall_ready_o    (recall_ready),
      .recall_i          (recall),
      .recall_go_valid_o (recall_go_valid),
      .recall_go_o       (recall_go),
      .mshr_go_valid_o   (mshr_go_valid),
      .mshr_go_o         (mshr_go),
      .mshr_data_valid_o (mshr_data_valid),
      .mshr_data_ready_i (mshr_data_ready),
      .mshr_data_o       (mshr_data),
      .mshr_expect_go_i  (mshr_expect_go),
      .mshr_expect_data_i(mshr_expect_data),
      .evict_go_valid_o  (evict_go_valid),
      .evict_go_o        (evict_go),
      .evict_expect_go_i (evict_expect_go),
      .evict_data_valid_i(evict_data_valid),
      .evict_data_ready_o(evict_data_ready),
      .evict_data_i      (evict_data),
      .snoop_req_valid_o (snoop_req_valid),
      .snoop_req_ready_i (snoop_req_ready),
      .snoop_req_o       (snoop_req),
      .snoop_done_i      (snoop_done),
      .snoop_rsp_valid_i (snoop_rsp_valid),
      .snoop_rsp_ready_o (snoop_rsp_ready),
      .snoop_rsp_i       (snoop_rsp),
      .snoop_data_valid_i(snoop_data_valid),
      .snoop_data_ready_o(snoop_data_ready),
      .snoop_data_i      (snoop_data),
      .err_valid_o       (host_err_valid),
      .err_o             (host_err)
  );

  // Snoop slot lines go to the snoop engine, or to the home by the top tracker bit
  assign home_slot_valid = snoop_return_valid && snoop_return.tracker[SlotHomeBit];
  assign snoop_return_ready = snoop_return.tracker[SlotHomeBit] ? home_slot_ready :
      snoop_array_ready;

  `AU_ASSERT_INIT(snoop_trackers_below_home_bit, Cfg.H2dReqCredits <= (1 << SlotHomeBit))

  // Show the snoop stage busy to S3 while snoops are in line for it, so that
  // a new snoop neither passes them nor offers itself in the same cycle
  assign pipe_evict_snoop_ready = evict_snoop_ready && !stage_snoop_valid;

  `AU_ASSERT(one_offer_to_snoop_stage, !(evict_snoop_valid && stage_snoop_valid))

  // Snoop engine
  au_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .req_valid_i             (snoop_req_valid),
      .req_ready_o             (snoop_req_ready),
      .req_i                   (snoop_req),
      .done_o                  (snoop_done),
      .rsp_valid_o             (snoop_rsp_valid),
      .rsp_ready_i             (snoop_rsp_ready),
      .rsp_o                   (snoop_rsp),
      .data_valid_o            (snoop_data_valid),
      .data_ready_i            (snoop_data_ready),
      .data_o                  (snoop_data),
      .op_valid_o              (snoop_op_valid),
      .op_ready_i              (snoop_op_ready),
      .op_o                    (snoop_op),
      .result_valid_i          (snoop_result_valid),
      .result_i                (snoop_result),
      .result_evict_i          (evict_snoop.id),
      .tag_write_valid_i       (tag_write_valid && tag_write_ready),
      .tag_write_addr_i        (tag_write.addr),
      .mshr_release_valid_i    (mshr_release_valid),
      .mshr_release_addr_i     (mshr_release_addr),
      .stage_valid_o           (stage_snoop_valid),
      .stage_ready_i           (evict_snoop_ready),
      .stage_o                 (stage_snoop),
      .evict_answer_valid_i    (evict_answer_valid),
      .evict_answer_i          (evict_answer),
      .evict_answer_data_wait_i(evict_answer_data_wait),
      .evict_data_wake_i       (evict_data_wake),
      .slot_free_i             (array_snoop_ready),
      .array_valid_i           (snoop_return_valid && !snoop_return.tracker[SlotHomeBit]),
      .array_ready_o           (snoop_array_ready),
      .array_i                 (snoop_return),
      .err_valid_o             (snoop_err_valid),
      .err_o                   (snoop_err)
  );

  // Device-memory path: home, memory ports and the bias lookup they need
  localparam int unsigned CacheClients = au_mem_pkg::MemCacheClients;
  localparam int unsigned HostClients = au_mem_pkg::MemHostClients;

  logic                                       bias_lookup_valid;
  granule_id_t                                bias_lookup_granule;
  logic                                       bias_lookup_caching;
  logic                                       bias_lookup_hold;
  logic                                       m2s_flip_cancel;
  logic                                       home_stalled;
  logic                                       home_lookup_answer_valid;
  logic                                       home_lookup_device;
  logic                    [             1:0] home_lookup_flip;
  logic                                       home_flip_ready;
  logic                                       home_in_granule;
  logic                                       home_pending;
  logic                                       home_flip_valid;
  granule_id_t                                home_flip_granule;
  logic                                       home_rd_req_valid;
  logic                                       home_rd_req_ready;
  au_mem_pkg::mem_req_t                       home_rd_req;
  logic                                       home_wr_req_valid;
  logic                                       home_wr_req_ready;
  au_mem_pkg::mem_req_t                       home_wr_req;
  logic                                       home_rd_rsp_valid;
  logic                                       home_rd_rsp_ready;
  au_mem_pkg::mem_rd_rsp_t                    home_rd_rsp;
  logic                                       home_wr_rsp_valid;
  logic                                       home_wr_rsp_ready;
  au_mem_pkg::mem_wr_rsp_t                    home_wr_rsp;
  logic                                       dm_home_err_valid;
  err_event_t                                 dm_home_err;
  logic                                       mem_cache_err_valid;
  err_event_t                                 mem_cache_err;
  logic                                       mem_host_err_valid;
  err_event_t                                 mem_host_err;
  logic                    [CacheClients-1:0] cache_req_valid;
  au_mem_pkg::mem_req_t    [CacheClients-1:0] cache_req;
  logic                    [CacheClients-1:0] cache_client_ready;
  logic                    [CacheClients-1:0] cache_rd_rsp_valid;
  logic                    [CacheClients-1:0] cache_rd_rsp_ready;
  logic                    [CacheClients-1:0] cache_wr_rsp_valid;
  logic                    [CacheClients-1:0] cache_wr_rsp_ready;
  logic                    [ HostClients-1:0] host_req_valid;
  au_mem_pkg::mem_req_t    [ HostClients-1:0] host_req;
  logic                    [ HostClients-1:0] host_client_ready;
  logic                    [ HostClients-1:0] host_rd_rsp_valid;
  logic                    [ HostClients-1:0] host_rd_rsp_ready;
  logic                    [ HostClients-1:0] host_wr_rsp_valid;
  logic                    [ HostClients-1:0] host_wr_rsp_ready;

  // The core is ready when the tag array and the bias table are both cleared
  assign init_done = tag_init_done && bias_init_done;

  // Bias table, flip engine, walker and maintenance engine. Walk steps run
  // through the pipeline, which reads the bias of every operation in S1.
  au_bias #(
      .Cfg(Cfg)
  ) u_bias (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (csr),
      .init_done_o          (bias_init_done),
      .pipe_read_i          (bias_pipe_read),
      .pipe_granule_i       (bias_pipe_granule),
      .pipe_device_o        (bias_pipe_device),
      .pipe_blocked_o       (bias_pipe_blocked),
      .query_valid_i        (bias_query_valid),
      .query_ready_o        (bias_query_ready),
      .query_granule_i      (bias_query),
      .answer_valid_o       (bias_answer_valid),
      .answer_device_o      (bias_answer_device),
      .home_lookup_valid_i  (bias_lookup_valid),
      .home_lookup_granule_i(bias_lookup_granule),
      .home_lookup_caching_i(bias_lookup_caching),
      .home_lookup_hold_o   (bias_lookup_hold),
      .m2s_cancel_i         (m2s_flip_cancel),
      .home_lookup_valid_o  (home_lookup_answer_valid),
      .home_lookup_device_o (home_lookup_device),
      .home_lookup_flip_o   (home_lookup_flip),
      .home_flip_valid_i    (home_flip_valid),
      .home_flip_ready_o    (home_flip_ready),
      .home_flip_granule_i  (home_flip_granule),
      .home_stalled_i       (home_stalled),
      .flip_end_valid_o     (flip_end_valid),
      .flip_end_granule_o   (flip_end_granule),
      .granule_wake_o       (granule_wake),
      .flip_req_valid_i     (flip_req_valid),
      .flip_req_ready_o     (flip_req_ready),
      .flip_req_i           (flip_req),
      .flip_status_o        (flip_status),
      .block_valid_o        (block_valid),
      .block_base_o         (block_base),
      .block_mask_o         (block_mask),
      .mshr_in_granule_i    (mshr_in_granule),
      .evict_in_granule_i   (evict_in_granule),
      .home_in_granule_i    (home_in_granule),
      .home_pending_i       (home_pending),
      .walk_req_valid_o     (walk_req_valid[0]),
      .walk_req_ready_i     (walk_req_ready[0]),
      .walk_req_o           (walk_req[0]),
      .walk_done_i          (walk_done[0]),
      .recall_valid_o       (recall_valid),
      .recall_ready_i       (recall_ready),
      .recall_o             (recall),
      .recall_go_valid_i    (recall_go_valid),
      .recall_go_i          (recall_go),
      .err_valid_o          (bias_err_valid),
      .err_o                (bias_err)
  );

  au_maint u_maint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (maint_cmd_valid),
      .cmd_ready_o     (maint_cmd_ready),
      .cmd_i           (maint_cmd),
      .status_o        (maint_status),
      .walk_req_valid_o(walk_req_valid[1]),
      .walk_req_ready_i(walk_req_ready[1]),
      .walk_req_o      (walk_req[1]),
      .walk_done_i     (walk_done[1])
  );

  au_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (walk_req_valid),
      .req_ready_o     (walk_req_ready),
      .req_i           (walk_req),
      .done_o          (walk_done),
      .busy_o          (),
      .walk_op_valid_o (walk_op_valid),
      .walk_op_ready_i (walk_op_ready),
      .walk_op_o       (walk_op),
      .walk_range_o    (walk_range),
      .walk_hold_o     (walk_hold),
      .walk_hold_addr_o(walk_hold_addr),
      .walk_claims_o   (walk_claims),
      .walk_ranks_o    (walk_ranks),
      .result_valid_i  (result_valid),
      .result_i        (result),
      .wb_valid_i      (walk_wb_valid),
      .wb_addr_i       (walk_wb_addr),
      .release_valid_i (evict_release_valid),
      .release_addr_i  (evict_release_addr),
      .stats_clear_i   (walk_stats_clear),
      .stats_o         (walk_stats)
  );

  // Device-memory home
  au_dm_home #(
      .Cfg(Cfg)
  ) u_dm_home (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_i          (init_done),
      .cfg_i                (csr),
      .m2s_req_valid_i      (m2s_req_valid_i),
      .m2s_req_i            (m2s_req_i),
      .m2s_req_credit_o     (m2s_req_credit_o),
      .m2s_rwd_valid_i      (m2s_rwd_valid_i),
      .m2s_rwd_i            (m2s_rwd_i),
      .m2s_rwd_credit_o     (m2s_rwd_credit_o),
      .s2m_ndr_valid_o      (s2m_ndr_valid_o),
      .s2m_ndr_o            (s2m_ndr_o),
      .s2m_ndr_credit_i     (s2m_ndr_credit_i),
      .s2m_drs_valid_o      (s2m_drs_valid_o),
      .s2m_drs_o            (s2m_drs_o),
      .s2m_drs_credit_i     (s2m_drs_credit_i),
      .home_lookup_valid_o  (bias_lookup_valid),
      .home_lookup_granule_o(bias_lookup_granule),
      .home_lookup_caching_o(bias_lookup_caching),
      .home_lookup_hold_i   (bias_lookup_hold),
      .home_lookup_valid_i  (home_lookup_answer_valid),
      .home_lookup_device_i (home_lookup_device),
      .home_lookup_flip_i   (home_lookup_flip),
      .home_flip_valid_o    (home_flip_valid),
      .home_flip_granule_o  (home_flip_granule),
      .home_flip_ready_i    (home_flip_ready),
      .flip_end_valid_i     (flip_end_valid),
      .flip_end_granule_i   (flip_end_granule),
      .host_op_valid_o      (home_op_valid),
      .host_op_ready_i      (home_op_ready),
      .host_op_o            (home_op),
      .result_valid_i       (result_valid),
      .result_i             (result),
      .host_line_valid_i    (host_line_valid),
      .host_line_i          (host_line),
      .lookup_addr_i        (home_lookup_addr),
      .lookup_tracker_i     (home_lookup_tracker),
      .lookup_hit_o         (home_lookup_hit),
      .lookup_write_hit_o   (home_lookup_write_hit),
      .release_valid_o      (home_release_valid),
      .release_addr_o       (home_release_addr),
      .block_valid_i        (block_valid),
      .block_base_i         (block_base),
      .block_mask_i         (block_mask),
      .in_granule_o         (home_in_granule),
      .m2s_cancel_o         (m2s_flip_cancel),
      .pending_in_granule_o (home_pending),
      .intake_stalled_o     (home_stalled),
      .mem_rd_req_valid_o   (home_rd_req_valid),
      .mem_rd_req_ready_i   (home_rd_req_ready),
      .mem_rd_req_o         (home_rd_req),
      .mem_wr_req_valid_o   (home_wr_req_valid),
      .mem_wr_req_ready_i   (home_wr_req_ready),
      .mem_wr_req_o         (home_wr_req),
      .mem_rd_rsp_valid_i   (home_rd_rsp_valid),
      .mem_rd_rsp_ready_o   (home_rd_rsp_ready),
      .mem_rd_rsp_i         (home_rd_rsp),
      .mem_wr_rsp_valid_i   (home_wr_rsp_valid),
      .mem_wr_rsp_ready_o   (home_wr_rsp_ready),
      .mem_wr_rsp_i         (home_wr_rsp),
      .err_valid_o          (dm_home_err_valid),
      .err_o                (dm_home_err)
  );

  // Join the cache-path clients. Device-memory-direct reads and writes use
  // the MSHR and eviction clients, so the direct client stays idle.
  always_comb begin
    cache_req_valid = '0;
    cache_req = '0;
    cache_rd_rsp_ready = '1;
    cache_wr_rsp_ready = '1;
    cache_req_valid[au_mem_pkg::MemClientMshr] = mshr_mem_req_valid;
    cache_req[au_mem_pkg::MemClientMshr] = mshr_mem_req;
    cache_rd_rsp_ready[au_mem_pkg::MemClientMshr] = mshr_mem_rsp_ready;
    cache_req_valid[au_mem_pkg::MemClientEvict] = evict_mem_req_valid;
    cache_req[au_mem_pkg::MemClientEvict] = evict_mem_req;
    cache_wr_rsp_ready[au_mem_pkg::MemClientEvict] = evict_mem_rsp_ready;
  end

  // Join the host-path clients, the home's reads and writes
  always_comb begin
    host_req_valid = '0;
    host_req = '0;
    host_rd_rsp_ready = '1;
    host_wr_rsp_ready = '1;
    host_req_valid[au_mem_pkg::MemClientHostRead] = home_rd_req_valid;
    host_req[au_mem_pkg::MemClientHostRead] = home_rd_req;
    host_rd_rsp_ready[au_mem_pkg::MemClientHostRead] = home_rd_rsp_ready;
    host_req_valid[au_mem_pkg::MemClientHostWrite] = home_wr_req_valid;
    host_req[au_mem_pkg::MemClientHostWrite] = home_wr_req;
    host_wr_rsp_ready[au_mem_pkg::MemClientHostWrite] = home_wr_rsp_ready;
  end

  assign home_rd_req_ready   = host_client_ready[au_mem_pkg::MemClientHostRead];
  assign home_wr_req_ready   = host_client_ready[au_mem_pkg::MemClientHostWrite];
  assign home_rd_rsp_valid   = host_rd_rsp_valid[au_mem_pkg::MemClientHostRead];
  assign home_wr_rsp_valid   = host_wr_rsp_valid[au_mem_pkg::MemClientHostWrite];

  assign mshr_mem_req_ready  = cache_client_ready[au_mem_pkg::MemClientMshr];
  assign mshr_mem_rsp_valid  = cache_rd_rsp_valid[au_mem_pkg::MemClientMshr];
  assign evict_mem_req_ready = cache_client_ready[au_mem_pkg::MemClientEvict];
  assign evict_mem_rsp_valid = cache_wr_rsp_valid[au_mem_pkg::MemClientEvict];

  au_mem_port #(
      .Cfg(Cfg)
  ) u_mem_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (csr),
      .cache_req_valid_i   (cache_req_valid),
      .cache_req_ready_o   (cache_client_ready),
      .cache_req_i         (cache_req),
      .cache_rd_rsp_valid_o(cache_rd_rsp_valid),
      .cache_rd_rsp_ready_i(cache_rd_rsp_ready),
      .cache_rd_rsp_o      (cache_rd_rsp),
      .cache_wr_rsp_valid_o(cache_wr_rsp_valid),
      .cache_wr_rsp_ready_i(cache_wr_rsp_ready),
      .cache_wr_rsp_o      (cache_wr_rsp),
      .host_req_valid_i    (host_req_valid),
      .host_req_ready_o    (host_client_ready),
      .host_req_i          (host_req),
      .host_rd_rsp_valid_o (host_rd_rsp_valid),
      .host_rd_rsp_ready_i (host_rd_rsp_ready),
      .host_rd_rsp_o       (home_rd_rsp),
      .host_wr_rsp_valid_o (host_wr_rsp_valid),
      .host_wr_rsp_ready_i (host_wr_rsp_ready),
      .host_wr_rsp_o       (home_wr_rsp),
      .m_cache_awvalid_o   (m_cache_awvalid_o),
      .m_cache_awready_i   (m_cache_awready_i),
      .m_cache_awid_o      (m_cache_awid_o),
      .m_cache_awaddr_o    (m_cache_awaddr_o),
      .m_cache_awlen_o     (m_cache_awlen_o),
      .m_cache_awsize_o    (m_cache_awsize_o),
      .m_cache_awburst_o   (m_cache_awburst_o),
      .m_cache_awuser_o    (m_cache_awuser_o),
      .m_cache_wvalid_o    (m_cache_wvalid_o),
      .m_cache_wready_i    (m_cache_wready_i),
      .m_cache_wdata_o     (m_cache_wdata_o),
      .m_cache_wstrb_o     (m_cache_wstrb_o),
      .m_cache_wlast_o     (m_cache_wlast_o),
      .m_cache_wuser_o     (m_cache_wuser_o),
      .m_cache_bvalid_i    (m_cache_bvalid_i),
      .m_cache_bready_o    (m_cache_bready_o),
      .m_cache_bid_i       (m_cache_bid_i),
      .m_cache_bresp_i     (m_cache_bresp_i),
      .m_cache_arvalid_o   (m_cache_arvalid_o),
      .m_cache_arready_i   (m_cache_arready_i),
      .m_cache_arid_o      (m_cache_arid_o),
      .m_cache_araddr_o    (m_cache_araddr_o),
      .m_cache_arlen_o     (m_cache_arlen_o),
      .m_cache_arsize_o    (m_cache_arsize_o),
      .m_cache_arburst_o   (m_cache_arburst_o),
      .m_cache_rvalid_i    (m_cache_rvalid_i),
      .m_cache_rready_o    (m_cache_rready_o),
      .m_cache_rid_i       (m_cache_rid_i),
      .m_cache_rdata_i     (m_cache_rdata_i),
      .m_cache_rresp_i     (m_cache_rresp_i),
      .m_cache_rlast_i     (m_cache_rlast_i),
      .m_cache_ruser_i     (m_cache_ruser_i),
      .m_host_awvalid_o    (m_host_awvalid_o),
      .m_host_awready_i    (m_host_awready_i),
      .m_host_awid_o       (m_host_awid_o),
      .m_host_awaddr_o     (m_host_awaddr_o),
      .m_host_awlen_o      (m_host_awlen_o),
      .m_host_awsize_o     (m_host_awsize_o),
      .m_host_awburst_o    (m_host_awburst_o),
      .m_host_awuser_o     (m_host_awuser_o),
      .m_host_wvalid_o     (m_host_wvalid_o),
      .m_host_wready_i     (m_host_wready_i),
      .m_host_wdata_o      (m_host_wdata_o),
      .m_host_wstrb_o      (m_host_wstrb_o),
      .m_host_wlast_o      (m_host_wlast_o),
      .m_host_wuser_o      (m_host_wuser_o),
      .m_host_bvalid_i     (m_host_bvalid_i),
      .m_host_bready_o     (m_host_bready_o),
      .m_host_bid_i        (m_host_bid_i),
      .m_host_bresp_i      (m_host_bresp_i),
      .m_host_arvalid_o    (m_host_arvalid_o),
      .m_host_arready_i    (m_host_arready_i),
      .m_host_arid_o       (m_host_arid_o),
      .m_host_araddr_o     (m_host_araddr_o),
      .m_host_arlen_o      (m_host_arlen_o),
      .m_host_arsize_o     (m_host_arsize_o),
      .m_host_arburst_o    (m_host_arburst_o),
      .m_host_rvalid_i     (m_host_rvalid_i),
      .m_host_rready_o     (m_host_rready_o),
      .m_host_rid_i        (m_host_rid_i),
      .m_host_rdata_i      (m_host_rdata_i),
      .m_host_rresp_i      (m_host_rresp_i),
      .m_host_rlast_i      (m_host_rlast_i),
      .m_host_ruser_i      (m_host_ruser_i),
      .cache_err_valid_o   (mem_cache_err_valid),
      .cache_err_o         (mem_cache_err),
      .host_err_valid_o    (mem_host_err_valid),
      .host_err_o          (mem_host_err)
  );

  // Join the error events, one input per source
  always_comb begin
    err_valid = '0;
    err = '0;
    err_valid[ErrSrcTag] = tag_err_valid;
    err[ErrSrcTag] = tag_err;
    err_valid[ErrSrcArray] = array_err_valid;
    err[ErrSrcArray] = array_err;
    err_valid[ErrSrcMshr] = mshr_err_valid;
    err[ErrSrcMshr] = mshr_err;
    err_valid[ErrSrcEvict] = evict_err_valid;
    err[ErrSrcEvict] = evict_err;
    err_valid[ErrSrcHost] = host_err_valid;
    err[ErrSrcHost] = host_err;
    err_valid[ErrSrcSnoop] = snoop_err_valid;
    err[ErrSrcSnoop] = snoop_err;
    err_valid[ErrSrcBias] = bias_err_valid;
    err[ErrSrcBias] = bias_err;
    err_valid[ErrSrcDmHome] = dm_home_err_valid;
    err[ErrSrcDmHome] = dm_home_err;
    err_valid[ErrSrcMemCache] = mem_cache_err_valid;
    err[ErrSrcMemCache] = mem_cache_err;
    err_valid[ErrSrcMemHost] = mem_host_err_valid;
    err[ErrSrcMemHost] = mem_host_err;
  end

  // Register block
  au_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done),
      .pclk_i              (pclk_i),
      .presetn_i           (presetn_i),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .pready_o            (pready_o),
      .prdata_o            (prdata_o),
      .pslverr_o           (pslverr_o),
      .csr_o               (csr),
      .flip_req_valid_o    (flip_req_valid),
      .flip_req_ready_i    (flip_req_ready),
      .flip_req_o          (flip_req),
      .flip_status_i       (flip_status),
      .bias_query_valid_o  (bias_query_valid),
      .bias_query_ready_i  (bias_query_ready),
      .bias_query_o        (bias_query),
      .bias_answer_valid_i (bias_answer_valid),
      .bias_answer_device_i(bias_answer_device),
      .maint_cmd_valid_o   (maint_cmd_valid),
      .maint_cmd_ready_i   (maint_cmd_ready),
      .maint_cmd_o         (maint_cmd),
      .maint_status_i      (maint_status),
      .walk_stats_i        (walk_stats),
      .walk_stats_clear_o  (walk_stats_clear),
      .err_valid_i         (err_valid),
      .err_i               (err),
      .irq_o               (irq_o)
  );

endmodule
