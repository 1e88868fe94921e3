// Replay queue tracked-operation harness

module replay_order_fv
  import au_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     issue_valid_i,
    input line_addr_t               issue_addr_i,
    input logic         [3:0]       stage_valid_i,
    input line_addr_t   [3:0]       stage_addr_i,
    input logic                     fill_pending_i,
    input line_addr_t               fill_pending_addr_i,
    input logic                     result_valid_i,
    input pipe_result_t             result_i,
    input line_addr_t               lookup_addr_i,
    input logic                     mshr_release_valid_i,
    input line_addr_t               mshr_release_addr_i,
    input logic                     evict_release_valid_i,
    input line_addr_t               evict_release_addr_i,
    input logic                     home_release_valid_i,
    input line_addr_t               home_release_addr_i,
    input logic                     flip_end_valid_i,
    input logic                     take_i,
    input logic                     track_i
);

  function automatic au_cfg_t formal_cfg();
    au_cfg_t cfg;
    cfg = AuCfgSmall;
    cfg.NumSets = 4;
    cfg.ReplaySlots = 3;
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = formal_cfg();
  localparam int unsigned Slots = Cfg.ReplaySlots;
  localparam int unsigned CountWidth = $clog2(Slots + 1);

  logic lookup_hit;
  logic pick_valid;
  pipe_op_t pick_op;
  logic pick_take;
  logic [CountWidth-1:0] free_count;

  assign pick_take = pick_valid && take_i;

  au_req_replay #(
      .Cfg(Cfg)
  ) u_replay (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .issue_valid_i        (issue_valid_i),
      .issue_addr_i         (issue_addr_i),
      .stage_valid_i        (stage_valid_i),
      .stage_addr_i         (stage_addr_i),
      .fill_pending_i       (fill_pending_i),
      .fill_pending_addr_i  (fill_pending_addr_i),
      .result_valid_i       (result_valid_i),
      .result_i             (result_i),
      .lookup_addr_i        (lookup_addr_i),
      .lookup_hit_o         (lookup_hit),
      .mshr_release_valid_i (mshr_release_valid_i),
      .mshr_release_addr_i  (mshr_release_addr_i),
      .evict_release_valid_i(evict_release_valid_i),
      .evict_release_addr_i (evict_release_addr_i),
      .home_release_valid_i (home_release_valid_i),
      .home_release_addr_i  (home_release_addr_i),
      .flip_end_valid_i     (flip_end_valid_i),
      .pick_valid_o         (pick_valid),
      .pick_op_o            (pick_op),
      .pick_take_i          (pick_take),
      .free_count_o         (free_count)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // Results of the queue's own operations, classified as the queue does
  logic replay_result;
  logic port_push;
  logic [1:0] result_slot;
  assign replay_result = result_valid_i && (result_i.op.source == SrcReplay) &&
      (result_i.outcome != OutcomeRetry);
  assign port_push = result_valid_i && (result_i.op.source == SrcPort) &&
      (result_i.outcome == OutcomeReplay);
  assign result_slot = result_i.op.replay_id[1:0];

  // Operations taken from the queue and not yet back from S3
  logic [Slots-1:0] in_flight_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      if (replay_result) in_flight_q[result_slot] <= 1'b0;
      if (pick_take) in_flight_q[pick_op.replay_id[1:0]] <= 1'b1;
    end
  end

  // The pipeline returns each taken operation once, unchanged, and the
  // arbiter admits a port operation only while a slot is free
  always_comb begin
    if (rst_ni) begin
      if (result_valid_i && (result_i.op.source == SrcReplay)) begin
        assume (result_i.outcome != OutcomeRetry);
        assume (result_i.op.replay_id < Slots);
        assume (in_flight_q[result_slot]);
        assume (result_i.op == u_replay.op_q[result_slot]);
      end
      if (port_push) assume (free_count != 0);
    end
  end

  // Follow one operation from its push to its last pick
  pipe_op_t expected_op;
  logic tracking_q;
  logic done_q;
  logic [1:0] tracked_slot_q;
  pipe_op_t tracked_op_q;
  logic [Slots-1:0] earlier_q;
  logic [Slots-1:0] same_line_now;
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      same_line_now[slot] = u_replay.valid_q[slot] &&
          (u_replay.op_q[slot].addr == result_i.op.addr);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      done_q <= 1'b0;
      earlier_q <= '0;
    end else begin
      if (replay_result && (result_i.outcome == OutcomeDone)) begin
        earlier_q[result_slot] <= 1'b0;
        if (tracking_q && (result_slot == tracked_slot_q)) begin
          tracking_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
      if (port_push && track_i && !tracking_q && !done_q) begin
        tracking_q <= 1'b1;
        tracked_slot_q <= u_replay.free_slot;
        tracked_op_q <= result_i.op;
        earlier_q <= same_line_now;
      end
    end
  end

  always_comb begin
    expected_op = tracked_op_q;
    expected_op.source = SrcReplay;
    expected_op.replay_id = replay_id_t'(tracked_slot_q);
  end

  // Properties
  logic tracked_pick;
  assign tracked_pick = tracking_q && pick_valid && (pick_op.replay_id[1:0] == tracked_slot_q);
  always_comb begin
    if (rst_ni) begin
      assert (free_count == Slots - $countones(u_replay.valid_q));
      if (pick_valid) assert (!in_flight_q[pick_op.replay_id[1:0]]);
      if (tracking_q) begin
        assert (u_replay.valid_q[tracked_slot_q]);
        assert (u_replay.op_q[tracked_slot_q] == expected_op);
      end
      if (tracked_pick) begin
        assert (pick_op == expected_op);
        assert (earlier_q == '0);
      end
    end
  end

endmodule
