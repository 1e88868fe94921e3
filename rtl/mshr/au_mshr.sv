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
  localparam int unsigned ListDepth = Entries << PositionBits;
  localparam int unsigned ListAddrBits = IdBits + PositionBits;
  localparam int unsigned FreshBits = $clog2(Entries + 1);
  localparam int unsigned RunPushes = Lanes + 3;
  localparam op_index_t MergeLimit = op_index_t'(Cfg.MshrMerges);
  localparam logic [FreshBits-1:0] FreshEnd = FreshBits'(Entries);

  typedef logic [IdBits-1:0] index_t;

  // Entry state
  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_d;
  logic [Entries-1:0] mergeable;

  // Allocation
  logic [FreshBits-1:0] fresh_q;
  logic fresh_left;
  logic free_valid;
  index_t free_id;
  logic alloc_fire;
  index_t alloc_index;

  // Merges
  logic merge_fire;
  index_t merge_index;
  logic [PositionBits-1:0] merge_position;

  // Entry information, one RAM copy per reader
  logic info_write;
  entry_info_t info_wdata;
  run_info_t run_wdata;
  tag_info_t tag_wdata;
  line_addr_t send_addr;
  line_addr_t memory_addr;
  entry_info_t pop_info;
  line_addr_t poison_addr;
  run_info_t run_info;
  tag_info_t t_info;

  // Requests
  logic send_valid;
  index_t send_index;
  logic send_next_valid;
  index_t send_next;
  entry_t send_entry;
  logic send_fire;

  // Host answers
  index_t [Lanes-1:0] go_index;
  logic [Lanes-1:0] go_granted;
  logic [Lanes-1:0] go_protocol;
  logic [Lanes-1:0] go_data_waits;
  logic [Lanes-1:0] go_push;
  index_t data_index;
  logic data_fire;
  logic data_fifo_ready;

  // Device-bias fills
  logic memory_valid;
  index_t memory_index;
  logic memory_next_valid;
  index_t memory_next;
  entry_t memory_entry;
  logic memory_grant;
  logic memory_read;
  logic memory_load;
  logic memory_pop;
  au_mem_pkg::mem_req_t memory_req;
  logic mem_req_valid_q;
  au_mem_pkg::mem_req_t mem_req_q;
  index_t memory_rsp_index;
  logic memory_fire;
  logic prefer_memory_q;
  logic push_valid;
  mshr_data_t push_data;
  index_t push_index;
  logic [Entries-1:0] granule_match;
  logic in_granule_q;

  // Data waiting for the fill path
  logic pop_valid;
  mshr_data_t pop_data;
  logic [1:0] data_count;
  index_t last_push_q;
  logic pop_next_valid;
  index_t pop_next;
  index_t pop_index;
  entry_t pop_entry;
  logic pop_forward;
  logic pop_fire;
  logic pop_drop;
  logic data_held;
  logic pop_held_q;
  logic pop_go;
  logic data_request;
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
  logic runner_write_done_valid;
  write_done_t runner_write_done;
  logic runner_write_busy;
  index_t runner_write_id;

  // Tag stage
  logic finish_valid;
  index_t finish_head;
  logic t_valid_q;
  index_t t_id_q;
  entry_t t_entry;
  entry_t finish_entry;
  logic t_load;
  logic t_write_valid_d, t_write_valid_q;
  tag_write_t t_write_d, t_write_q;
  logic t_done;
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

  function automatic d2h_req_opcode_e opcode_of(miss_kind_e kind);
    case (kind)
      MissRdShared: return D2hRdShared;
      MissRdOwn: return D2hRdOwn;
      MissRdOwnNoData: return D2hRdOwnNoData;
      default: return D2hRdCurr;
    endcase
  endfunction

  // Merge eligibility per entry
  for (genvar i = 0; i < Entries; i++) begin : g_mergeable
    assign mergeable[i] = entry_q[i].valid && entry_q[i].has_way
        && (entry_q[i].merges < MergeLimit) && !entry_q[i].closing && !entry_q[i].error
        && !entry_q[i].snooped;
  end

  // Line lookup
  au_mshr_lookup #(
      .Cfg(Cfg)
  ) u_lookup (
      .entry_i    (entry_q),
      .mergeable_i(mergeable),
      .addr_i     (lookup_addr_i),
      .lookup_o   (lookup_o)
  );

  // Allocate fresh ids after reset, then recycled ones
  assign fresh_left = (fresh_q != FreshEnd);
  assign alloc_ready_o = fresh_left || free_valid;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign alloc_index = fresh_left ? index_t'(fresh_q) : free_id;

  au_fifo #(
      .T    (index_t),
      .Depth(Entries)
  ) u_free_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(free_fire),
      .push_ready_o(),
      .push_data_i (t_id_q),
      .pop_valid_o (free_valid),
      .pop_ready_i (alloc_fire && !fresh_left),
      .pop_data_o  (free_id),
      .count_o     ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (alloc_fire && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Copy the fields that are only read by index into one RAM per reader.
  // Each copy is read a cycle ahead at the id its reader will hold, and only
  // when there is one, so that no read sees an idle id out of range.
  assign info_write = alloc_fire;
  assign info_wdata = '{addr: alloc_i.addr, evict: alloc_i.evict, primary: alloc_i.op};
  assign run_wdata  = '{addr: alloc_i.addr, primary: alloc_i.op};
  assign tag_wdata  = '{addr: alloc_i.addr, evict: alloc_i.evict};

  au_mshr_info_ram #(
      .T      (line_addr_t),
      .Entries(Entries)
  ) u_send_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write),
      .waddr_i(alloc_index),
      .wdata_i(alloc_i.addr),
      .read_i (send_next_valid),
      .raddr_i(send_next),
      .rdata_o(send_addr)
  );

  au_mshr_info_ram #(
      .T      (line_addr_t),
      .Entries(Entries)
  ) u_memory_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write),
      .waddr_i(alloc_index),
      .wdata_i(alloc_i.addr),
      .read_i (memory_next_valid),
      .raddr_i(memory_next),
      .rdata_o(memory_addr)
  );

  au_mshr_info_ram #(
      .T      (entry_info_t),
      .Entries(Entries)
  ) u_pop_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write),
      .waddr_i(alloc_index),
      .wdata_i(info_wdata),
      .read_i (pop_next_valid),
      .raddr_i(pop_next),
      .rdata_o(pop_info)
  );

  au_mshr_info_ram #(
      .T      (line_addr_t),
      .Entries(Entries)
  ) u_poison_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write),
      .waddr_i(alloc_index),
      .wdata_i(alloc_i.addr),
      .read_i (push_valid && !go_log_q),
      .raddr_i(push_index),
      .rdata_o(poison_addr)
  );

  au_mshr_info_ram #(
      .T      (run_info_t),
      .Entries(Entries)
  ) u_run_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write),
      .waddr_i(alloc_index),
      .wdata_i(run_wdata),
      .read_i (run_pop),
      .raddr_i(run_head),
      .rdata_o(run_info)
  );

  au_mshr_info_ram #(
      .T      (tag_info_t),
      .Entries(Entries)
  ) u_tag_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write),
      .waddr_i(alloc_index),
      .wdata_i(tag_wdata),
      .read_i (finish_valid && (!t_valid_q || t_done)),
      .raddr_i(finish_head),
      .rdata_o(t_info)
  );

  // Accept merges into entries that still take them. A merge always finds
  // the entry its lookup saw: a tag write, which frees an entry, waits while
  // the set has an operation in S1 to S3, and an entry freed without one
  // refuses merges from the cycle after its GO on.
  assign merge_index = index_t'(merge_id_i);
  assign merge_accept_o = merge_valid_i && (int'(merge_id_i) < int'(Entries))
      && mergeable[merge_index];
  assign merge_fire = merge_accept_o;
  assign merge_position = entry_q[merge_index].merges[PositionBits-1:0];

  // Merged operations, one row per entry and position
  au_ram_1r1w #(
      .Depth(ListDepth),
      .Width($bits(mshr_op_t))
  ) u_list (
      .clk_i  (clk_i),
      .write_i(merge_fire),
      .waddr_i({merge_index, merge_position}),
      .wdata_i(merge_i),
      .wmask_i('1),
      .read_i (list_read),
      .raddr_i(list_read_addr),
      .rdata_o(list_op)
  );

  // Send requests in allocation order; upgrade steps join the same queue
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (2),
      .IdWidth(IdBits)
  ) u_send_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i({t_step_done, alloc_fire && !alloc_i.device}),
      .push_id_i   ({t_id_q, alloc_index}),
      .pop_valid_o (send_valid),
      .pop_ready_i (req_ready_i),
      .pop_id_o    (send_index),
      .next_valid_o(send_next_valid),
      .next_id_o   (send_next),
      .count_o     ()
  );

  // Take the line from the RAM copy and the rest from the flops
  always_comb begin
    send_entry = entry_q[send_index];
    send_entry.addr = send_addr;
  end

  assign req_valid_o = send_valid;
  assign req_o.opcode = opcode_of(send_entry.kind);
  assign req_o.cqid = {CqidMshr, CqidIndexWidth'(send_index)};
  assign req_o.addr = send_entry.addr;
  assign send_fire = send_valid && req_ready_i;

  // Device-bias misses read memory in allocation order. A full-line write
  // needs no read and takes its grant when it reaches the head.
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (1),
      .IdWidth(IdBits)
  ) u_memory_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc_fire && alloc_i.device),
      .push_id_i   (alloc_index),
      .pop_valid_o (memory_valid),
      .pop_ready_i (memory_pop),
      .pop_id_o    (memory_index),
      .next_valid_o(memory_next_valid),
      .next_id_o   (memory_next),
      .count_o     ()
  );

  always_comb begin
    memory_entry = entry_q[memory_index];
    memory_entry.addr = memory_addr;
  end

  // Present each read from a register, so that the memory port's arbitration
  // starts at flops. The register loads while it is empty or being taken,
  // which keeps one read a cycle.
  assign memory_grant = memory_valid && !expects_data(memory_entry.kind);
  assign memory_read  = memory_valid && expects_data(memory_entry.kind);
  assign memory_load  = memory_read && (!mem_req_valid_q || mem_req_ready_i);
  assign memory_pop   = memory_grant || memory_load;

  always_comb begin
    memory_req = '0;
    memory_req.write = 1'b0;
    memory_req.addr = memory_entry.addr;
    memory_req.tag = au_mem_pkg::mem_client_tag_t'(memory_index);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_req_valid_q <= 1'b0;
    end else if (memory_load) begin
      mem_req_valid_q <= 1'b1;
    end else if (mem_req_ready_i) begin
      mem_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (memory_load) begin
      mem_req_q <= memory_req;
    end
  end

  assign mem_req_valid_o = mem_req_valid_q;
  assign mem_req_o = mem_req_q;

  // Check each GO against its request
  for (genvar l = 0; l < Lanes; l++) begin : g_go
    entry_t go_entry;

    assign go_index[l] = index_t'(go_i[l].id);
    assign go_entry = entry_q[go_index[l]];
    assign go_granted[l] = (go_i[l].kind == GoGrant) && grant_matches(go_entry.kind, go_i[l].state);
    assign go_protocol[l] = (go_i[l].kind != GoError) && !go_granted[l];

    // Data that is in the FIFO, or enters it in this cycle, still has to leave it
    assign go_data_waits[l] = (go_entry.data && !go_entry.filled) ||
        (data_fire && (data_index == go_index[l]));

    // Ready to run unless the data still has to reach the array. A failed
    // entry with data waiting is queued when the data is dropped, so that it
    // runs once and is not freed while the FIFO still holds its id.
    assign go_push[l] = go_valid_i[l] && (go_granted[l] ? (go_entry.filled || !expects_data(
        go_entry.kind
    )) : !go_data_waits[l]) && !(pop_fire && (pop_index == go_index[l]));
  end

  // H2D data and memory data wait here for the fill path. A GO-Err log in
  // this cycle holds both off, so that the poison log below never meets
  // another event. The two sources take turns when both wait.
  assign data_index = index_t'(data_i.id);
  assign memory_rsp_index = index_t'(mem_rsp_i.tag);
  assign data_ready_o = data_fifo_ready && !go_log_q && !(mem_rsp_valid_i && prefer_memory_q);
  assign data_fire = data_valid_i && data_ready_o;
  assign mem_rsp_ready_o = data_fifo_ready && !go_log_q && !(data_valid_i && !prefer_memory_q);
  assign memory_fire = mem_rsp_valid_i && mem_rsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_memory_q <= 1'b0;
    end else if (data_fire) begin
      prefer_memory_q <= 1'b1;
    end else if (memory_fire) begin
      prefer_memory_q <= 1'b0;
    end
  end

  // A memory error installs the line poisoned, as poisoned H2D data does
  assign push_valid = data_fire || memory_fire;
  assign push_index = memory_fire ? memory_rsp_index : data_index;
  always_comb begin
    push_data = data_i;
    if (memory_fire) begin
      push_data.id = mshr_id_t'(memory_rsp_index);
      push_data.poison = mem_rsp_i.error || mem_rsp_i.poison;
      push_data.data = mem_rsp_i.data;
    end
  end

  au_fifo #(
      .T    (mshr_data_t),
      .Depth(2)
  ) u_data_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(data_fifo_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_fire),
      .pop_data_o  (pop_data),
      .count_o     (data_count)
  );

  // Track the second line of the FIFO, which is the last one pushed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_push_q <= '0;
    end else if (push_valid && data_fifo_ready) begin
      last_push_q <= push_index;
    end
  end

  // Find the head of the next cycle for the RAM read
  assign pop_next_valid = (pop_valid && !pop_fire) || (data_count == 2'd2) || push_valid;

  always_comb begin
    if (pop_valid && !pop_fire) begin
      pop_next = pop_index;
    end else if (data_count == 2'd2) begin
      pop_next = last_push_q;
    end else begin
      pop_next = push_index;
    end
  end

  // Fill the way, forward to a waiting read, or hand the line to the eviction buffer
  assign pop_index = index_t'(pop_data.id);

  always_comb begin
    pop_entry = entry_q[pop_index];
    pop_entry.addr = pop_info.addr;
  end

  // Drop the data of an entry whose GO failed before the data left the FIFO.
  // It neither fills the way nor answers a read, and the error completion
  // answers every operation instead.
  assign pop_drop = pop_entry.error && !pop_held_q;

  // Keep a delivery that the fill path shows but has not taken, since it must
  // not change before it is taken. It counts as data used before the GO.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_held_q <= 1'b0;
    end else begin
      pop_held_q <= data_held;
    end
  end
  assign pop_forward = !pop_info.primary.write && (pop_entry.next == '0);
  assign data_request = pop_valid && !pop_entry.to_evict && !pop_drop;
  assign pop_fire = pop_valid && (pop_drop || data_fill_fire ||
                                  (pop_entry.to_evict && !(go_log_q && cancel_evict_q)));

  always_comb begin
    pop_go = pop_entry.go;
    for (int l = 0; l < Lanes; l++) begin
      if (go_valid_i[l] && (go_index[l] == pop_index)) begin
        pop_go = 1'b1;
      end
    end
  end

  always_comb begin
    data_fill = '0;
    data_fill.kind = pop_entry.has_way ? FillLine : FillForward;
    data_fill.addr = pop_entry.addr;
    data_fill.way = pop_entry.way;
    data_fill.forward = pop_forward;
    data_fill.error = pop_data.poison;
    data_fill.poison = pop_data.poison;
    data_fill.port = pop_info.primary.port;
    data_fill.slot = pop_info.primary.slot;
    data_fill.mask = '1;
    data_fill.data = pop_data.data;
  end

  // Runner queue: entries with GO and data in, or with operations left
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (RunPushes),
      .IdWidth(IdBits)
  ) u_run_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i({
        memory_grant, run_event.valid && run_event.requeue, pop_fire && pop_go, go_push
      }),
      .push_id_i({memory_index, run_event_index, pop_index, go_index}),
      .pop_valid_o(run_valid),
      .pop_ready_i(run_pop),
      .pop_id_o(run_head),
      .next_valid_o(),
      .next_id_o(),
      .count_o()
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
      .data_fill_fire_o  (data_fill_fire),
      .data_held_o       (data_held),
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

  // Finished entries and upgrade steps wait here for the tag write port
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (1),
      .IdWidth(IdBits)
  ) u_finish_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(run_event.valid && (run_event.finish || run_event.step)),
      .push_id_i   (run_event_index),
      .pop_valid_o (finish_valid),
      .pop_ready_i (t_load),
      .pop_id_o    (finish_head),
      .next_valid_o(),
      .next_id_o   (),
      .count_o     ()
  );

  // A failed upgrade keeps the array as it is, and a line without a way has
  // nothing to write
  function automatic logic write_needed(entry_t tag_entry);
    return tag_entry.has_way && (tag_entry.step || !(tag_entry.error && tag_entry.installed));
  endfunction

  function automatic tag_write_t tag_write_of(entry_t tag_entry);
    tag_write_t write;
    write.addr = tag_entry.addr;
    write.way = tag_entry.way;
    write.poison = tag_entry.poison && !tag_entry.error;
    if (tag_entry.step) begin
      write.state = StateS;
    end else if (tag_entry.error) begin
      write.state = StateI;
    end else if (tag_entry.dirty) begin
      write.state = StateM;
    end else begin
      write.state = tag_entry.state;
    end
    return write;
  endfunction

  // Tag stage. The write is registered from the head of the finish queue, so
  // it leaves the MSHR file from flops. The arbiter loads its copy of the
  // pending fill from the same next value, so it sees the write in every cycle
  // in which the tag pipeline can take it.
  assign finish_entry = entry_q[finish_head];
  always_comb begin
    t_entry = entry_q[t_id_q];
    t_entry.addr = t_info.addr;
  end
  assign t_done = t_valid_q && (!t_write_valid_q || tag_write_ready_i);
  assign t_load = !t_valid_q || t_done;
  assign t_write_valid_d = t_load ? (finish_valid && write_needed(finish_entry)) : t_write_valid_q;
  assign t_write_d = t_load ? tag_write_of(finish_entry) : t_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      t_id_q <= '0;
      t_write_valid_q <= 1'b0;
      t_write_q <= '0;
    end else begin
      t_write_valid_q <= t_write_valid_d;
      t_write_q <= t_write_d;
      if (t_load) begin
        t_valid_q <= finish_valid;
        t_id_q <= finish_head;
      end
    end
  end

  assign tag_write_valid_o = t_write_valid_q;
  assign tag_write_o = t_write_q;
  assign fill_next_valid_o = t_write_valid_d;
  assign fill_next_addr_o = t_write_d.addr;
  assign t_step_done = t_done && t_entry.step;
  assign free_fire = t_done && !t_entry.step;

  // Entry updates
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    always_comb begin
      entry_d[i] = entry_q[i];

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

      if (merge_fire && (merge_index == index_t'(i))) begin
        entry_d[i].merges = entry_q[i].merges + 1'b1;
      end

      // A waiting snoop closes the entry to merges
      if (snoop_valid_i && (snoop_id_i == mshr_id_t'(i)) && entry_q[i].valid &&
          (entry_q[i].addr == snoop_addr_i)) begin
        entry_d[i].snooped = 1'b1;
      end

      if (send_fire && (send_index == index_t'(i))) begin
        entry_d[i].sent = 1'b1;
      end

      for (int l = 0; l < Lanes; l++) begin
        if (go_valid_i[l] && (go_index[l] == index_t'(i))) begin
          entry_d[i].go = 1'b1;
          entry_d[i].state = go_i[l].state;
          entry_d[i].error = !go_granted[l];
          entry_d[i].protocol = go_protocol[l];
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
        entry_d[i].poison = pop_data.poison;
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
      if (t_step_done && (t_id_q == index_t'(i))) begin
        entry_d[i].step = 1'b0;
        entry_d[i].snooped = 1'b0;
        entry_d[i].installed = 1'b1;
        entry_d[i].kind = entry_q[i].step_full ? MissRdOwnNoData : MissRdOwn;
        entry_d[i].sent = 1'b0;
        entry_d[i].go = 1'b0;
        entry_d[i].data = 1'b0;
        entry_d[i].filled = 1'b0;
      end

      if (free_fire && (t_id_q == index_t'(i))) begin
        entry_d[i] = '0;
      end
    end

    assign expect_go_o[i] = entry_q[i].valid && !entry_q[i].device && entry_q[i].sent &&
        !entry_q[i].go;
    assign expect_data_o[i] = entry_q[i].valid && !entry_q[i].device && entry_q[i].sent &&
        expects_data(
        entry_q[i].kind
    ) && !entry_q[i].data && !entry_q[i].error;

    // Compare with the blocked granule
    assign granule_match[i] = entry_q[i].valid &&
        ((entry_q[i].addr & block_mask_i) == block_base_i);
  end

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
      err_valid_q <= go_log_q || (push_valid && push_data.poison);
      err_poison_q <= !go_log_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // Cancel the write-out of a failed streaming write; data input is held off in that cycle
    if (go_log_q && cancel_evict_q) begin
      evict_merge_q.id <= cancel_id_q;
      evict_merge_q.cancel <= 1'b1;
    end else begin
      evict_merge_q.id <= pop_info.evict;
      evict_merge_q.cancel <= 1'b0;
    end
    evict_merge_q.poison <= pop_data.poison;
    evict_merge_q.data <= pop_data.data;
    write_done_q <= runner_write_done;
    release_addr_q <= t_entry.addr;
    go_log_event_q.cls <= t_entry.protocol ? ErrProtocol : ErrGoError;
    go_log_event_q.addr <= t_entry.addr;
    go_log_event_q.info <= 16'(t_id_q);
    cancel_evict_q <= t_entry.to_evict;
    cancel_id_q <= t_info.evict;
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
  `AU_ASSERT_INIT(entries_in_range, (Entries >= 2) && (Entries <= MaxMshrs))
  `AU_ASSERT_INIT(merges_in_range, (Cfg.MshrMerges >= 1) && (Cfg.MshrMerges <= MaxMerges))
  `AU_ASSERT_KNOWN(inputs_known, {alloc_valid_i, merge_valid_i, go_valid_i, data_valid_i,
                                  fill_ready_i, tag_write_ready_i, req_ready_i})
  `AU_ASSERT_KNOWN(outputs_known, {req_valid_o, fill_valid_o, tag_write_valid_o, wbuf_read_valid_o,
                                   write_done_valid_o, release_valid_o, evict_merge_valid_o,
                                   err_valid_o, alloc_ready_o})
  `AU_ASSERT_STABLE_VALID(req_stable, req_valid_o, req_ready_i, req_o)
  `AU_ASSERT_STABLE_VALID(tag_write_stable, tag_write_valid_o, tag_write_ready_i, tag_write_o)
  `AU_ASSERT(fresh_in_range, fresh_q <= FreshEnd)
  `AU_ASSERT(merge_to_live_entry, merge_fire |-> entry_q[merge_index].valid)
  `AU_ASSERT(snoop_not_with_merge, !(snoop_valid_i && merge_valid_i))
  `AU_ASSERT(no_merge_while_snooped, merge_fire |-> !entry_q[merge_index].snooped)
  `AU_ASSERT(data_expected, data_fire |-> expect_data_o[data_index])
  `AU_ASSERT(data_of_live_entry,
             pop_valid |-> (pop_entry.valid && pop_entry.data && !pop_entry.filled))
  `AU_ASSERT(no_fill_after_failed_go, data_request |-> (!pop_entry.error || pop_held_q))
  `AU_ASSERT_STABLE_VALID(mem_req_stable, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `AU_ASSERT(no_host_request_for_device, req_valid_o |-> !send_entry.device)
  `AU_ASSERT(device_alloc_plain,
             (alloc_fire && alloc_i.device) |-> !(alloc_i.upgrade || alloc_i.to_evict))
  `AU_ASSERT(
      memory_read_answered_once,
      memory_fire |-> (entry_q[memory_rsp_index].valid && entry_q[memory_rsp_index].device && entry_q[memory_rsp_index].sent && !entry_q[memory_rsp_index].data))
  `AU_ASSERT(memory_read_answered_before_free,
             free_fire |-> !(t_entry.device && t_entry.sent && !t_entry.data))
  `AU_ASSERT(memory_queue_device, memory_valid |-> (memory_entry.valid && memory_entry.device))
  `AU_ASSERT(tag_write_needed, t_valid_q |-> (t_write_valid_q == write_needed(t_entry)))
  `AU_ASSERT(tag_write_registered, t_write_valid_q |-> (t_valid_q && (t_write_q == tag_write_of(
                                   t_entry))))
  `AU_ASSERT(tag_write_after_fills,
             tag_write_valid_o |-> !(runner_write_busy && (runner_write_id == t_id_q)))

`ifndef SYNTHESIS
  // A GO only reaches an entry that waits for one, one per entry and cycle
  for (genvar l = 0; l < Lanes; l++) begin : g_go_check
    `AU_ASSERT(go_expected, go_valid_i[l] |-> expect_go_o[go_index[l]])
    for (genvar m = l + 1; m < Lanes; m++) begin : g_pair
      `AU_ASSERT(go_distinct, !(go_valid_i[l] && go_valid_i[m] && (go_index[l] == go_index[m])))
    end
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
`endif

endmodule
