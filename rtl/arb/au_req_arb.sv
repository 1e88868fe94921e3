// Request arbiter

`include "au_assert.svh"

module au_req_arb
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ports = Cfg.NumPorts
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Accelerator ports
    input  logic     [Ports-1:0] port_op_valid_i,
    output logic     [Ports-1:0] port_op_ready_o,
    input  line_op_t [Ports-1:0] port_op_i,

    // Snoops, host accesses and walk steps
    input  logic     snoop_op_valid_i,
    output logic     snoop_op_ready_o,
    input  pipe_op_t snoop_op_i,
    input  logic     host_op_valid_i,
    output logic     host_op_ready_o,
    input  pipe_op_t host_op_i,
    input  logic     walk_op_valid_i,
    output logic     walk_op_ready_o,
    input  pipe_op_t walk_op_i,

    // Scrub requests from the data array
    input  logic   scrub_valid_i,
    output logic   scrub_ready_o,
    input  scrub_t scrub_i,

    // Pipeline occupancy
    input logic       [3:0] stage_valid_i,
    input line_addr_t [3:0] stage_addr_i,
    input logic       [2:0] stage_accel_i,
    input logic             fill_pending_i,
    input line_addr_t       fill_pending_addr_i,
    input logic             fill_next_valid_i,
    input line_addr_t       fill_next_addr_i,

    // Issue into S1
    output logic     issue_valid_o,
    output pipe_op_t issue_o,

    // S3 results and the replay lookup
    input  logic         result_valid_i,
    input  pipe_result_t result_i,
    input  line_addr_t   replay_lookup_addr_i,
    output logic         replay_lookup_hit_o,

    // Releases
    input logic       mshr_release_valid_i,
    input line_addr_t mshr_release_addr_i,
    input logic       evict_release_valid_i,
    input line_addr_t evict_release_addr_i,
    input logic       home_release_valid_i,
    input line_addr_t home_release_addr_i,

    // End of a bias flip
    input logic flip_end_valid_i
);

  localparam int unsigned SetBits = $clog2(Cfg.NumSets);
  localparam int unsigned ReplayCountWidth = $clog2(Cfg.ReplaySlots + 1);
  localparam int unsigned PortIndexWidth = (Ports > 1) ? $clog2(Ports) : 1;

  logic replay_valid;
  pipe_op_t replay_op;
  logic replay_take;
  logic [ReplayCountWidth-1:0] replay_free;
  logic [1:0] accel_in_flight;
  logic admit;

  logic snoop_pick;
  logic host_pick;
  logic walk_pick;
  logic scrub_pick;
  logic replay_pick;
  logic port_pick;
  pipe_op_t scrub_op;
  pipe_op_t [Ports-1:0] port_pipe_op;

  logic [Ports-1:0] port_request;
  logic [Ports-1:0] port_grant;
  logic [PortIndexWidth-1:0] port_index;

  // Interlock state of the current cycle, registered from the entering operations
  logic [3:0] stage_valid_d, stage_valid_q;
  line_addr_t [3:0] stage_addr_d, stage_addr_q;
  logic [2:0] stage_accel_d, stage_accel_q;
  logic fill_valid_q;
  line_addr_t fill_addr_q;

  function automatic logic same_set(line_addr_t left, line_addr_t right);
    return left[SetBits-1:0] == right[SetBits-1:0];
  endfunction

  function automatic logic set_busy(line_addr_t addr);
    logic busy;
    busy = fill_valid_q && same_set(addr, fill_addr_q);
    for (int stage = 0; stage < 4; stage++) begin
      if (stage_valid_q[stage] && same_set(addr, stage_addr_q[stage])) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  // Shift the stage copies as the tag pipeline does. The picked operation
  // enters S1, and every other one moves down a stage.
  always_comb begin
    stage_valid_d = {stage_valid_i[2:0], issue_valid_o};
    stage_addr_d  = {stage_addr_i[2:0], issue_o.addr};
    stage_accel_d = {stage_accel_i[1:0], issue_valid_o && (issue_o.source == SrcPort)};
  end

  // Load the fill copy from the MSHR file's next pending fill tag write, so it
  // holds the write that the tag pipeline sees in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_addr_q  <= '0;
      stage_accel_q <= '0;
      fill_valid_q  <= 1'b0;
      fill_addr_q   <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
      stage_addr_q  <= stage_addr_d;
      stage_accel_q <= stage_accel_d;
      fill_valid_q  <= fill_next_valid_i;
      fill_addr_q   <= fill_next_addr_i;
    end
  end

  // Replay queue
  au_req_replay #(
      .Cfg(Cfg)
  ) u_replay (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .issue_valid_i        (issue_valid_o),
      .issue_addr_i         (issue_o.addr),
      .stage_valid_i        (stage_valid_q),
      .stage_addr_i         (stage_addr_q),
      .fill_pending_i       (fill_valid_q),
      .fill_pending_addr_i  (fill_addr_q),
      .result_valid_i       (result_valid_i),
      .result_i             (result_i),
      .lookup_addr_i        (replay_lookup_addr_i),
      .lookup_hit_o         (replay_lookup_hit_o),
      .mshr_release_valid_i (mshr_release_valid_i),
      .mshr_release_addr_i  (mshr_release_addr_i),
      .evict_release_valid_i(evict_release_valid_i),
      .evict_release_addr_i (evict_release_addr_i),
      .home_release_valid_i (home_release_valid_i),
      .home_release_addr_i  (home_release_addr_i),
      .flip_end_valid_i     (flip_end_valid_i),
      .pick_valid_o         (replay_valid),
      .pick_op_o            (replay_op),
      .pick_take_i          (replay_take),
      .free_count_o         (replay_free)
  );

  // Admit a port operation only while every one in flight could still replay
  assign accel_in_flight = 2'(stage_accel_q[0]) + 2'(stage_accel_q[1]) + 2'(stage_accel_q[2]);
  assign admit = (replay_free > ReplayCountWidth'(accel_in_flight));

  // Turn scrub and port requests into pipeline operations
  always_comb begin
    scrub_op = '0;
    scrub_op.source = SrcScrub;
    scrub_op.kind = OpScrub;
    scrub_op.addr = scrub_i.addr;
    scrub_op.way = scrub_i.way;
    for (int port = 0; port < Ports; port++) begin
      port_pipe_op[port] = '0;
      port_pipe_op[port].source = SrcPort;
      port_pipe_op[port].kind = port_op_i[port].write ? OpWrite : OpRead;
      port_pipe_op[port].policy = port_op_i[port].policy;
      port_pipe_op[port].full = port_op_i[port].full;
      port_pipe_op[port].addr = port_op_i[port].addr;
      port_pipe_op[port].port = port_op_i[port].port;
      port_pipe_op[port].slot = port_op_i[port].slot;
    end
  end

  // Round robin among the ports that may go
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_request[port] = init_done_i && admit && port_op_valid_i[port] &&
          !set_busy(port_op_i[port].addr);
    end
  end

  au_rr_arb #(
      .Inputs(Ports)
  ) u_port_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (port_request),
      .advance_i    (port_pick),
      .grant_o      (port_grant),
      .grant_index_o(port_index)
  );

  // Pick the first source in priority order whose set is free
  assign snoop_pick = init_done_i && snoop_op_valid_i && !set_busy(snoop_op_i.addr);
  assign host_pick = init_done_i && !snoop_pick && host_op_valid_i && !set_busy(host_op_i.addr);
  assign walk_pick = init_done_i && !snoop_pick && !host_pick && walk_op_valid_i && !set_busy(
      walk_op_i.addr
  );
  assign scrub_pick = init_done_i && !snoop_pick && !host_pick && !walk_pick && scrub_valid_i &&
      !set_busy(
      scrub_i.addr
  );
  assign replay_pick = init_done_i && !snoop_pick && !host_pick && !walk_pick && !scrub_pick &&
      replay_valid;
  assign port_pick = !snoop_pick && !host_pick && !walk_pick && !scrub_pick && !replay_pick &&
      (|port_request);

  assign snoop_op_ready_o = snoop_pick;
  assign host_op_ready_o = host_pick;
  assign walk_op_ready_o = walk_pick;
  assign scrub_ready_o = scrub_pick;
  assign replay_take = replay_pick;
  assign port_op_ready_o = port_pick ? port_grant : '0;

  // Issue
  assign issue_valid_o = snoop_pick || host_pick || walk_pick || scrub_pick || replay_pick ||
      port_pick;

  // Select the picked operation as an AND-OR of one-hot picks, so every field
  // passes one level of selection after the pick
  function automatic pipe_op_t select_op(logic pick, pipe_op_t op);
    return pick ? op : '0;
  endfunction

  always_comb begin
    pipe_op_t snoop_issue;
    pipe_op_t host_issue;
    pipe_op_t walk_issue;

    snoop_issue = snoop_op_i;
    snoop_issue.source = SrcSnoop;
    host_issue = host_op_i;
    host_issue.source = SrcHost;
    walk_issue = walk_op_i;
    walk_issue.source = SrcWalk;

    issue_o = select_op(snoop_pick, snoop_issue) | select_op(host_pick, host_issue) |
        select_op(walk_pick, walk_issue) | select_op(scrub_pick, scrub_op) |
        select_op(replay_pick, replay_op);
    for (int port = 0; port < Ports; port++) begin
      issue_o = issue_o | select_op(port_pick && port_grant[port], port_pipe_op[port]);
    end
  end

  // Assertions
  `AU_ASSERT_INIT(ports_in_range, (Ports >= 1) && (Ports <= MaxPorts))
  `AU_ASSERT_KNOWN(issue_valid_known, issue_valid_o)
  `AU_ASSERT(no_issue_before_init, !init_done_i |-> !issue_valid_o)
  `AU_ASSERT_ONEHOT0(one_source, {snoop_pick, host_pick, walk_pick, scrub_pick, replay_pick,
                                  port_pick})
  `AU_ASSERT_ONEHOT0(one_port, port_op_ready_o)
  `AU_ASSERT(issue_set_free, issue_valid_o |-> !set_busy(issue_o.addr))
  `AU_ASSERT(stage_copy_valid, stage_valid_q == stage_valid_i)
  `AU_ASSERT(stage_copy_accel, stage_accel_q == stage_accel_i)
  for (genvar stage = 0; stage < 4; stage++) begin : g_stage_check
    `AU_ASSERT(stage_copy_addr,
               stage_valid_i[stage] |-> (stage_addr_q[stage] == stage_addr_i[stage]))
    `AU_ASSERT(
        issue_clear_of_stage,
        (issue_valid_o && stage_valid_i[stage]) |-> !same_set(issue_o.addr, stage_addr_i[stage]))
  end
  `AU_ASSERT(fill_copy_valid, fill_valid_q == fill_pending_i)
  `AU_ASSERT(fill_copy_addr, fill_pending_i |-> (fill_addr_q == fill_pending_addr_i))
  `AU_ASSERT(issue_clear_of_fill, (issue_valid_o && fill_pending_i) |-> !same_set(
                                  issue_o.addr, fill_pending_addr_i))
  `AU_ASSERT(port_admitted, port_pick |-> admit)
  `AU_ASSERT(port_ready_needs_valid, (port_op_ready_o & ~port_op_valid_i) == '0)
  `AU_ASSERT(port_op_from_its_port,
             port_pick |-> (port_op_i[port_index].port == port_id_t'(port_index)))
  `AU_COVER(port_refused_by_admission, (|port_op_valid_i) && init_done_i && !admit)
  `AU_COVER(replay_issued, replay_pick)

endmodule
