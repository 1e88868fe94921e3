// MSHR send and memory queues

`include "au_assert.svh"

module au_mshr_send
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumMshrs,
    localparam int unsigned IdBits = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries, and the line of each new one for the RAM copies
    input entry_t     [Entries-1:0] entry_i,
    input logic                     info_write_i,
    input logic       [ IdBits-1:0] info_index_i,
    input line_addr_t               info_addr_i,

    // New entries, one cycle after their allocation, and upgrade steps
    input logic                    queue_valid_i,
    input logic                    queue_device_i,
    input logic       [IdBits-1:0] queue_index_i,
    input line_addr_t              queue_addr_i,
    input logic                    step_valid_i,
    input logic       [IdBits-1:0] step_id_i,

    // Host request agent
    output logic                  req_valid_o,
    input  logic                  req_ready_i,
    output d2h_req_t              req_o,
    output logic                  send_fire_o,
    output logic     [IdBits-1:0] request_index_o,

    // Device-bias misses
    output logic                              memory_grant_o,
    output logic                              memory_load_o,
    output logic                 [IdBits-1:0] memory_index_o,
    output logic                              mem_req_valid_o,
    input  logic                              mem_req_ready_i,
    output au_mem_pkg::mem_req_t              mem_req_o
);

  typedef logic [IdBits-1:0] index_t;

  logic send_valid;
  index_t send_index;
  logic send_next_valid;
  index_t send_next;
  line_addr_t send_addr;
  entry_t send_entry;
  logic send_direct;
  logic send_push;
  index_t request_index;
  logic memory_valid;
  index_t memory_index;
  logic memory_next_valid;
  index_t memory_next;
  line_addr_t memory_addr;
  entry_t memory_entry;
  logic memory_grant;
  logic memory_read;
  logic memory_load;
  logic memory_pop;
  au_mem_pkg::mem_req_t memory_req;
  logic mem_req_valid_q;
  au_mem_pkg::mem_req_t mem_req_q;

  function automatic d2h_req_opcode_e opcode_of(miss_kind_e kind);
    case (kind)
      MissRdShared: return D2hRdShared;
      MissRdOwn: return D2hRdOwn;
      MissRdOwnNoData: return D2hRdOwnNoData;
      default: return D2hRdCurr;
    endcase
  endfunction

  // Keep the line of every entry for the queue heads
  au_mshr_info_ram #(
      .T      (line_addr_t),
      .Entries(Entries)
  ) u_send_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write_i),
      .waddr_i(info_index_i),
      .wdata_i(info_addr_i),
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
      .write_i(info_write_i),
      .waddr_i(info_index_i),
      .wdata_i(info_addr_i),
      .read_i (memory_next_valid),
      .raddr_i(memory_next),
      .rdata_o(memory_addr)
  );

  // Send a new entry's request from the allocation register while the send
  // queue is empty, so that it still leaves in the cycle after the
  // allocation. A request that is not taken then joins the queue at its head
  // and is shown again from there, unchanged.
  assign send_direct = queue_valid_i && !queue_device_i && !send_valid;
  assign send_push   = queue_valid_i && !queue_device_i && !(send_direct && req_ready_i);

  // Send requests in allocation order; upgrade steps join the same queue
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (2),
      .IdWidth(IdBits)
  ) u_send_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i({step_valid_i, send_push}),
      .push_id_i   ({step_id_i, queue_index_i}),
      .pop_valid_o (send_valid),
      .pop_ready_i (req_ready_i),
      .pop_id_o    (send_index),
      .next_valid_o(send_next_valid),
      .next_id_o   (send_next),
      .count_o     ()
  );

  // Take the line from the RAM copy or the allocation register, and the rest
  // from the flops
  assign request_index = send_valid ? send_index : queue_index_i;

  always_comb begin
    send_entry = entry_i[request_index];
    send_entry.addr = send_valid ? send_addr : queue_addr_i;
  end

  assign req_valid_o = send_valid || send_direct;
  assign req_o.opcode = opcode_of(send_entry.kind);
  assign req_o.cqid = {CqidMshr, CqidIndexWidth'(request_index)};
  assign req_o.addr = send_entry.addr;
  assign send_fire_o = req_valid_o && req_ready_i;
  assign request_index_o = request_index;

  // Device-bias misses read memory in allocation order. A full-line write
  // needs no read and takes its grant when it reaches the head.
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (1),
      .IdWidth(IdBits)
  ) u_memory_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queue_valid_i && queue_device_i),
      .push_id_i   (queue_index_i),
      .pop_valid_o (memory_valid),
      .pop_ready_i (memory_pop),
      .pop_id_o    (memory_index),
      .next_valid_o(memory_next_valid),
      .next_id_o   (memory_next),
      .count_o     ()
  );

  always_comb begin
    memory_entry = entry_i[memory_index];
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
  assign memory_grant_o = memory_grant;
  assign memory_load_o = memory_load;
  assign memory_index_o = memory_index;

  // Assertions
  `AU_ASSERT_KNOWN(outputs_known, {req_valid_o, mem_req_valid_o})
  `AU_ASSERT_STABLE_VALID(req_stable, req_valid_o, req_ready_i, req_o)
  `AU_ASSERT_STABLE_VALID(mem_req_stable, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `AU_ASSERT(no_host_request_for_device, req_valid_o |-> !send_entry.device)
  `AU_ASSERT(direct_request_queued,
             (send_direct && !req_ready_i) |=> (send_valid && (send_index == $past(queue_index_i))))
  `AU_ASSERT(memory_queue_device, memory_valid |-> (memory_entry.valid && memory_entry.device))

endmodule
