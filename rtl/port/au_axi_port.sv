// Accelerator port

`include "au_assert.svh"

module au_axi_port
  import au_pkg::*;
  import au_axi_burst_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned PortIndex = 0,
    parameter int unsigned DoneSources = 3,
    localparam int unsigned PortData = Cfg.PortDataWidth,
    localparam int unsigned PortStrb = Cfg.PortDataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Write address
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [  AxiIdWidth-1:0] s_axi_awid_i,
    input  logic [AxiAddrWidth-1:0] s_axi_awaddr_i,
    input  logic [             7:0] s_axi_awlen_i,
    input  logic [             2:0] s_axi_awsize_i,
    input  logic [             1:0] s_axi_awburst_i,
    input  logic                    s_axi_awlock_i,
    input  logic [             3:0] s_axi_awcache_i,
    input  logic [             2:0] s_axi_awprot_i,

    // Write data
    input  logic                s_axi_wvalid_i,
    output logic                s_axi_wready_o,
    input  logic [PortData-1:0] s_axi_wdata_i,
    input  logic [PortStrb-1:0] s_axi_wstrb_i,
    input  logic                s_axi_wlast_i,

    // Write response
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [AxiIdWidth-1:0] s_axi_bid_o,
    output logic [           1:0] s_axi_bresp_o,

    // Read address
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    input  logic [  AxiIdWidth-1:0] s_axi_arid_i,
    input  logic [AxiAddrWidth-1:0] s_axi_araddr_i,
    input  logic [             7:0] s_axi_arlen_i,
    input  logic [             2:0] s_axi_arsize_i,
    input  logic [             1:0] s_axi_arburst_i,
    input  logic                    s_axi_arlock_i,
    input  logic [             3:0] s_axi_arcache_i,
    input  logic [             2:0] s_axi_arprot_i,

    // Read data
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [AxiIdWidth-1:0] s_axi_rid_o,
    output logic [  PortData-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,

    // Line operations
    output logic     op_valid_o,
    input  logic     op_ready_i,
    output line_op_t op_o,

    // Write buffer reads
    input  logic       pipe_wbuf_read_i,
    input  slot_t      pipe_wbuf_slot_i,
    output line_data_t pipe_wbuf_data_o,
    output line_mask_t pipe_wbuf_mask_o,
    input  logic       mshr_wbuf_read_i,
    output logic       mshr_wbuf_ready_o,
    input  slot_t      mshr_wbuf_slot_i,
    output line_data_t mshr_wbuf_data_o,
    output line_mask_t mshr_wbuf_mask_o,

    // Completions
    input logic                           read_return_valid_i,
    input read_return_t                   read_return_i,
    input logic         [DoneSources-1:0] write_done_valid_i,
    input write_done_t  [DoneSources-1:0] write_done_i
);

  localparam int unsigned RobIndexWidth = (Cfg.RobSlots > 1) ? $clog2(Cfg.RobSlots) : 1;
  localparam int unsigned EntryIndexWidth = (Cfg.WbufSlots > 1) ? $clog2(Cfg.WbufSlots) : 1;

  // Readies stay low until the cache is initialized
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= init_done_i;
    end
  end

  // Read side
  logic rob_spare_valid;
  logic [RobIndexWidth-1:0] rob_spare_slot;
  logic rob_alloc_valid;
  visit_t rob_alloc_visit;
  logic read_op_valid;
  logic read_op_ready;
  line_op_t read_op;

  au_axi_rd_req #(
      .PortIndex     (PortIndex),
      .SlotIndexWidth(RobIndexWidth),
      .DataWidth     (PortData)
  ) u_rd_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_q),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arcache_i(s_axi_arcache_i),
      .spare_valid_i  (rob_spare_valid),
      .spare_slot_i   (rob_spare_slot),
      .alloc_valid_o  (rob_alloc_valid),
      .alloc_visit_o  (rob_alloc_visit),
      .op_valid_o     (read_op_valid),
      .op_ready_i     (read_op_ready),
      .op_o           (read_op)
  );

  au_axi_rob #(
      .Slots    (Cfg.RobSlots),
      .DataWidth(PortData)
  ) u_rob (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .spare_valid_o      (rob_spare_valid),
      .spare_slot_o       (rob_spare_slot),
      .alloc_valid_i      (rob_alloc_valid),
      .alloc_visit_i      (rob_alloc_visit),
      .read_return_valid_i(read_return_valid_i),
      .read_return_i      (read_return_i),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .s_axi_rid_o        (s_axi_rid_o),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .s_axi_rlast_o      (s_axi_rlast_o)
  );

  // Write side
  logic entry_spare_valid;
  logic [EntryIndexWidth-1:0] entry_spare_index;
  logic entry_alloc_valid;
  logic entry_alloc_decerr;
  logic issue_valid;
  logic issue_count;
  logic issue_last;
  logic [EntryIndexWidth-1:0] issue_index;
  logic [DoneSources-1:0] done_valid;
  logic [DoneSources-1:0][EntryIndexWidth-1:0] done_index;
  logic [DoneSources-1:0] done_error;
  logic write_op_valid;
  logic write_op_ready;
  line_op_t write_op;

  au_axi_wr_data #(
      .PortIndex      (PortIndex),
      .Slots          (Cfg.WbufSlots),
      .DataWidth      (PortData),
      .EntryIndexWidth(EntryIndexWidth),
      .DoneSources    (DoneSources)
  ) u_wr_data (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_q),
      .s_axi_awvalid_i     (s_axi_awvalid_i),
      .s_axi_awready_o     (s_axi_awready_o),
      .s_axi_awid_i        (s_axi_awid_i),
      .s_axi_awaddr_i      (s_axi_awaddr_i),
      .s_axi_awlen_i       (s_axi_awlen_i),
      .s_axi_awsize_i      (s_axi_awsize_i),
      .s_axi_awburst_i     (s_axi_awburst_i),
      .s_axi_awcache_i     (s_axi_awcache_i),
      .s_axi_wvalid_i      (s_axi_wvalid_i),
      .s_axi_wready_o      (s_axi_wready_o),
      .s_axi_wdata_i       (s_axi_wdata_i),
      .s_axi_wstrb_i       (s_axi_wstrb_i),
      .s_axi_wlast_i       (s_axi_wlast_i),
      .entry_spare_valid_i (entry_spare_valid),
      .entry_spare_index_i (entry_spare_index),
      .entry_alloc_valid_o (entry_alloc_valid),
      .entry_alloc_decerr_o(entry_alloc_decerr),
      .issue_valid_o       (issue_valid),
      .issue_count_o       (issue_count),
      .issue_last_o        (issue_last),
      .issue_index_o       (issue_index),
      .done_valid_o        (done_valid),
      .done_index_o        (done_index),
      .done_error_o        (done_error),
      .op_valid_o          (write_op_valid),
      .op_ready_i          (write_op_ready),
      .op_o                (write_op),
      .pipe_wbuf_read_i    (pipe_wbuf_read_i),
      .pipe_wbuf_slot_i    (pipe_wbuf_slot_i),
      .pipe_wbuf_data_o    (pipe_wbuf_data_o),
      .pipe_wbuf_mask_o    (pipe_wbuf_mask_o),
      .mshr_wbuf_read_i    (mshr_wbuf_read_i),
      .mshr_wbuf_ready_o   (mshr_wbuf_ready_o),
      .mshr_wbuf_slot_i    (mshr_wbuf_slot_i),
      .mshr_wbuf_data_o    (mshr_wbuf_data_o),
      .mshr_wbuf_mask_o    (mshr_wbuf_mask_o),
      .write_done_valid_i  (write_done_valid_i),
      .write_done_i        (write_done_i)
  );

  au_axi_wr_resp #(
      .Entries    (Cfg.WbufSlots),
      .DoneSources(DoneSources)
  ) u_wr_resp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .spare_valid_o (entry_spare_valid),
      .spare_index_o (entry_spare_index),
      .alloc_valid_i (entry_alloc_valid),
      .alloc_id_i    (s_axi_awid_i),
      .alloc_decerr_i(entry_alloc_decerr),
      .issue_valid_i (issue_valid),
      .issue_count_i (issue_count),
      .issue_last_i  (issue_last),
      .issue_index_i (issue_index),
      .done_valid_i  (done_valid),
      .done_index_i  (done_index),
      .done_error_i  (done_error),
      .s_axi_bvalid_o(s_axi_bvalid_o),
      .s_axi_bready_i(s_axi_bready_i),
      .s_axi_bid_o   (s_axi_bid_o),
      .s_axi_bresp_o (s_axi_bresp_o)
  );

  // Alternate reads and writes; hold the choice until it is taken
  logic prefer_write_d, prefer_write_q;
  logic locked_d, locked_q;
  logic pick_write_d, pick_write_q;
  logic pick_write;

  always_comb begin
    if (locked_q) begin
      pick_write = pick_write_q;
    end else if (read_op_valid && write_op_valid) begin
      pick_write = prefer_write_q;
    end else begin
      pick_write = write_op_valid;
    end
  end

  assign op_valid_o = pick_write ? write_op_valid : read_op_valid;
  assign op_o = pick_write ? write_op : read_op;
  assign read_op_ready = op_ready_i && !pick_write;
  assign write_op_ready = op_ready_i && pick_write;

  always_comb begin
    prefer_write_d = prefer_write_q;
    if (op_valid_o && op_ready_i) begin
      prefer_write_d = !pick_write;
    end
    locked_d = op_valid_o && !op_ready_i;
    pick_write_d = pick_write;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
      locked_q <= 1'b0;
      pick_write_q <= 1'b0;
    end else begin
      prefer_write_q <= prefer_write_d;
      locked_q <= locked_d;
      pick_write_q <= pick_write_d;
    end
  end

  // Exclusive accesses run as normal ones and AxPROT has no effect
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awlock_i, s_axi_awprot_i, s_axi_arlock_i, s_axi_arprot_i};

  // Assertions
  `AU_ASSERT_INIT(port_width_supported, (PortData == 256) || (PortData == 512))
  `AU_ASSERT_INIT(port_index_fits, PortIndex < MaxPorts)
  `AU_ASSERT_KNOWN(handshake_known, {op_valid_o, s_axi_awready_o, s_axi_wready_o, s_axi_arready_o,
                                     s_axi_bvalid_o, s_axi_rvalid_o})
  `AU_ASSERT_STABLE_VALID(op_stable, op_valid_o, op_ready_i, op_o)
  `AU_ASSERT(no_ready_before_init,
             !init_done_i |=> !(s_axi_awready_o || s_axi_wready_o || s_axi_arready_o))
  `AU_ASSERT(op_port_matches, op_valid_o |-> (op_o.port == port_id_t'(PortIndex)))
  `AU_ASSERT_STABLE_VALID(aw_stable_in, s_axi_awvalid_i, s_axi_awready_o, {
                          s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i,
                          s_axi_awburst_i, s_axi_awcache_i})
  `AU_ASSERT_STABLE_VALID(w_stable_in, s_axi_wvalid_i, s_axi_wready_o, {
                          s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i})
  `AU_ASSERT_STABLE_VALID(ar_stable_in, s_axi_arvalid_i, s_axi_arready_o, {
                          s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i,
                          s_axi_arburst_i, s_axi_arcache_i})
  `AU_ASSERT(pipe_and_mshr_wbuf_conflict, pipe_wbuf_read_i |-> !mshr_wbuf_ready_o)

endmodule
