// MSHR runner

`include "au_assert.svh"

module au_mshr_runner
  import au_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumMshrs,
    localparam int unsigned Ports = Cfg.NumPorts,
    localparam int unsigned IdBits = $clog2(Entries),
    localparam int unsigned PositionBits = (Cfg.MshrMerges > 1) ? $clog2(Cfg.MshrMerges) : 1,
    localparam int unsigned ListAddrBits = IdBits + PositionBits
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries and the merge of this cycle
    input entry_t    [Entries-1:0] entry_i,
    input run_info_t               run_info_i,
    input logic                    merge_fire_i,
    input logic      [ IdBits-1:0] merge_index_i,

    // Head of the run queue and the merge list
    input  logic                        run_valid_i,
    input  logic     [      IdBits-1:0] run_head_i,
    output logic                        run_pop_o,
    output logic                        list_read_o,
    output logic     [ListAddrBits-1:0] list_read_addr_o,
    input  mshr_op_t                    list_op_i,

    // H2D data waiting for the fill path
    input  logic      data_request_i,
    input  fill_req_t data_fill_i,
    input  logic      data_cancel_i,
    input  logic      data_before_go_i,
    output logic      data_fill_fire_o,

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

    // What the runner did in this cycle
    output run_event_t               run_event_o,
    output logic                     write_done_valid_o,
    output write_done_t              write_done_o,
    output logic                     write_busy_o,
    output logic        [IdBits-1:0] write_id_o
);

  typedef logic [IdBits-1:0] index_t;

  // Inputs under the names the stages use
  entry_t [Entries-1:0] entry_q;
  logic merge_fire;
  index_t merge_index;
  logic run_valid;
  index_t run_head;
  mshr_op_t list_op;
  logic data_request;
  logic data_shown;
  fill_req_t data_fill;

  // Stages
  entry_t run_entry;
  logic run_pop;
  logic list_read;
  logic [ListAddrBits-1:0] list_read_addr;
  logic b_valid_q;
  index_t b_id_q;
  logic [Entries-1:0] b_select_q;
  op_index_t b_next_q;
  logic b_has_op_q;
  entry_t b_entry;
  mshr_op_t b_op;
  op_index_t b_merges_now;
  logic b_active;
  logic b_done;
  logic b_to_c;
  logic b_fill_request;
  fill_req_t b_fill;
  logic b_wbuf;
  logic b_port_ready;
  logic b_write_done;
  write_done_t b_write_done_data;
  run_event_t b_event;
  logic c_valid_q;
  logic c_captured_q;
  index_t c_id_q;
  logic [Entries-1:0] c_select_q;
  op_index_t c_next_q;
  port_id_t c_port_q;
  slot_t c_slot_q;
  line_data_t c_data_q;
  line_mask_t c_mask_q;
  entry_t c_entry;
  line_addr_t c_addr_q;
  op_index_t c_merges_now;
  logic c_done;
  run_event_t c_event;
  run_event_t run_event;

  // Fill path arbitration
  logic runner_request;
  fill_req_t runner_fill;
  logic grant_data;
  logic data_fill_fire;
  logic runner_fill_fire;
  logic locked_q;
  logic lock_data_q;
  logic prefer_data_q;

  function automatic logic owns(mesi_e state);
    return (state == StateE) || (state == StateM);
  endfunction

  assign entry_q = entry_i;
  assign merge_fire = merge_fire_i;
  assign merge_index = merge_index_i;
  assign run_valid = run_valid_i;
  assign run_head = run_head_i;
  assign list_op = list_op_i;
  assign data_request = data_request_i;
  assign data_fill = data_fill_i;

  // Stage A: read the next operation of the entry at the head
  assign run_entry = entry_q[run_head];
  assign run_pop = run_valid && (!b_valid_q || b_done);
  assign list_read = run_pop && (run_entry.next != '0);
  assign list_read_addr = {run_head, PositionBits'(run_entry.next - 1'b1)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_next_q <= '0;
      b_has_op_q <= 1'b0;
    end else if (!b_valid_q || b_done) begin
      b_valid_q <= run_pop;
      b_id_q <= run_head;
      b_next_q <= run_entry.next;
      b_has_op_q <= (run_entry.next <= run_entry.merges);
    end
  end

  // Keep the ids of stages B and C one-hot as well, so that their entry
  // reads are AND-OR trees that start at flops, ahead of the fill path
  // arbitration and the requeue into the run queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_select_q <= '0;
    end else if (!b_valid_q || b_done) begin
      b_select_q <= '0;
      if (run_pop) begin
        b_select_q[run_head] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_select_q <= '0;
    end else if (b_to_c) begin
      c_select_q <= b_select_q;
    end else if (c_done) begin
      c_select_q <= '0;
    end
  end

  // Stage B: answer, read, start a write or take the upgrade step. The line
  // and the primary come from the RAM copy read in stage A.
  always_comb begin
    b_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      b_entry = b_entry | (entry_q[i] & {$bits(entry_t) {b_select_q[i]}});
    end
    b_entry.addr = run_info_i.addr;
  end

  assign b_op = (b_next_q == '0) ? run_info_i.primary : list_op;
  assign b_merges_now = b_entry.merges + op_index_t'(merge_fire && (merge_index == b_id_q));
  assign b_active = b_valid_q && !c_valid_q;

  always_comb begin
    b_done = 1'b0;
    b_to_c = 1'b0;
    b_fill_request = 1'b0;
    b_fill = '0;
    b_wbuf = 1'b0;
    b_write_done = 1'b0;
    b_write_done_data = '0;
    b_event = '0;
    b_event.id = mshr_id_t'(b_id_q);
    b_event.next = b_next_q + 1'b1;
    b_event.requeue = ((b_next_q + 1'b1) <= b_merges_now);
    b_event.finish = !b_event.requeue;

    b_fill.addr = b_entry.addr;
    b_fill.way = b_entry.way;
    b_fill.poison = b_entry.poison;
    b_fill.port = b_op.port;
    b_fill.slot = b_op.slot;
    if (b_entry.error) begin
      b_fill.kind = FillForward;
      b_fill.forward = 1'b1;
      b_fill.error = 1'b1;
    end else begin
      b_fill.kind = FillRead;
    end

    b_write_done_data.port  = b_op.port;
    b_write_done_data.slot  = b_op.slot;
    b_write_done_data.error = b_entry.error;

    if (b_active) begin
      if (!b_has_op_q) begin
        // Nothing left, unless S3 merged since stage A looked
        b_done = 1'b1;
        b_event.valid = 1'b1;
        b_event.requeue = (b_next_q <= b_merges_now);
        b_event.finish = !b_event.requeue;
      end else if (b_op.write && (b_entry.error || b_entry.to_evict)) begin
        b_done = 1'b1;
        b_write_done = 1'b1;
        b_event.valid = 1'b1;
        b_event.answered = 1'b1;
      end else if (b_entry.error || !b_op.write) begin
        b_fill_request = 1'b1;
        if (runner_fill_fire) begin
          b_done = 1'b1;
          b_event.valid = 1'b1;
          b_event.answered = 1'b1;
        end
      end else if (!owns(b_entry.state)) begin
        // A write under S: write S to the tag array, then upgrade
        b_done = 1'b1;
        b_event.valid = 1'b1;
        b_event.requeue = 1'b0;
        b_event.finish = 1'b0;
        b_event.step = 1'b1;
        b_event.full = b_op.full;
      end else begin
        b_wbuf = 1'b1;
        if (b_port_ready) begin
          b_done = 1'b1;
          b_to_c = 1'b1;
        end
      end
    end
  end

  // Select the port of the write
  always_comb begin
    b_port_ready = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      if (b_op.port == port_id_t'(p)) begin
        b_port_ready = wbuf_read_ready_i[p];
      end
    end
  end

  assign wbuf_read_valid_o = b_wbuf;
  assign wbuf_read_port_o  = b_op.port;
  assign wbuf_read_slot_o  = b_op.slot;

  // Stage C: take the write data one cycle after the read, then write it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_captured_q <= 1'b0;
      c_id_q <= '0;
      c_next_q <= '0;
      c_port_q <= '0;
      c_slot_q <= '0;
    end else if (b_to_c) begin
      c_valid_q <= 1'b1;
      c_captured_q <= 1'b0;
      c_id_q <= b_id_q;
      c_next_q <= b_next_q;
      c_port_q <= b_op.port;
      c_slot_q <= b_op.slot;
    end else if (c_done) begin
      c_valid_q <= 1'b0;
      c_captured_q <= 1'b0;
    end else if (c_valid_q) begin
      c_captured_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_to_c) begin
      c_addr_q <= b_entry.addr;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Ports; p++) begin
      if (c_valid_q && !c_captured_q && (c_port_q == port_id_t'(p))) begin
        c_data_q <= wbuf_data_i[p];
        c_mask_q <= wbuf_mask_i[p];
      end
    end
  end

  always_comb begin
    c_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      c_entry = c_entry | (entry_q[i] & {$bits(entry_t) {c_select_q[i]}});
    end
  end

  assign c_merges_now = c_entry.merges + op_index_t'(merge_fire && (merge_index == c_id_q));
  assign c_done = c_valid_q && c_captured_q && runner_fill_fire;

  always_comb begin
    c_event = '0;
    c_event.valid = c_done;
    c_event.id = mshr_id_t'(c_id_q);
    c_event.answered = 1'b1;
    c_event.next = c_next_q + 1'b1;
    c_event.wrote = 1'b1;
    c_event.full = &c_mask_q;
    c_event.requeue = ((c_next_q + 1'b1) <= c_merges_now);
    c_event.finish = !c_event.requeue;
  end

  assign run_event = c_valid_q ? c_event : b_event;

  always_comb begin
    runner_fill = b_fill;
    if (c_valid_q) begin
      runner_fill = '0;
      runner_fill.kind = FillWrite;
      runner_fill.addr = c_addr_q;
      runner_fill.way = c_entry.way;
      runner_fill.poison = c_entry.poison;
      runner_fill.port = c_port_q;
      runner_fill.slot = c_slot_q;
      runner_fill.mask = c_mask_q;
      runner_fill.data = c_data_q;
    end
  end

  assign runner_request = c_valid_q ? c_captured_q : b_fill_request;

  // Fill path: data and runner alternate under contention, and a request
  // that is not taken keeps the path until it is
  assign grant_data = locked_q ? lock_data_q : (data_request && (!runner_request || prefer_data_q));

  // Show data whose entry has no GO yet only in a cycle the fill path takes
  // it. Such data is never held, so a GO that fails its entry can always
  // withdraw it. The fill path's ready must not depend on its valid.
  assign data_shown = data_request && !data_cancel_i && (!data_before_go_i || fill_ready_i);
  assign fill_valid_o = grant_data ? data_shown : runner_request;
  assign fill_o = grant_data ? data_fill : runner_fill;
  assign data_fill_fire = grant_data && data_request && !data_cancel_i && fill_ready_i;
  assign runner_fill_fire = !grant_data && runner_request && fill_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      lock_data_q <= 1'b0;
      prefer_data_q <= 1'b1;
    end else begin
      locked_q <= fill_valid_o && !fill_ready_i;
      lock_data_q <= grant_data;
      if (data_fill_fire) begin
        prefer_data_q <= 1'b0;
      end else if (runner_fill_fire) begin
        prefer_data_q <= 1'b1;
      end
    end
  end

  // Outputs
  assign run_pop_o = run_pop;
  assign list_read_o = list_read;
  assign list_read_addr_o = list_read_addr;
  assign data_fill_fire_o = data_fill_fire;
  assign run_event_o = run_event;
  assign write_done_valid_o = c_done || b_write_done;
  assign write_done_o = c_done ? write_done_t
'{port: c_port_q, slot: c_slot_q, error: 1'b0}
      : b_write_done_data;
  assign write_busy_o = c_valid_q;
  assign write_id_o = c_id_q;

  // Assertions
  `AU_ASSERT_KNOWN(outputs_known, {run_pop_o, fill_valid_o, wbuf_read_valid_o, write_done_valid_o})
  `AU_ASSERT_STABLE_VALID(fill_stable, fill_valid_o, fill_ready_i, fill_o)
  `AU_ASSERT_STABLE_VALID(wbuf_read_stable, wbuf_read_valid_o, b_port_ready, {wbuf_read_port_o,
                                                                              wbuf_read_slot_o})
  `AU_ASSERT(wbuf_port_exists, wbuf_read_valid_o |-> (int'(wbuf_read_port_o) < int'(Ports)))
  `AU_ASSERT(one_runner_event, !(c_valid_q && b_event.valid))
  `AU_ASSERT(b_select_matches,
             b_valid_q ? (b_select_q == (Entries'(1) << b_id_q)) : (b_select_q == '0))
  `AU_ASSERT(c_select_matches,
             c_valid_q ? (c_select_q == (Entries'(1) << c_id_q)) : (c_select_q == '0))
  `AU_ASSERT(held_data_not_cancelled, (locked_q && lock_data_q) |-> !data_cancel_i)
  `AU_ASSERT(held_data_has_go, (locked_q && lock_data_q) |-> !data_before_go_i)

endmodule
