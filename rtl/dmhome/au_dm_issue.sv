// Device-memory home issue stages

`include "au_assert.svh"

module au_dm_issue
  import au_pkg::*;
  import au_mem_pkg::*;
  import au_dm_pkg::*;
#(
    parameter int unsigned Trackers = 32,
    localparam int unsigned TrackerWidth = (Trackers > 1) ? $clog2(Trackers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Trackers that wait for the issue stages, and their fields
    input logic          [Trackers-1:0] want_issue_i,
    input track_action_e [Trackers-1:0] action_i,
    input track_kind_e   [Trackers-1:0] kind_i,
    input line_addr_t    [Trackers-1:0] addr_i,
    input logic          [Trackers-1:0] poison_i,
    input logic          [Trackers-1:0] full_i,
    input line_mask_t    [Trackers-1:0] mask_i,

    // Line RAM writes: host write data at intake, a dirty line at its
    // return, and read data from memory that the DRS queue could not take
    input logic                          rwd_pop_i,
    input logic       [TrackerWidth-1:0] rwd_tracker_i,
    input line_data_t                    rwd_data_i,
    input logic                          host_line_valid_i,
    input host_line_t                    host_line_i,
    input logic                          answer_write_i,
    input logic       [TrackerWidth-1:0] answer_tracker_i,
    input line_data_t                    answer_data_i,

    // First stage
    output logic                    issue_fire_o,
    output logic [TrackerWidth-1:0] issue_pick_o,
    output logic                    first_valid_o,
    output logic [TrackerWidth-1:0] first_tracker_o,

    // Second stage and its destinations
    input  logic                             drs_ready_i,
    input  logic                             ndr_ready_i,
    output logic                             second_valid_o,
    output logic                             second_leave_o,
    output logic                             second_bounce_o,
    output logic                             second_mem_o,
    output logic                             second_drs_o,
    output logic                             second_ndr_o,
    output logic          [TrackerWidth-1:0] second_tracker_o,
    output track_action_e                    second_action_o,
    output line_data_t                       second_data_o,

    // Host-path memory requests, reads and writes on paths of their own
    output logic     read_full_o,
    output logic     write_full_o,
    output logic     mem_rd_req_valid_o,
    input  logic     mem_rd_req_ready_i,
    output mem_req_t mem_rd_req_o,
    output logic     mem_wr_req_valid_o,
    input  logic     mem_wr_req_ready_i,
    output mem_req_t mem_wr_req_o
);

  // The arbiter holds a kind while its memory queue is full, and a pick takes
  // three cycles to reach the queue, so four entries keep the master supplied
  // when it takes requests in consecutive cycles.
  localparam int unsigned MemQueueDepth = 4;

  typedef logic [TrackerWidth-1:0] index_t;

  typedef struct packed {
    line_addr_t      addr;
    mem_client_tag_t tag;
  } read_entry_t;

  logic [Trackers-1:0] issue_grant;
  logic issue_any;
  logic first_valid_q;
  index_t first_tracker_q;
  logic second_valid_q;
  index_t second_tracker_q;
  track_action_e second_action_q;
  line_data_t second_data_q;
  logic first_advance;
  index_t line_tracker;

  // Memory request queues
  logic second_read;
  logic second_write;
  logic read_room;
  logic write_room;
  read_entry_t read_push;
  read_entry_t read_head;
  mem_req_t write_push;

  // Line RAM
  logic ram_write;
  index_t ram_waddr;
  line_data_t ram_wdata;
  line_data_t ram_wmask;
  line_data_t ram_rdata;
  line_data_t merge_mask;

  // Pick a tracker for the issue stages
  au_rr_arb #(
      .Inputs(Trackers)
  ) u_issue_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (want_issue_i),
      .advance_i    (issue_fire_o),
      .grant_o      (issue_grant),
      .grant_index_o(issue_pick_o)
  );

  assign issue_any = |want_issue_i;

  // The first stage reads the line RAM, and the second hands the result to
  // its destination queue
  assign second_read = (second_action_q == ActionMemRead);
  assign second_write = (second_action_q == ActionMemWrite);
  assign second_mem_o = second_read || second_write;
  assign second_drs_o = (second_action_q == ActionDrsLine) || (second_action_q == ActionDrsPoison);
  assign second_ndr_o = (second_action_q == ActionNdr);
  assign second_leave_o = second_valid_q && ((second_read && read_room) ||
                                             (second_write && write_room) ||
                                             (second_drs_o && drs_ready_i) ||
                                             (second_ndr_o && ndr_ready_i));
  // Send a tracker whose queue is full back to wait for its turn, so that
  // the stages never wait for a starved S2M channel or a memory that takes
  // no more of one kind
  assign second_bounce_o = second_valid_q && ((second_read && !read_room) ||
                                              (second_write && !write_room) ||
                                              (second_drs_o && !drs_ready_i) ||
                                              (second_ndr_o && !ndr_ready_i));
  assign first_advance = first_valid_q && (!second_valid_q || second_leave_o || second_bounce_o);
  assign issue_fire_o = issue_any && (!first_valid_q || first_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (issue_fire_o) begin
        first_valid_q <= 1'b1;
      end else if (first_advance) begin
        first_valid_q <= 1'b0;
      end
      if (first_advance) begin
        second_valid_q <= 1'b1;
      end else if (second_leave_o || second_bounce_o) begin
        second_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire_o) begin
      first_tracker_q <= issue_pick_o;
    end
    if (first_advance) begin
      second_tracker_q <= first_tracker_q;
      second_action_q <= action_i[first_tracker_q];
      second_data_q <= ram_rdata;
    end
  end

  assign first_valid_o = first_valid_q;
  assign first_tracker_o = first_tracker_q;
  assign second_valid_o = second_valid_q;
  assign second_tracker_o = second_tracker_q;
  assign second_action_o = second_action_q;
  assign second_data_o = second_data_q;

  // Queue the memory request of the second stage by its kind. The queues'
  // room depends on their fill level only, so the memory master's ready
  // stops at the queues.
  assign read_push = '{addr: addr_i[second_tracker_q], tag: mem_client_tag_t'(second_tracker_q)};

  always_comb begin
    write_push = '0;
    write_push.write = 1'b1;
    write_push.addr = addr_i[second_tracker_q];
    write_push.tag = mem_client_tag_t'(second_tracker_q);
    write_push.poison = poison_i[second_tracker_q];
    write_push.mask = full_i[second_tracker_q] ? '1 : mask_i[second_tracker_q];
    write_push.data = second_data_q;
  end

  au_fifo #(
      .T    (read_entry_t),
      .Depth(MemQueueDepth)
  ) u_read_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(second_valid_q && second_read),
      .push_ready_o(read_room),
      .push_data_i (read_push),
      .pop_valid_o (mem_rd_req_valid_o),
      .pop_ready_i (mem_rd_req_ready_i),
      .pop_data_o  (read_head),
      .count_o     ()
  );

  au_fifo #(
      .T    (mem_req_t),
      .Depth(MemQueueDepth)
  ) u_write_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(second_valid_q && second_write),
      .push_ready_o(write_room),
      .push_data_i (write_push),
      .pop_valid_o (mem_wr_req_valid_o),
      .pop_ready_i (mem_wr_req_ready_i),
      .pop_data_o  (mem_wr_req_o),
      .count_o     ()
  );

  always_comb begin
    mem_rd_req_o = '0;
    mem_rd_req_o.addr = read_head.addr;
    mem_rd_req_o.tag = read_head.tag;
  end

  assign read_full_o  = !read_room;
  assign write_full_o = !write_room;

  // Line RAM: write data at intake, the cached line at its return, read
  // data kept for a later DRS
  assign line_tracker = index_t'(host_line_i.tracker);

  always_comb begin
    for (int index = 0; index < LineBytes; index++) begin
      merge_mask[index*8+:8] = {8{!mask_i[line_tracker][index]}};
    end
  end

  always_comb begin
    ram_write = 1'b0;
    ram_waddr = rwd_tracker_i;
    ram_wdata = rwd_data_i;
    ram_wmask = '1;
    if (host_line_valid_i && host_line_i.dirty) begin
      ram_write = 1'b1;
      ram_waddr = line_tracker;
      ram_wdata = host_line_i.data;
      ram_wmask = (kind_i[line_tracker] == TrackWrite) ? merge_mask : '1;
    end else if (answer_write_i) begin
      ram_write = 1'b1;
      ram_waddr = answer_tracker_i;
      ram_wdata = answer_data_i;
    end else if (rwd_pop_i) begin
      ram_write = 1'b1;
    end
  end

  au_ram_1r1w #(
      .Depth(Trackers),
      .Width(LineBits)
  ) u_line_ram (
      .clk_i  (clk_i),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .read_i (issue_fire_o),
      .raddr_i(issue_pick_o),
      .rdata_o(ram_rdata)
  );

  // Assertions
  `AU_ASSERT_KNOWN(control_known, {mem_rd_req_ready_i, mem_wr_req_ready_i, issue_fire_o,
                                   second_leave_o})
  `AU_ASSERT_STABLE_VALID(mem_rd_req_held, mem_rd_req_valid_o, mem_rd_req_ready_i, mem_rd_req_o)
  `AU_ASSERT_STABLE_VALID(mem_wr_req_held, mem_wr_req_valid_o, mem_wr_req_ready_i, mem_wr_req_o)
  `AU_ASSERT(second_never_waits, second_valid_q |-> (second_leave_o || second_bounce_o))
  `AU_ASSERT(bounce_not_leave, !(second_bounce_o && second_leave_o))
  `AU_ASSERT(answer_write_alone,
             answer_write_i |-> !(rwd_pop_i || (host_line_valid_i && host_line_i.dirty)))
  `AU_ASSERT(one_destination, second_valid_q |-> $onehot({second_mem_o, second_drs_o, second_ndr_o}
                                                            ))

endmodule
