// MSHR GO check and data path

`include "au_assert.svh"

module au_mshr_data
  import au_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumMshrs,
    localparam int unsigned Lanes = Cfg.H2dRspLanes,
    localparam int unsigned IdBits = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries, and the fields of each new one for the RAM copies
    input entry_t      [Entries-1:0] entry_i,
    input logic                      info_write_i,
    input logic        [ IdBits-1:0] info_index_i,
    input entry_info_t               info_i,

    // GO from the host request agent
    input  logic     [Lanes-1:0]             go_valid_i,
    input  mshr_go_t [Lanes-1:0]             go_i,
    output logic     [Lanes-1:0][IdBits-1:0] go_index_o,
    output logic     [Lanes-1:0]             go_granted_o,
    output logic     [Lanes-1:0]             go_protocol_o,
    output logic     [Lanes-1:0]             go_push_o,

    // H2D data and memory read data
    input  logic                                 data_valid_i,
    output logic                                 data_ready_o,
    input  mshr_data_t                           data_i,
    output logic                                 data_fire_o,
    output logic                    [IdBits-1:0] data_index_o,
    input  logic                                 mem_rsp_valid_i,
    output logic                                 mem_rsp_ready_o,
    input  au_mem_pkg::mem_rd_rsp_t              mem_rsp_i,
    output logic                                 memory_fire_o,
    output logic                    [IdBits-1:0] memory_rsp_index_o,
    input  logic                                 hold_input_i,

    // Line entering the data FIFO, and its address for a poison log
    output logic                    push_valid_o,
    output logic                    push_poison_o,
    output logic       [IdBits-1:0] push_index_o,
    output line_addr_t              poison_addr_o,

    // Head of the data FIFO
    output logic                    pop_valid_o,
    output logic       [IdBits-1:0] pop_index_o,
    output entry_t                  pop_entry_o,
    output evict_id_t               pop_evict_o,
    output logic                    pop_poison_o,
    output line_data_t              pop_line_o,
    output logic                    pop_forward_o,
    output logic                    pop_fire_o,
    output logic                    pop_drop_o,
    output logic                    pop_go_failed_o,
    output logic                    pop_go_o,
    input  logic                    evict_busy_i,

    // Delivery to the runner's fill path
    output logic      data_request_o,
    output logic      data_cancel_o,
    output logic      data_before_go_o,
    output fill_req_t data_fill_o,
    input  logic      data_fill_fire_i
);

  typedef logic [IdBits-1:0] index_t;

  index_t [Lanes-1:0] go_index;
  logic [Lanes-1:0] go_granted;
  logic [Lanes-1:0] go_fits_pop;
  logic [Lanes-1:0] go_data_waits;
  index_t data_index;
  logic data_fire;
  logic data_fifo_ready;
  index_t memory_rsp_index;
  logic memory_fire;
  logic prefer_memory_q;
  logic push_valid;
  mshr_data_t push_data;
  index_t push_index;
  logic pop_valid;
  mshr_data_t pop_data;
  logic [1:0] data_count;
  index_t last_push_q;
  logic pop_next_valid;
  index_t pop_next;
  index_t pop_index;
  logic [Entries-1:0] head_select_d, head_select_q;
  entry_info_t pop_info;
  entry_t pop_entry;
  logic pop_fire;
  logic pop_drop;
  logic pop_go_failed;
  logic pop_go;

  // Check each GO against its request
  for (genvar l = 0; l < Lanes; l++) begin : g_go
    entry_t go_entry;

    assign go_index[l] = index_t'(go_i[l].id);
    assign go_entry = entry_i[go_index[l]];
    assign go_granted[l] = (go_i[l].kind == GoGrant) && grant_matches(go_entry.kind, go_i[l].state);
    assign go_protocol_o[l] = (go_i[l].kind != GoError) && !go_granted[l];

    // The same check against the FIFO head's request, which needs no entry read by GO id
    assign go_fits_pop[l] = (go_i[l].kind == GoGrant) && grant_matches(
        pop_entry.kind, go_i[l].state
    );

    // Data that is in the FIFO, or is offered in this cycle, still has to
    // leave it. Offered data that is not taken stays expected after a
    // failing GO, because the host agent must not withdraw its offer.
    assign go_data_waits[l] = (go_entry.data && !go_entry.filled) ||
        (data_valid_i && (data_index == go_index[l]));

    // Ready to run unless the data still has to reach the array. A failed
    // entry with data waiting is queued when the data is dropped, so that it
    // runs once and is not freed while the FIFO still holds its id. An entry
    // whose data leaves the FIFO in this cycle is therefore never pushed
    // here, and the run queue's GO pushes do not wait for the fill path.
    assign go_push_o[l] = go_valid_i[l] && (go_granted[l] ? (go_entry.filled || !expects_data(
        go_entry.kind
    )) : !go_data_waits[l]);

    `AU_ASSERT(go_push_not_with_pop, go_push_o[l] |-> !(pop_fire && (pop_index == go_index[l])))
  end

  // H2D data and memory data wait here for the fill path. A GO-Err log in
  // this cycle holds both off, so that the poison log never meets another
  // event. The two sources take turns when both wait.
  assign data_index = index_t'(data_i.id);
  assign memory_rsp_index = index_t'(mem_rsp_i.tag);
  assign data_ready_o = data_fifo_ready && !hold_input_i && !(mem_rsp_valid_i && prefer_memory_q);
  assign data_fire = data_valid_i && data_ready_o;
  assign mem_rsp_ready_o = data_fifo_ready && !hold_input_i && !(data_valid_i && !prefer_memory_q);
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

  // Select the flops of the next head one cycle ahead. The head's entry is
  // then an AND-OR of the entries instead of a multiplexer on the FIFO's
  // read pointer, which starts the path from the head into the run queue.
  always_comb begin
    head_select_d = '0;
    if (pop_valid && !pop_fire) begin
      head_select_d = head_select_q;
    end else if (data_count == 2'd2) begin
      head_select_d[last_push_q] = 1'b1;
    end else if (push_valid) begin
      head_select_d[push_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_select_q <= '0;
    end else begin
      head_select_q <= head_select_d;
    end
  end

  // Copies of the line, eviction entry and primary for the FIFO head, and
  // of the line for the poison log of the line entering the FIFO
  au_mshr_info_ram #(
      .T      (entry_info_t),
      .Entries(Entries)
  ) u_pop_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write_i),
      .waddr_i(info_index_i),
      .wdata_i(info_i),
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
      .write_i(info_write_i),
      .waddr_i(info_index_i),
      .wdata_i(info_i.addr),
      .read_i (push_valid && !hold_input_i),
      .raddr_i(push_index),
      .rdata_o(poison_addr_o)
  );

  // Fill the way, forward to a waiting read, or hand the line to the eviction buffer
  assign pop_index = index_t'(pop_data.id);

  always_comb begin
    pop_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      pop_entry = pop_entry | (entry_i[i] & {$bits(entry_t) {head_select_q[i]}});
    end
    pop_entry.addr = pop_info.addr;
  end

  // Find a GO that fails the line at the head of the FIFO in this cycle
  always_comb begin
    pop_go_failed = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      if (go_valid_i[l] && (go_index[l] == pop_index) && !go_fits_pop[l]) begin
        pop_go_failed = 1'b1;
      end
    end
  end

  // Drop the data of an entry whose GO failed before the data left the FIFO,
  // or fails in the cycle it leaves. It neither fills the way nor answers a
  // read, and the error completion answers every operation instead. The GO
  // of this cycle only withdraws the request, so that the fill path's
  // arbitration and data select do not wait for it.
  assign pop_drop = pop_entry.error || pop_go_failed;
  assign data_cancel_o = pop_go_failed;

  // Offer data that arrived before its GO only in a cycle the fill path
  // takes it, because a held request could not be withdrawn by a failing GO
  assign data_before_go_o = !pop_entry.go;

  assign pop_forward_o = !pop_info.primary.write && (pop_entry.next == '0);
  assign data_request_o = pop_valid && !pop_entry.to_evict && !pop_entry.error;
  assign pop_fire = pop_valid && (pop_drop || data_fill_fire_i ||
                                  (pop_entry.to_evict && !evict_busy_i));

  always_comb begin
    pop_go = pop_entry.go;
    for (int l = 0; l < Lanes; l++) begin
      if (go_valid_i[l] && (go_index[l] == pop_index)) begin
        pop_go = 1'b1;
      end
    end
  end

  always_comb begin
    data_fill_o = '0;
    data_fill_o.kind = pop_entry.has_way ? FillLine : FillForward;
    data_fill_o.addr = pop_entry.addr;
    data_fill_o.way = pop_entry.way;
    data_fill_o.forward = pop_forward_o;
    data_fill_o.error = pop_data.poison;
    data_fill_o.poison = pop_data.poison;
    data_fill_o.port = pop_info.primary.port;
    data_fill_o.slot = pop_info.primary.slot;
    data_fill_o.mask = '1;
    data_fill_o.data = pop_data.data;
  end

  // Outputs
  assign go_index_o = go_index;
  assign go_granted_o = go_granted;
  assign data_fire_o = data_fire;
  assign data_index_o = data_index;
  assign memory_fire_o = memory_fire;
  assign memory_rsp_index_o = memory_rsp_index;
  assign push_valid_o = push_valid;
  assign push_poison_o = push_data.poison;
  assign push_index_o = push_index;
  assign pop_valid_o = pop_valid;
  assign pop_index_o = pop_index;
  assign pop_entry_o = pop_entry;
  assign pop_evict_o = pop_info.evict;
  assign pop_poison_o = pop_data.poison;
  assign pop_line_o = pop_data.data;
  assign pop_fire_o = pop_fire;
  assign pop_drop_o = pop_drop;
  assign pop_go_failed_o = pop_go_failed;
  assign pop_go_o = pop_go;

  // Assertions
  `AU_ASSERT_KNOWN(inputs_known, {go_valid_i, data_valid_i})
  `AU_ASSERT(head_select_matches,
             pop_valid ? (head_select_q == (Entries'(1) << pop_index)) : (head_select_q == '0))
  `AU_ASSERT(
      memory_read_answered_once,
      memory_fire |-> (entry_i[memory_rsp_index].valid && entry_i[memory_rsp_index].device && entry_i[memory_rsp_index].sent && !entry_i[memory_rsp_index].data))

`ifndef SYNTHESIS
  // One GO per entry and cycle
  for (genvar l = 0; l < Lanes; l++) begin : g_go_check
    for (genvar m = l + 1; m < Lanes; m++) begin : g_pair
      `AU_ASSERT(go_distinct, !(go_valid_i[l] && go_valid_i[m] && (go_index[l] == go_index[m])))
    end
  end
`endif

endmodule
