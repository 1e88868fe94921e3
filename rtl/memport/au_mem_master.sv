// AXI4 memory master

`include "au_assert.svh"

module au_mem_master
  import au_pkg::*;
  import au_mem_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned Clients = 1,
    parameter int unsigned ReadSlots = 16,
    parameter mem_master_e Master = MemMasterCache,
    localparam int unsigned MemData = Cfg.MemDataWidth,
    localparam int unsigned MemStrb = Cfg.MemDataWidth / 8,
    localparam int unsigned WriteSlots = Cfg.MemWriteSlots,
    localparam int unsigned WriteSlotWidth = (WriteSlots > 1) ? $clog2(WriteSlots) : 1
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t cfg_i,

    // Client requests, each held until taken
    input  logic     [Clients-1:0] req_valid_i,
    output logic     [Clients-1:0] req_ready_o,
    input  mem_req_t [Clients-1:0] req_i,
    input  logic     [Clients-1:0] req_blocked_i,

    // Write table
    input  logic                                  wr_alloc_ready_i,
    input  logic             [WriteSlotWidth-1:0] wr_alloc_slot_i,
    output logic                                  wr_alloc_valid_o,
    output mem_write_entry_t                      wr_alloc_o,
    output logic                                  wr_free_valid_o,
    output logic             [WriteSlotWidth-1:0] wr_free_slot_o,
    input  mem_write_entry_t [    WriteSlots-1:0] wr_entry_i,

    // Responses, routed by client
    output logic        [Clients-1:0] rd_rsp_valid_o,
    input  logic        [Clients-1:0] rd_rsp_ready_i,
    output mem_rd_rsp_t               rd_rsp_o,
    output logic        [Clients-1:0] wr_rsp_valid_o,
    input  logic        [Clients-1:0] wr_rsp_ready_i,
    output mem_wr_rsp_t               wr_rsp_o,

    // AXI4 master
    output logic                    m_awvalid_o,
    input  logic                    m_awready_i,
    output logic [  MemIdWidth-1:0] m_awid_o,
    output logic [AxiAddrWidth-1:0] m_awaddr_o,
    output logic [             7:0] m_awlen_o,
    output logic [             2:0] m_awsize_o,
    output logic [             1:0] m_awburst_o,
    output logic                    m_awuser_o,
    output logic                    m_wvalid_o,
    input  logic                    m_wready_i,
    output logic [     MemData-1:0] m_wdata_o,
    output logic [     MemStrb-1:0] m_wstrb_o,
    output logic                    m_wlast_o,
    output logic                    m_wuser_o,
    input  logic                    m_bvalid_i,
    output logic                    m_bready_o,
    input  logic [  MemIdWidth-1:0] m_bid_i,
    input  logic [             1:0] m_bresp_i,
    output logic                    m_arvalid_o,
    input  logic                    m_arready_i,
    output logic [  MemIdWidth-1:0] m_arid_o,
    output logic [AxiAddrWidth-1:0] m_araddr_o,
    output logic [             7:0] m_arlen_o,
    output logic [             2:0] m_arsize_o,
    output logic [             1:0] m_arburst_o,
    input  logic                    m_rvalid_i,
    output logic                    m_rready_o,
    input  logic [  MemIdWidth-1:0] m_rid_i,
    input  logic [     MemData-1:0] m_rdata_i,
    input  logic [             1:0] m_rresp_i,
    input  logic                    m_rlast_i,
    input  logic                    m_ruser_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned Beats = LineBits / MemData;
  localparam int unsigned BeatWidth = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned ClientIndexWidth = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned ReadSlotWidth = (ReadSlots > 1) ? $clog2(ReadSlots) : 1;
  localparam int unsigned RspDepth = 3;
  localparam int unsigned RspCountWidth = $clog2(RspDepth + 1);
  localparam int unsigned RspSumWidth = RspCountWidth + 1;
  localparam logic [2:0] BeatSize = 3'($clog2(MemStrb));
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    mem_addr_t             addr;
    logic                  poison;
  } addr_entry_t;

  typedef struct packed {
    logic       poison;
    line_mask_t mask;
    line_data_t data;
  } data_entry_t;

  typedef struct packed {
    mem_client_t     client;
    mem_client_tag_t tag;
  } read_slot_t;

  // Client pick
  logic [Clients-1:0] eligible;
  logic [Clients-1:0] grant;
  logic [ClientIndexWidth-1:0] grant_index;
  mem_req_t picked;
  logic take;
  logic take_read;
  logic take_write;

  // Read slots
  logic [ReadSlots-1:0] read_busy_d, read_busy_q;
  read_slot_t [ReadSlots-1:0] read_slot_q;
  logic [ReadSlots-1:0] read_error_q;
  logic [ReadSlots-1:0] read_poison_q;
  logic read_free_valid;
  logic [ReadSlotWidth-1:0] read_free_slot;

  // Address and data queues
  logic ar_push_ready;
  logic aw_push_ready;
  logic w_push_ready;
  addr_entry_t ar_head;
  addr_entry_t aw_head;
  data_entry_t w_head;
  logic w_head_valid;
  logic w_pop;
  logic [BeatWidth-1:0] w_beat_q;
  logic w_last_beat;

  // Out of reset
  logic active_q;

  // Read return
  logic r_fire;
  logic [ReadSlotWidth-1:0] r_slot;
  logic r_error;
  logic r_done_valid_q;
  logic [ReadSlotWidth-1:0] r_done_slot_q;
  logic [MemData-1:0] r_done_data_q;
  logic r_done_error_q;
  logic r_done_poison_q;
  line_data_t r_line;
  logic [RspCountWidth-1:0] rd_rsp_count;
  logic rd_rsp_push_ready;
  logic rd_rsp_head_valid;
  mem_rd_rsp_t rd_rsp_push;

  // Write return
  logic b_fire;
  logic [WriteSlotWidth-1:0] b_slot;
  logic b_error;
  logic wr_rsp_push_ready;
  logic wr_rsp_head_valid;
  mem_wr_rsp_t wr_rsp_push;
  logic err_valid_q;
  err_event_t err_q;

  // Pick one client whose request can go now
  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      eligible[client] = req_valid_i[client] && !req_blocked_i[client] &&
          (req_i[client].write ? (wr_alloc_ready_i && aw_push_ready && w_push_ready) :
                                 (read_free_valid && ar_push_ready));
    end
  end

  au_rr_arb #(
      .Inputs(Clients)
  ) u_client_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .advance_i    (take),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign take = |eligible;
  assign picked = req_i[grant_index];
  assign take_read = take && !picked.write;
  assign take_write = take && picked.write;
  assign req_ready_o = grant;

  // Enter a write in the write table
  assign wr_alloc_valid_o = take_write;
  always_comb begin
    wr_alloc_o = '0;
    wr_alloc_o.master = Master;
    wr_alloc_o.client = mem_client_t'(grant_index);
    wr_alloc_o.tag = picked.tag;
    wr_alloc_o.addr = picked.addr;
  end

  // Allocate the lowest free read slot
  au_prio_enc #(
      .Width(ReadSlots)
  ) u_read_free_enc (
      .request_i(~read_busy_q),
      .valid_o  (read_free_valid),
      .index_o  (read_free_slot)
  );

  always_comb begin
    read_busy_d = read_busy_q;
    if (r_done_valid_q) begin
      read_busy_d[r_done_slot_q] = 1'b0;
    end
    if (take_read) begin
      read_busy_d[read_free_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
    end else begin
      read_busy_q <= read_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_read) begin
      read_slot_q[read_free_slot] <= '{client: mem_client_t'(grant_index), tag: picked.tag};
    end
  end

  // Queue AR, AW and W
  au_fifo #(
      .T    (addr_entry_t),
      .Depth(2)
  ) u_ar_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(take_read),
      .push_ready_o(ar_push_ready),
      .push_data_i(
      '{id: MemIdWidth'(read_free_slot), addr: memory_address(picked.addr, cfg_i), poison: 1'b0}
      ),
      .pop_valid_o(m_arvalid_o),
      .pop_ready_i(m_arready_i),
      .pop_data_o(ar_head),
      .count_o()
  );

  au_fifo #(
      .T    (addr_entry_t),
      .Depth(2)
  ) u_aw_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(take_write),
      .push_ready_o(aw_push_ready),
      .push_data_i(
      '{
          id: MemIdWidth'(wr_alloc_slot_i),
          addr: memory_address(picked.addr, cfg_i),
          poison: picked.poison
      }
      ),
      .pop_valid_o(m_awvalid_o),
      .pop_ready_i(m_awready_i),
      .pop_data_o(aw_head),
      .count_o()
  );

  au_fifo #(
      .T    (data_entry_t),
      .Depth(2)
  ) u_w_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(take_write),
      .push_ready_o(w_push_ready),
      .push_data_i ('{poison: picked.poison, mask: picked.mask, data: picked.data}),
      .pop_valid_o (w_head_valid),
      .pop_ready_i (w_pop),
      .pop_data_o  (w_head),
      .count_o     ()
  );

  assign m_arid_o = ar_head.id;
  assign m_araddr_o = ar_head.addr;
  assign m_arlen_o = 8'(Beats - 1);
  assign m_arsize_o = BeatSize;
  assign m_arburst_o = BurstIncr;

  assign m_awid_o = aw_head.id;
  assign m_awaddr_o = aw_head.addr;
  assign m_awlen_o = 8'(Beats - 1);
  assign m_awsize_o = BeatSize;
  assign m_awburst_o = BurstIncr;
  assign m_awuser_o = aw_head.poison;

  // Send the line as one or two W beats
  assign w_last_beat = (w_beat_q == BeatWidth'(Beats - 1));
  assign m_wvalid_o = w_head_valid;
  assign m_wdata_o = w_head.data[w_beat_q*MemData+:MemData];
  assign m_wstrb_o = w_head.mask[w_beat_q*MemStrb+:MemStrb];
  assign m_wlast_o = w_last_beat;
  assign m_wuser_o = w_head.poison;
  assign w_pop = m_wvalid_o && m_wready_i && w_last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (m_wvalid_o && m_wready_i) begin
      w_beat_q <= w_last_beat ? '0 : w_beat_q + 1'b1;
    end
  end

  // Take no R or B before the first cycle out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Take R beats while the response queue has room for the line in flight
  assign m_rready_o = active_q && ((RspSumWidth'(rd_rsp_count) + RspSumWidth'(r_done_valid_q)) <
                                   RspSumWidth'(RspDepth));
  assign r_fire = m_rvalid_i && m_rready_o;
  assign r_slot = ReadSlotWidth'(m_rid_i);
  assign r_error = (m_rresp_i == RespSlvErr) || (m_rresp_i == RespDecErr);

  // Collect error and poison over the beats of a line
  always_ff @(posedge clk_i) begin
    if (take_read) begin
      read_error_q[read_free_slot]  <= 1'b0;
      read_poison_q[read_free_slot] <= 1'b0;
    end
    if (r_fire && !m_rlast_i) begin
      read_error_q[r_slot]  <= read_error_q[r_slot] || r_error;
      read_poison_q[r_slot] <= read_poison_q[r_slot] || m_ruser_i;
    end
  end

  // Register the last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_done_valid_q <= 1'b0;
    end else begin
      r_done_valid_q <= r_fire && m_rlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire && m_rlast_i) begin
      r_done_slot_q   <= r_slot;
      r_done_data_q   <= m_rdata_i;
      r_done_error_q  <= r_error || ((Beats > 1) && read_error_q[r_slot]);
      r_done_poison_q <= m_ruser_i || ((Beats > 1) && read_poison_q[r_slot]);
    end
  end

  // Keep the first half of a two-beat line until the last beat
  if (Beats > 1) begin : g_first_beat
    logic [MemData-1:0] first_data;

    au_ram_1r1w #(
        .Depth(ReadSlots),
        .Width(MemData)
    ) u_first_beat (
        .clk_i  (clk_i),
        .write_i(r_fire && !m_rlast_i),
        .waddr_i(r_slot),
        .wdata_i(m_rdata_i),
        .wmask_i('1),
        .read_i (r_fire && m_rlast_i),
        .raddr_i(r_slot),
        .rdata_o(first_data)
    );

    assign r_line = {r_done_data_q, first_data};
  end else begin : g_one_beat
    assign r_line = r_done_data_q;
  end

  // Queue the line for its client
  always_comb begin
    rd_rsp_push = '0;
    rd_rsp_push.client = read_slot_q[r_done_slot_q].client;
    rd_rsp_push.tag = read_slot_q[r_done_slot_q].tag;
    rd_rsp_push.error = r_done_error_q;
    rd_rsp_push.poison = r_done_poison_q;
    rd_rsp_push.data = r_line;
  end

  au_fifo #(
      .T    (mem_rd_rsp_t),
      .Depth(RspDepth)
  ) u_rd_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(r_done_valid_q),
      .push_ready_o(rd_rsp_push_ready),
      .push_data_i (rd_rsp_push),
      .pop_valid_o (rd_rsp_head_valid),
      .pop_ready_i (rd_rsp_ready_i[ClientIndexWidth'(rd_rsp_o.client)]),
      .pop_data_o  (rd_rsp_o),
      .count_o     (rd_rsp_count)
  );

  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      rd_rsp_valid_o[client] = rd_rsp_head_valid && (rd_rsp_o.client == mem_client_t'(client));
    end
  end

  // Take B, release the write table slot and report the write
  assign m_bready_o = active_q && wr_rsp_push_ready;
  assign b_fire = m_bvalid_i && m_bready_o;
  assign b_slot = WriteSlotWidth'(m_bid_i);
  assign b_error = (m_bresp_i == RespSlvErr) || (m_bresp_i == RespDecErr);
  assign wr_free_valid_o = b_fire;
  assign wr_free_slot_o = b_slot;

  always_comb begin
    wr_rsp_push = '0;
    wr_rsp_push.client = wr_entry_i[b_slot].client;
    wr_rsp_push.tag = wr_entry_i[b_slot].tag;
    wr_rsp_push.error = b_error;
  end

  au_fifo #(
      .T    (mem_wr_rsp_t),
      .Depth(2)
  ) u_wr_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_fire),
      .push_ready_o(wr_rsp_push_ready),
      .push_data_i (wr_rsp_push),
      .pop_valid_o (wr_rsp_head_valid),
      .pop_ready_i (wr_rsp_ready_i[ClientIndexWidth'(wr_rsp_o.client)]),
      .pop_data_o  (wr_rsp_o),
      .count_o     ()
  );

  always_comb begin
    for (int client = 0; client < Clients; client++) begin
      wr_rsp_valid_o[client] = wr_rsp_head_valid && (wr_rsp_o.client == mem_client_t'(client));
    end
  end

  // Log a failed write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= b_fire && b_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire && b_error) begin
      err_q.cls  <= ErrMemory;
      err_q.addr <= wr_entry_i[b_slot].addr;
      err_q.info <= {13'd0, 1'b1, m_bresp_i};
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Assertions
  `AU_ASSERT_INIT(beats_supported, (Beats == 1) || (Beats == 2))
  `AU_ASSERT_INIT(clients_supported, (Clients >= 1) && (Clients <= MemMaxClients))
  `AU_ASSERT_INIT(ids_fit, (ReadSlots <= 256) && (WriteSlots <= 256))
  `AU_ASSERT_KNOWN(request_valid_known, req_valid_i)
  `AU_ASSERT_KNOWN(axi_valid_known, {m_awvalid_o, m_wvalid_o, m_arvalid_o, m_bready_o, m_rready_o})
  `AU_ASSERT_KNOWN(axi_input_known, {m_awready_i, m_wready_i, m_arready_i, m_bvalid_i, m_rvalid_i})
  `AU_ASSERT_ONEHOT0(grant_onehot0, req_ready_o)
  `AU_ASSERT_STABLE_VALID(ar_stable, m_arvalid_o, m_arready_i, {m_arid_o, m_araddr_o})
  `AU_ASSERT_STABLE_VALID(aw_stable, m_awvalid_o, m_awready_i, {m_awid_o, m_awaddr_o, m_awuser_o})
  `AU_ASSERT_STABLE_VALID(w_stable, m_wvalid_o, m_wready_i, {m_wdata_o, m_wstrb_o, m_wlast_o})
  `AU_ASSERT(r_id_outstanding, r_fire |-> ((32'(m_rid_i) < ReadSlots) && read_busy_q[r_slot]))
  `AU_ASSERT(b_id_outstanding, b_fire |-> (32'(m_bid_i) < WriteSlots))
  `AU_ASSERT(b_own_write, b_fire |-> (wr_entry_i[b_slot].master == Master))
  `AU_ASSERT(read_slot_free_on_take, take_read |-> !read_busy_q[read_free_slot])
  `AU_ASSERT(response_room, r_done_valid_q |-> rd_rsp_push_ready)
  `AU_ASSERT(grant_eligible, (req_ready_o & ~req_valid_i) == '0)
  `AU_ASSERT(write_needs_slot, take_write |-> wr_alloc_ready_i)

endmodule
