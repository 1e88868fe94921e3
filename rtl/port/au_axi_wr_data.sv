// Write address and data channels and write buffer

`include "au_assert.svh"

module au_axi_wr_data
  import au_pkg::*;
  import au_axi_burst_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned Slots = 64,
    parameter int unsigned DataWidth = 512,
    parameter int unsigned EntryIndexWidth = 6,
    parameter int unsigned DoneSources = 3,
    localparam int unsigned StrbWidth = DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Write address channel
    input  logic                       s_axi_awvalid_i,
    output logic                       s_axi_awready_o,
    input  axi_id_t                    s_axi_awid_i,
    input  logic    [AxiAddrWidth-1:0] s_axi_awaddr_i,
    input  logic    [             7:0] s_axi_awlen_i,
    input  logic    [             2:0] s_axi_awsize_i,
    input  logic    [             1:0] s_axi_awburst_i,
    input  logic    [             3:0] s_axi_awcache_i,

    // Write data channel
    input  logic                 s_axi_wvalid_i,
    output logic                 s_axi_wready_o,
    input  logic [DataWidth-1:0] s_axi_wdata_i,
    input  logic [StrbWidth-1:0] s_axi_wstrb_i,
    input  logic                 s_axi_wlast_i,

    // Response entries
    input  logic                                            entry_spare_valid_i,
    input  logic [EntryIndexWidth-1:0]                      entry_spare_index_i,
    output logic                                            entry_alloc_valid_o,
    output logic                                            entry_alloc_decerr_o,
    output logic                                            issue_valid_o,
    output logic                                            issue_count_o,
    output logic                                            issue_last_o,
    output logic [EntryIndexWidth-1:0]                      issue_index_o,
    output logic [    DoneSources-1:0]                      done_valid_o,
    output logic [    DoneSources-1:0][EntryIndexWidth-1:0] done_index_o,
    output logic [    DoneSources-1:0]                      done_error_o,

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

    // Line completions
    input logic        [DoneSources-1:0] write_done_valid_i,
    input write_done_t [DoneSources-1:0] write_done_i
);

  localparam int unsigned SlotIndexWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned Chunks = LineBytes / StrbWidth;
  localparam int unsigned ChunkWidth = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned AddressQueueDepth = 4;
  localparam int unsigned OpQueueDepth = 4;

  typedef logic [SlotIndexWidth-1:0] index_t;
  typedef logic [EntryIndexWidth-1:0] entry_t;

  typedef struct packed {
    burst_t burst;
    entry_t entry;
  } address_t;

  // Address queue
  address_t aw_push;
  address_t aw_head;
  logic aw_push_ready;
  logic aw_head_valid;
  logic aw_pop;
  logic aw_fire;

  // Merge progress of the head burst
  logic started_d, started_q;
  line_addr_t line_d, line_q;
  offset_t offset_d, offset_q;
  beat_count_t burst_left_d, burst_left_q;
  beat_count_t visit_left_d, visit_left_q;
  index_t slot_d, slot_q;
  line_mask_t gathered_d, gathered_q;

  // Current beat
  burst_t current;
  logic new_visit;
  beat_count_t visit_left;
  index_t beat_slot;
  logic w_fire;
  logic visit_end;
  logic burst_end;
  logic [ChunkWidth-1:0] chunk;
  line_mask_t strobe_bytes;
  line_mask_t write_bytes;
  line_mask_t gathered;
  line_data_t write_data;
  line_data_t write_bits;

  // Write buffer slots
  logic [Slots-1:0] busy_d, busy_q;
  entry_t [Slots-1:0] slot_entry_q;
  logic spare_valid_d, spare_valid_q;
  index_t spare_slot_d, spare_slot_q;
  logic free_found;
  index_t free_index;

  // Operation queue
  logic op_push;
  logic op_push_ready;
  line_op_t op_push_data;

  // Completions registered on the way in
  logic [DoneSources-1:0] done_valid_q;
  index_t [DoneSources-1:0] done_slot_q;
  logic [DoneSources-1:0] done_error_q;

  // Shared read port
  logic wbuf_read;
  index_t wbuf_read_slot;
  line_data_t wbuf_rdata;
  line_mask_t wbuf_rmask;

  // Queue decoded addresses
  assign aw_push.burst = decode_burst(
      s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i, s_axi_awcache_i
  );
  assign aw_push.entry = entry_spare_index_i;
  assign s_axi_awready_o = enable_i && aw_push_ready && entry_spare_valid_i;
  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;

  assign entry_alloc_valid_o = aw_fire;
  assign entry_alloc_decerr_o = aw_push.burst.decerr;

  au_fifo #(
      .T    (address_t),
      .Depth(AddressQueueDepth)
  ) u_address_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_fire),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_push),
      .pop_valid_o (aw_head_valid),
      .pop_ready_i (aw_pop),
      .pop_data_o  (aw_head),
      .count_o     ()
  );

  // Resume the head burst where the last beat left it
  always_comb begin
    current = aw_head.burst;
    if (started_q) begin
      current.line   = line_q;
      current.offset = offset_q;
      current.beats  = burst_left_q;
    end
  end

  assign new_visit = !started_q || (visit_left_q == '0);
  assign visit_left = new_visit ? visit_beats(current) : visit_left_q;
  assign beat_slot = new_visit ? spare_slot_q : slot_q;

  // Take a beat once its address is known and a slot is ready
  assign s_axi_wready_o = enable_i && aw_head_valid && op_push_ready &&
      (!new_visit || current.decerr || spare_valid_q);
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign visit_end = visit_left == beat_count_t'(1);
  assign burst_end = current.beats == beat_count_t'(1);
  assign aw_pop = w_fire && burst_end;

  // Place the beat in its line
  assign chunk = (Chunks > 1) ? ChunkWidth'(current.offset >> $clog2(StrbWidth)) : '0;

  always_comb begin
    strobe_bytes = '0;
    strobe_bytes[32'(chunk)*StrbWidth+:StrbWidth] = s_axi_wstrb_i;
    write_bytes = strobe_bytes & beat_bytes(current.offset, current.size);
    gathered = (new_visit ? '0 : gathered_q) | write_bytes;
    write_data = {Chunks{s_axi_wdata_i}};
    for (int unsigned index = 0; index < LineBytes; index++) begin
      write_bits[8*index+:8] = {8{write_bytes[index]}};
    end
  end

  // Advance through the burst
  always_comb begin
    started_d = started_q;
    line_d = line_q;
    offset_d = offset_q;
    burst_left_d = burst_left_q;
    visit_left_d = visit_left_q;
    slot_d = slot_q;
    gathered_d = gathered_q;

    if (w_fire) begin
      started_d = !burst_end;
      line_d = visit_end ? next_line(current) : current.line;
      offset_d = visit_end ? '0 :
          next_offset(current.offset, current.size, current.fixed, current.wrap_mask);
      burst_left_d = current.beats - beat_count_t'(1);
      visit_left_d = visit_left - beat_count_t'(1);
      slot_d = beat_slot;
      gathered_d = gathered;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      visit_left_q <= '0;
    end else begin
      started_q <= started_d;
      visit_left_q <= visit_left_d;
    end
  end

  // Progress payload, qualified by started_q
  always_ff @(posedge clk_i) begin
    line_q <= line_d;
    offset_q <= offset_d;
    burst_left_q <= burst_left_d;
    slot_q <= slot_d;
    gathered_q <= gathered_d;
  end

  // Queue the line operation once its last beat is in
  assign op_push = w_fire && visit_end && !current.decerr;
  assign op_push_data.write = 1'b1;
  assign op_push_data.full = &gathered;
  assign op_push_data.policy = current.policy;
  assign op_push_data.addr = current.line;
  assign op_push_data.port = port_id_t'(PortIndex);
  assign op_push_data.slot = slot_t'(beat_slot);

  au_fifo #(
      .T    (line_op_t),
      .Depth(OpQueueDepth)
  ) u_op_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(op_push),
      .push_ready_o(op_push_ready),
      .push_data_i (op_push_data),
      .pop_valid_o (op_valid_o),
      .pop_ready_i (op_ready_i),
      .pop_data_o  (op_o),
      .count_o     ()
  );

  // Tell the response tracker about issued lines
  assign issue_valid_o = w_fire && (visit_end || burst_end);
  assign issue_count_o = op_push;
  assign issue_last_o  = burst_end;
  assign issue_index_o = aw_head.entry;

  // Pick the next spare slot
  au_prio_enc #(
      .Width(Slots)
  ) u_free_enc (
      .request_i(~busy_q),
      .valid_o  (free_found),
      .index_o  (free_index)
  );

  always_comb begin
    logic take_spare;

    take_spare = w_fire && new_visit && !current.decerr;
    spare_valid_d = spare_valid_q;
    spare_slot_d = spare_slot_q;
    busy_d = busy_q;
    if (!spare_valid_q || take_spare) begin
      spare_valid_d = free_found;
      spare_slot_d  = free_index;
      if (free_found) begin
        busy_d[free_index] = 1'b1;
      end
    end

    // Release slots whose line has completed
    for (int unsigned source = 0; source < DoneSources; source++) begin
      if (done_valid_q[source]) begin
        busy_d[done_slot_q[source]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      spare_valid_q <= 1'b0;
      spare_slot_q <= '0;
    end else begin
      busy_q <= busy_d;
      spare_valid_q <= spare_valid_d;
      spare_slot_q <= spare_slot_d;
    end
  end

  // Owning burst per slot, qualified by busy_q
  always_ff @(posedge clk_i) begin
    if (w_fire && new_visit && !current.decerr) begin
      slot_entry_q[spare_slot_q] <= aw_head.entry;
    end
  end

  // Take completions a cycle late, so that the slot lookup and the response
  // table update start at flops. A completion comes straight from the tag
  // pipeline's decision in S3, and the lookup and count behind it do not fit
  // in the same cycle with 64 bursts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
    end else begin
      done_valid_q <= write_done_valid_i;
    end
  end

  // Completion payload, qualified by done_valid_q
  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < DoneSources; source++) begin
      done_slot_q[source]  <= index_t'(write_done_i[source].slot);
      done_error_q[source] <= write_done_i[source].error;
    end
  end

  // Route completions to their bursts
  for (genvar source = 0; source < DoneSources; source++) begin : g_done
    assign done_valid_o[source] = done_valid_q[source];
    assign done_index_o[source] = slot_entry_q[done_slot_q[source]];
    assign done_error_o[source] = done_error_q[source];
  end

  // Line data and byte mask
  au_ram_1r1w #(
      .Depth(Slots),
      .Width(LineBits)
  ) u_data_ram (
      .clk_i  (clk_i),
      .write_i(w_fire && !current.decerr),
      .waddr_i(beat_slot),
      .wdata_i(write_data),
      .wmask_i(write_bits),
      .read_i (wbuf_read),
      .raddr_i(wbuf_read_slot),
      .rdata_o(wbuf_rdata)
  );

  au_ram_1r1w #(
      .Depth(Slots),
      .Width(LineBytes)
  ) u_mask_ram (
      .clk_i  (clk_i),
      .write_i(w_fire && !current.decerr),
      .waddr_i(beat_slot),
      .wdata_i(gathered),
      .wmask_i('1),
      .read_i (wbuf_read),
      .raddr_i(wbuf_read_slot),
      .rdata_o(wbuf_rmask)
  );

  // The pipeline read wins the shared port
  assign wbuf_read = pipe_wbuf_read_i || mshr_wbuf_read_i;
  assign wbuf_read_slot = pipe_wbuf_read_i ? index_t'(pipe_wbuf_slot_i) :
      index_t'(mshr_wbuf_slot_i);
  assign mshr_wbuf_ready_o = !pipe_wbuf_read_i;

  assign pipe_wbuf_data_o = wbuf_rdata;
  assign pipe_wbuf_mask_o = wbuf_rmask;
  assign mshr_wbuf_data_o = wbuf_rdata;
  assign mshr_wbuf_mask_o = wbuf_rmask;

  // Assertions
  `AU_ASSERT_INIT(slots_fit, (Slots >= 1) && (Slots <= MaxSlots))
  `AU_ASSERT_KNOWN(w_control_known, {s_axi_awvalid_i, s_axi_wvalid_i, op_ready_i})
  `AU_ASSERT_KNOWN(read_control_known, {pipe_wbuf_read_i, mshr_wbuf_read_i, write_done_valid_i})
  `AU_ASSERT_STABLE_VALID(op_stable, op_valid_o, op_ready_i, op_o)
  `AU_ASSERT(wlast_matches_length, w_fire |-> (s_axi_wlast_i == burst_end))
  `AU_ASSERT(aw_burst_not_reserved, aw_fire |-> (s_axi_awburst_i != BurstReserved))
  `AU_ASSERT(aw_size_fits_port, aw_fire |-> ((32'd8 << s_axi_awsize_i) <= DataWidth))
  `AU_ASSERT(
      aw_wrap_length,
      aw_fire && (s_axi_awburst_i == BurstWrap) |-> (s_axi_awlen_i inside {8'd1, 8'd3, 8'd7, 8'd15}))
  `AU_ASSERT(
      aw_wrap_aligned,
      aw_fire && (s_axi_awburst_i == BurstWrap) |-> ((s_axi_awaddr_i & ((64'd1 << s_axi_awsize_i) - 64'd1)) == '0))
  `AU_ASSERT(
      aw_no_4k_crossing,
      aw_fire && (s_axi_awburst_i == BurstIncr) |-> (({1'b0, s_axi_awaddr_i[11:0]} & ~((13'd1 << s_axi_awsize_i) - 13'd1)) + (({5'd0, s_axi_awlen_i} + 13'd1) << s_axi_awsize_i) <= 13'd4096))
  `AU_ASSERT(pipe_read_busy_slot, pipe_wbuf_read_i |-> busy_q[index_t'(pipe_wbuf_slot_i)])
  `AU_ASSERT(mshr_read_busy_slot, mshr_wbuf_read_i |-> busy_q[index_t'(mshr_wbuf_slot_i)])

  for (genvar source = 0; source < DoneSources; source++) begin : g_done_check
    `AU_ASSERT(done_frees_busy_slot,
               write_done_valid_i[source] |-> busy_q[index_t'(write_done_i[source].slot)])
    `AU_ASSERT(registered_done_busy_slot, done_valid_q[source] |-> busy_q[done_slot_q[source]])
    for (genvar other = 0; other < DoneSources; other++) begin : g_not_repeated
      `AU_ASSERT(done_not_repeated,
                 write_done_valid_i[source] && done_valid_q[other] |->
                 (write_done_i[source].slot != slot_t'(done_slot_q[other])))
    end
    `AU_ASSERT(done_slot_in_range,
               write_done_valid_i[source] |-> (32'(write_done_i[source].slot) < Slots))
    for (genvar other = source + 1; other < DoneSources; other++) begin : g_distinct
      `AU_ASSERT(done_slots_distinct,
                 write_done_valid_i[source] && write_done_valid_i[other] |->
                 (write_done_i[source].slot != write_done_i[other].slot))
    end
  end

endmodule
