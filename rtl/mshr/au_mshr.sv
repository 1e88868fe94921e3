// MSHR file

`include "au_assert.svh"

module au_mshr
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumMshrs,
    localparam int unsigned Lanes = Cfg.H2dRspLanes,
    localparam int unsigned Ports = Cfg.NumPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup from S1
    input  line_addr_t   lookup_addr_i,
    output mshr_lookup_t lookup_o,

    // Allocation and merge from S3
    input  logic        alloc_valid_i,
    output logic        alloc_ready_o,
    input  mshr_alloc_t alloc_i,
    input  logic        merge_valid_i,
    input  mshr_id_t    merge_id_i,
    input  mshr_op_t    merge_i,
    output logic        merge_accept_o,

    // Snoop waiting for an entry from S3
    input logic       snoop_valid_i,
    input mshr_id_t   snoop_id_i,
    input line_addr_t snoop_addr_i,

    // Host request agent
    output logic                     req_valid_o,
    input  logic                     req_ready_i,
    output d2h_req_t                 req_o,
    input  logic       [  Lanes-1:0] go_valid_i,
    input  mshr_go_t   [  Lanes-1:0] go_i,
    input  logic                     data_valid_i,
    output logic                     data_ready_o,
    input  mshr_data_t               data_i,
    output logic       [Entries-1:0] expect_go_o,
    output logic       [Entries-1:0] expect_data_o,

    // Fill path into the data array
    output logic      fill_valid_o,
    input  logic      fill_ready_i,
    output fill_req_t fill_o,

    // Write buffer reads
    output logic                   wbuf_read_valid_o,
    output port_id_t               wbuf_read_port_o,
    output slot_t                  wbuf_read_slot_o,
    input  logic       [Ports-1:0] wbuf_read_ready_i,
    input  line_data_t [Ports-1:0] wbuf_data_i,
    input  line_mask_t [Ports-1:0] wbuf_mask_i,

    // Tag writes, and the pending one of the next cycle for the arbiter's copy
    output logic       tag_write_valid_o,
    input  logic       tag_write_ready_i,
    output tag_write_t tag_write_o,
    output logic       fill_next_valid_o,
    output line_addr_t fill_next_addr_o,

    // Device-bias fills through the cache-path memory master
    output logic                    mem_req_valid_o,
    input  logic                    mem_req_ready_i,
    output au_mem_pkg::mem_req_t    mem_req_o,
    input  logic                    mem_rsp_valid_i,
    output logic                    mem_rsp_ready_o,
    input  au_mem_pkg::mem_rd_rsp_t mem_rsp_i,

    // Granule under a bias flip
    input  logic       block_valid_i,
    input  line_addr_t block_base_i,
    input  line_addr_t block_mask_i,
    output logic       in_granule_o,

    // Eviction buffer, ports, arbiter and error log
    output logic         evict_merge_valid_o,
    output evict_merge_t evict_merge_o,
    output logic         write_done_valid_o,
    output write_done_t  write_done_o,
    output logic         release_valid_o,
    output line_addr_t   release_addr_o,
    output logic         err_valid_o,
    output err_event_t   err_o
);


  localparam int unsigned IdBits = $clog2(Entries);
  localparam int unsigned PositionBits = (Cfg.MshrMerges > 1) ? $clog2(Cfg.MshrMerges) : 1;
  localparam int unsigned ListAddrBits = IdBits + PositionBits;
  localparam int unsigned RunPushes = Lanes + 3;

  typedef logic [IdBits-1:0] index_t;

  // Entry state
  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_d;

  // Allocation and merges
  logic alloc_fire;
  index_t alloc_index;
  logic queue_valid;
  logic queue_device;
  index_t queue_index;
  line_addr_t queue_addr;
  logic merge_fire;
  index_t merge_index;

  // Entry information, one RAM copy per reader
  entry_info_t info_wdata;
  run_info_t run_wdata;
  tag_info_t tag_wdata;
  run_info_t run_info;

  // Requests
  logic send_fire;
  index_t request_index;
  logic memory_grant;
  logic memory_load;
  index_t memory_index;

  // Host answers and data
  index_t [Lanes-1:0] go_index;
  logic [Lanes-1:0] go_granted;
  logic [Lanes-1:0] go_protocol;
  logic [Lanes-1:0] go_push;
  index_t data_index;
  logic data_fire;
  index_t memory_rsp_index;
  logic memory_fire;
  logic push_valid;
  logic push_poison;
  index_t push_index;
  line_addr_t poison_addr;
  logic [Entries-1:0] granule_match;
  logic [Entries-1:0] lookup_in_block;
  logic in_granule_q;

  // Data waiting for the fill path
  logic pop_valid;
  index_t pop_index;
  entry_t pop_entry;
  evict_id_t pop_evict;
  logic pop_poison;
  line_data_t pop_line;
  logic pop_forward;
  logic pop_fire;
  logic pop_drop;
  logic pop_go_failed;
  logic pop_go;
  logic data_request;
  logic data_cancel;
  logic data_before_go;
  fill_req_t data_fill;

  // Runner
  logic run_valid;
  index_t run_head;
  logic run_pop;
  logic list_read;
  logic [ListAddrBits-1:0] list_read_addr;
  mshr_op_t list_op;
  logic data_fill_fire;
  run_event_t run_event;
  index_t run_event_index;
  logic delivered_valid_q;
  index_t delivered_index_q;
  logic requeue_valid_q;
  index_t requeue_index_q;
  logic runner_write_done_valid;
  write_done_t runner_write_done;
  logic runner_write_busy;
  index_t runner_write_id;

  // Tag stage
  index_t tag_id;
  entry_t t_entry;
  evict_id_t t_evict;
  logic t_step_done;
  logic free_fire;

  // Registered outputs
  logic evict_merge_valid_q;
  evict_merge_t evict_merge_q;
  logic write_done_valid_q;
  write_done_t write_done_q;
  logic release_valid_q;
  line_addr_t release_addr_q;
  logic go_log_q;
  err_event_t go_log_event_q;
  logic cancel_evict_q;
  evict_id_t cancel_id_q;
  logic err_valid_q;
  err_event_t err_q;
  logic err_poison_q;

  // Lookup, allocation and merges
  au_mshr_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_i         (entry_q),
      .lookup_addr_i   (lookup_addr_i),
      .in_block_i      (lookup_in_block),
      .lookup_o        (lookup_o),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_ready_o   (alloc_ready_o),
      .alloc_addr_i    (alloc_i.addr),
      .alloc_device_i  (alloc_i.device),
      .alloc_fire_o    (alloc_fire),
      .alloc_index_o   (alloc_index),
      .queue_valid_o   (queue_valid),
      .queue_device_o  (queue_device),
      .queue_index_o   (queue_index),
      .queue_addr_o    (queue_addr),
      .merge_valid_i   (merge_valid_i),
      .merge_id_i      (merge_id_i),
      .merge_i         (merge_i),
      .merge_accept_o  (merge_accept_o),
      .merge_fire_o    (merge_fire),
      .merge_index_o   (merge_index),
      .free_valid_i    (free_fire),
      .free_id_i       (tag_id),
      .list_read_i     (list_read),
      .list_read_addr_i(list_read_addr),
      .list_op_o       (list_op)
  );

  // Copy the fields that are only read by index into one RAM per reader.
  // Each copy is read a cycle ahead at the id its reader will hold, and only
  // when there is one, so that no read sees an idle id out of range.
  assign info_wdata = '{addr: alloc_i.addr, evict: alloc_i.evict, primary: alloc_i.op};
  assign run_wdata  = '{addr: alloc_i.addr, primary: alloc_i.op};
  assign tag_wdata  = '{addr: alloc_i.addr, evict: alloc_i.evict};

  // Host requests and device-bias memory reads
  au_mshr_send #(
      .Cfg(Cfg)
  ) u_send (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_i        (entry_q),
      .info_write_i   (alloc_fire),
      .info_index_i   (alloc_index),
      .info_addr_i    (alloc_i.addr),
      .queue_valid_i  (queue_valid),
      .queue_device_i (queue_device),
      .queue_index_i  (queue_index),
      .queue_addr_i   (queue_addr),
      .step_valid_i   (t_step_done),
      .step_id_i      (tag_id),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o),
      .send_fire_o    (send_fire),
      .request_index_o(request_index),
      .memory_grant_o (memory_grant),
      .memory_load_o  (memory_load),
      .memory_index_o (memory_index),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_req_o      (mem_req_o)
  );

  // GO checks, and the data FIFO in front of the fill path
  au_mshr_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_i           (entry_q),
      .info_write_i      (alloc_fire),
      .info_index_i      (alloc_index),
      .info_i            (info_wdata),
      .go_valid_i        (go_valid_i),
      .go_i              (go_i),
      .go_index_o        (go_index),
      .go_granted_o      (go_granted),
      .go_protocol_o     (go_protocol),
      .go_push_o         (go_push),
      .data_valid_i      (data_valid_i),
      .data_ready_o      (data_ready_o),
      .data_i            (data_i),
      .data_fire_o       (data_fire),
      .data_index_o      (data_index),
      .mem_rsp_valid_i   (mem_rsp_valid_i),
      .mem_rsp_ready_o   (mem_rsp_ready_o),
      .mem_rsp_i         (mem_rsp_i),
      .memory_fire_o     (memory_fire),
      .memory_rsp_index_o(memory_rsp_index),
      .hold_input_i      (go_log_q),
      .push_valid_o      (push_valid),
      .push_poison_o     (push_poison),
      .push_index_o      (push_index),
      .poison_addr_o     (poison_addr),
      .pop_valid_o       (pop_valid),
      .pop_index_o       (pop_index),
      .pop_entry_o       (pop_entry),
      .pop_evict_o       (pop_evict),
      .pop_poison_o      (pop_poison),
      .pop_line_o        (pop_line),
      .pop_forward_o     (pop_forward),
      .pop_fire_o        (pop_fire),
      .pop_drop_o        (pop_drop),
      .pop_go_failed_o   (pop_go_failed),
      .pop_go_o          (pop_go),
      .evict_busy_i      (go_log_q && cancel_evict_q),
      .data_request_o    (data_request),
      .data_cancel_o     (data_cancel),
      .data_before_go_o  (data_before_go),
      .data_fill_o       (data_fill),
      .data_fill_fire_i  (data_fill_fire)
  );

  // Queue a data delivery with its GO in, and a runner requeue, one cycle
  // late. Both are decided by the fill path's ready, which the data array
  // derives from the request, and that path does not fit in front of the
  // run queue's push in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_valid_q <= 1'b0;
      delivered_index_q <= '0;
      requeue_valid_q   <= 1'b0;
      requeue_index_q   <= '0;
    end else begin
      delivered_valid_q <= pop_fire && pop_go;
      delivered_index_q <= pop_index;
      requeue_valid_q   <= run_event.valid && run_event.requeue;
      requeue_index_q   <= run_event_index;
    end
  end

  // Runner queue: entries with GO and data in, or with operations left
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (RunPushes),
      .IdWidth(IdBits)
  ) u_run_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i({memory_grant, requeue_valid_q, delivered_valid_q, go_push}),
      .push_id_i({memory_index, requeue_index_q, delivered_index_q, go_index}),
      .pop_valid_o(run_valid),
      .pop_ready_i(run_pop),
      .pop_id_o(run_head),
      .next_valid_o(),
      .next_id_o(),
      .count_o()
  );

  au_mshr_info_ram #(
      .T      (run_info_t),
      .Entries(Entries)
  ) u_run_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(alloc_fire),
      .waddr_i(alloc_index),
      .wdata_i(run_wdata),
      .read_i (run_pop),
      .raddr_i(run_head),
      .rdata_o(run_info)
  );

  // Stages A to C and the fill path
  au_mshr_runner #(
      .Cfg(Cfg)
  ) u_runner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_i           (entry_q),
      .run_info_i        (run_info),
      .merge_fire_i      (merge_fire),
      .merge_index_i     (merge_index),
      .run_valid_i       (run_valid),
      .run_head_i        (run_head),
      .run_pop_o         (run_pop),
      .list_read_o       (list_read),
      .list_read_addr_o  (list_read_addr),
      .list_op_i         (list_op),
      .data_request_i    (data_request),
      .data_fill_i       (data_fill),
      .data_cancel_i     (data_cancel),
      .data_before_go_i  (data_before_go),
      .data_fill_fire_o  (data_fill_fire),
      .fill_valid_o      (fill_valid_o),
      .fill_ready_i      (fill_ready_i),
      .fill_o            (fill_o),
      .wbuf_read_valid_o (wbuf_read_valid_o),
      .wbuf_read_port_o  (wbuf_read_port_o),
      .wbuf_read_slot_o  (wbuf_read_slot_o),
      .wbuf_read_ready_i (wbuf_read_ready_i),
      .wbuf_data_i       (wbuf_data_i),
      .wbuf_mask_i       (wbuf_mask_i),
      .run_event_o       (run_event),
      .write_done_valid_o(runner_write_done_valid),
      .write_done_o      (runner_write_done),
      .write_busy_o      (runner_write_busy),
      .write_id_o        (runner_write_id)
  );

  assign run_event_index = index_t'(run_event.id);

  // Finish queue and tag stage
  au_mshr_finish #(
      .Cfg(Cfg)
  ) u_finish (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_i          (entry_q),
      .info_write_i     (alloc_fire),
      .info_index_i     (alloc_index),
      .info_i           (tag_wdata),
      .finish_push_i    (run_event.valid && (run_event.finish || run_event.step)),
      .finish_id_i      (run_event_index),
      .write_busy_i     (runner_write_busy),
      .write_id_i       (runner_write_id),
      .tag_write_valid_o(tag_write_valid_o),
      .tag_write_ready_i(tag_write_ready_i),
      .tag_write_o      (tag_write_o),
      .fill_next_valid_o(fill_next_valid_o),
      .fill_next_addr_o (fill_next_addr_o),
      .t_id_o           (tag_id),
      .t_entry_o        (t_entry),
      .t_evict_o        (t_evict),
      .step_done_o      (t_step_done),
      .free_fire_o      (free_fire)
  );

  // Entry updates
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    always_comb begin
      entry_d[i] = entry_q[i];

      if (merge_fire && (merge_index == index_t'(i))) begin
        entry_d[i].merges = entry_q[i].merges + 1'b1;
      end

      // A waiting snoop closes the entry to merges
      if (snoop_valid_i && (snoop_id_i == mshr_id_t'(i)) && entry_q[i].valid &&
          (entry_q[i].addr == snoop_addr_i)) begin
        entry_d[i].snooped = 1'b1;
      end

      if (send_fire && (request_index == index_t'(i))) begin
        entry_d[i].sent = 1'b1;
      end

      for (int l = 0; l < Lanes; l++) begin
        if (go_valid_i[l] && (go_index[l] == index_t'(i))) begin
          entry_d[i].go = 1'b1;
          entry_d[i].state = go_i[l].state;
          entry_d[i].error = !go_granted[l];
          entry_d[i].protocol = go_protocol[l];
          entry_d[i].data_owed = !go_granted[l] && data_valid_i && !data_fire &&
              (data_index == go_index[l]);
        end
      end

      if (data_fire && (data_index == index_t'(i))) begin
        entry_d[i].data = 1'b1;
      end

      // A device-bias line is granted E with its data, or at once for a
      // full-line write. A direct read is granted I and installs nothing.
      if (memory_load && (memory_index == index_t'(i))) begin
        entry_d[i].sent = 1'b1;
      end
      if ((memory_fire && (memory_rsp_index == index_t'(i))) ||
          (memory_grant && (memory_index == index_t'(i)))) begin
        entry_d[i].data = 1'b1;
        entry_d[i].go = 1'b1;
        entry_d[i].state = (entry_q[i].kind == MissRdCurr) ? StateI : StateE;
      end

      if (pop_fire && !pop_drop && (pop_index == index_t'(i))) begin
        entry_d[i].filled = 1'b1;
        entry_d[i].poison = pop_poison;
        if (pop_forward) begin
          entry_d[i].next = op_index_t'(1);
        end
      end

      if (run_event.valid && (run_event_index == index_t'(i))) begin
        if (run_event.answered) begin
          entry_d[i].next = run_event.next;
        end
        if (run_event.wrote) begin
          entry_d[i].dirty = 1'b1;
          if (run_event.full) begin
            entry_d[i].poison = 1'b0;
          end
        end
        if (run_event.finish) begin
          entry_d[i].closing = 1'b1;
        end
        if (run_event.step) begin
          entry_d[i].step = 1'b1;
          entry_d[i].step_full = run_event.full;
        end
      end

      // The upgrade goes out as a new request with fresh GO and data
      if (t_step_done && (tag_id == index_t'(i))) begin
        entry_d[i].step = 1'b0;
        entry_d[i].snooped = 1'b0;
        entry_d[i].installed = 1'b1;
        entry_d[i].kind = entry_q[i].step_full ? MissRdOwnNoData : MissRdOwn;
        entry_d[i].sent = 1'b0;
        entry_d[i].go = 1'b0;
        entry_d[i].data = 1'b0;
        entry_d[i].filled = 1'b0;
      end

      // Allocate last, because the allocation is decided late in S3. No other
      // update can meet an entry that is free.
      if (alloc_fire && (alloc_index == index_t'(i))) begin
        entry_d[i] = '0;
        entry_d[i].valid = 1'b1;
        entry_d[i].addr = alloc_i.addr;
        entry_d[i].kind = alloc_i.kind;
        entry_d[i].has_way = alloc_i.has_way;
        entry_d[i].way = alloc_i.way;
        entry_d[i].to_evict = alloc_i.to_evict;
        entry_d[i].state = alloc_i.upgrade ? StateS : StateI;
        entry_d[i].installed = alloc_i.upgrade;
        entry_d[i].device = alloc_i.device;
      end

      if (free_fire && (tag_id == index_t'(i))) begin
        entry_d[i] = '0;
      end
    end

    assign expect_go_o[i] = entry_q[i].valid && !entry_q[i].device && entry_q[i].sent &&
        !entry_q[i].go;
    assign expect_data_o[i] = entry_q[i].valid && !entry_q[i].device && entry_q[i].sent &&
        expects_data(
        entry_q[i].kind
    ) && !entry_q[i].data && (!entry_q[i].error || entry_q[i].data_owed);

    // Compare with the blocked granule
    assign granule_match[i] = entry_q[i].valid &&
        ((entry_q[i].addr & block_mask_i) == block_base_i);
  end

  assign lookup_in_block = block_valid_i ? granule_match : '0;

  // Register the granule check for the flip engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_granule_q <= 1'b0;
    end else begin
      in_granule_q <= block_valid_i && (|granule_match);
    end
  end

  assign in_granule_o = in_granule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      entry_q <= entry_d;
    end
  end

  // Registered side outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_merge_valid_q <= 1'b0;
      write_done_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
      go_log_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_poison_q <= 1'b0;
    end else begin
      evict_merge_valid_q <= (pop_fire && !pop_drop && pop_entry.to_evict) ||
          (go_log_q && cancel_evict_q);
      write_done_valid_q <= runner_write_done_valid;
      release_valid_q <= free_fire;
      go_log_q <= free_fire && t_entry.error;
      err_valid_q <= go_log_q || (push_valid && push_poison);
      err_poison_q <= !go_log_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // Cancel the write-out of a failed streaming write; data input is held off in that cycle
    if (go_log_q && cancel_evict_q) begin
      evict_merge_q.id <= cancel_id_q;
      evict_merge_q.cancel <= 1'b1;
    end else begin
      evict_merge_q.id <= pop_evict;
      evict_merge_q.cancel <= 1'b0;
    end
    evict_merge_q.poison <= pop_poison;
    evict_merge_q.data <= pop_line;
    write_done_q <= runner_write_done;
    release_addr_q <= t_entry.addr;
    go_log_event_q.cls <= t_entry.protocol ? ErrProtocol : ErrGoError;
    go_log_event_q.addr <= t_entry.addr;
    go_log_event_q.info <= 16'(tag_id);
    cancel_evict_q <= t_entry.to_evict;
    cancel_id_q <= t_evict;
    if (go_log_q) begin
      err_q <= go_log_event_q;
    end else begin
      err_q.cls  <= ErrPoisonedFill;
      err_q.info <= 16'(push_index);
    end
  end

  // A poison log takes its line from the RAM copy read in the same cycle
  always_comb begin
    err_o = err_q;
    if (err_poison_q) begin
      err_o.addr = poison_addr;
    end
  end

  assign evict_merge_valid_o = evict_merge_valid_q;
  assign evict_merge_o = evict_merge_q;
  assign write_done_valid_o = write_done_valid_q;
  assign write_done_o = write_done_q;
  assign release_valid_o = release_valid_q;
  assign release_addr_o = release_addr_q;
  assign err_valid_o = err_valid_q;

  // Assertions
  `AU_ASSERT_KNOWN(inputs_known, {alloc_valid_i, merge_valid_i, go_valid_i, data_valid_i,
                                  fill_ready_i, tag_write_ready_i, req_ready_i})
  `AU_ASSERT_KNOWN(outputs_known, {req_valid_o, fill_valid_o, tag_write_valid_o, wbuf_read_valid_o,
                                   write_done_valid_o, release_valid_o, evict_merge_valid_o,
                                   err_valid_o, alloc_ready_o})
  `AU_ASSERT(snoop_not_with_merge, !(snoop_valid_i && merge_valid_i))
  `AU_ASSERT(data_expected, data_fire |-> expect_data_o[data_index])
  `AU_ASSERT(data_of_live_entry,
             pop_valid |-> (pop_entry.valid && pop_entry.data && !pop_entry.filled))
  `AU_ASSERT(no_fill_of_failed_entry, data_fill_fire |-> !(pop_entry.error || pop_go_failed))
  `AU_ASSERT(late_pushes_distinct,
             !(delivered_valid_q && requeue_valid_q && (delivered_index_q == requeue_index_q)))
  `AU_ASSERT(requeued_not_running,
             requeue_valid_q |-> !(run_event.valid && (run_event_index == requeue_index_q)))
  `AU_ASSERT(device_alloc_plain,
             (alloc_fire && alloc_i.device) |-> !(alloc_i.upgrade || alloc_i.to_evict))

`ifndef SYNTHESIS
  // A GO only reaches an entry that waits for one
  for (genvar l = 0; l < Lanes; l++) begin : g_go_check
    `AU_ASSERT(go_expected, go_valid_i[l] |-> expect_go_o[go_index[l]])
  end

  // An allocation never repeats a held line or takes a reserved way
  logic alloc_line_held;
  logic alloc_way_reserved;

  always_comb begin
    alloc_line_held = 1'b0;
    alloc_way_reserved = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (entry_q[i].valid && (entry_q[i].addr == alloc_i.addr)) begin
        alloc_line_held = 1'b1;
      end
      if (entry_q[i].valid && entry_q[i].has_way && alloc_i.has_way && (entry_q[i].addr[$clog2(
              Cfg.NumSets
          )-1:0] == alloc_i.addr[$clog2(
              Cfg.NumSets
          )-1:0]) && (entry_q[i].way == alloc_i.way)) begin
        alloc_way_reserved = 1'b1;
      end
    end
  end

  `AU_ASSERT(alloc_new_line, alloc_fire |-> !alloc_line_held)
  `AU_ASSERT(alloc_free_way, alloc_fire |-> !alloc_way_reserved)
  `AU_ASSERT(alloc_to_free_entry, alloc_fire |-> !entry_q[alloc_index].valid)

  // An allocation meets no other update of its entry, so it may come last
  logic alloc_met;

  assign alloc_met = (send_fire && (request_index == alloc_index)) ||
      ((memory_load || memory_grant) && (memory_index == alloc_index)) ||
      (memory_fire && (memory_rsp_index == alloc_index)) ||
      (pop_fire && (pop_index == alloc_index)) ||
      (run_event.valid && (run_event_index == alloc_index)) ||
      ((t_step_done || free_fire) && (tag_id == alloc_index));

  `AU_ASSERT(alloc_alone, alloc_fire |-> !alloc_met)

  // An id queued a cycle late belongs to an entry that is ready to run
  entry_t delivered_entry;
  entry_t requeued_entry;
  logic   delivered_ready;
  logic   requeued_open;

  assign delivered_entry = entry_q[delivered_index_q];
  assign requeued_entry = entry_q[requeue_index_q];
  assign delivered_ready = delivered_entry.valid && delivered_entry.go && delivered_entry.data &&
      !delivered_entry.closing;
  assign requeued_open = requeued_entry.valid && requeued_entry.go && !requeued_entry.closing &&
      !requeued_entry.step;

  `AU_ASSERT(delivered_entry_ready, delivered_valid_q |-> delivered_ready)
  `AU_ASSERT(requeued_entry_open, requeue_valid_q |-> requeued_open)
`endif

endmodule
