// Bias flip engine

`include "au_assert.svh"

module au_bias_flip
  import au_pkg::*;
  import au_cxl_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned RecallSlots = 64,
    parameter int unsigned DrainCycles = 8,
    localparam int unsigned RspLanes = Cfg.H2dRspLanes
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     init_done_i,
    input csr_cfg_t cfg_i,

    // Software flips
    input  logic         flip_req_valid_i,
    output logic         flip_req_ready_o,
    input  flip_req_t    flip_req_i,
    output flip_status_t flip_status_o,

    // Flips and cancels from the device-memory home
    input  logic        home_flip_valid_i,
    output logic        home_flip_ready_o,
    input  granule_id_t home_flip_granule_i,

    // The home's intake is stalled
    input logic home_stalled_i,

    // A caching home lookup that found this flip to device bias running, and
    // a caching M2S read of the blocked granule crossing the port
    input logic lookup_cancel_i,
    input logic m2s_cancel_i,

    // Bias check of a software flip: the home holds its lookups for a cycle,
    // the engine reads the home copy in the next and decides on the answer
    output logic check_hold_o,
    output logic check_read_o,
    input  logic check_device_i,

    // Running flip, its blocked lines and its end
    output logic        active_o,
    output logic        block_valid_o,
    output logic        ending_o,
    output logic        to_device_o,
    output granule_id_t granule_o,
    output line_addr_t  block_base_o,
    output line_addr_t  block_mask_o,
    input  logic        mshr_in_granule_i,
    input  logic        evict_in_granule_i,
    input  logic        home_in_granule_i,
    input  logic        home_pending_i,
    output logic        write_valid_o,
    output granule_id_t write_granule_o,
    output logic        write_device_o,
    output logic        flip_end_valid_o,
    output granule_id_t flip_end_granule_o,

    // Granule whose cancelled flip still has recalls outstanding
    output logic        drain_valid_o,
    output granule_id_t drain_granule_o,

    // Walker client
    output logic      walk_req_valid_o,
    input  logic      walk_req_ready_i,
    output walk_req_t walk_req_o,
    input  logic      walk_done_i,

    // Recalls through the host request agent
    output logic                    recall_valid_o,
    input  logic                    recall_ready_i,
    output d2h_req_t                recall_o,
    input  logic     [RspLanes-1:0] recall_go_valid_i,
    input  h2d_rsp_t [RspLanes-1:0] recall_go_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned RecallSlotWidth = (RecallSlots > 1) ? $clog2(RecallSlots) : 1;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);
  localparam int unsigned GranuleLineShift = 10;
  localparam int unsigned LineCountWidth = GranuleLineShift + 8;
  localparam int unsigned ErrInputs = RspLanes;

  // The home registers its pending answer a cycle after its trackers, so the
  // fence reads it from its second cycle on. By then the answer covers a
  // host-bias decision made in the end cycle, the last one a lookup can make.
  localparam int unsigned FenceDelay = 1;

  typedef enum logic [3:0] {
    FlipIdle,
    FlipSetup,
    FlipDrain,
    FlipWalk,
    FlipSettle,
    FlipRecall,
    FlipEnd,
    FlipCheck,
    FlipFence
  } flip_state_e;

  flip_state_e state_d, state_q;
  logic to_device_d, to_device_q;
  logic software_d, software_q;
  granule_id_t granule_d, granule_q;
  line_addr_t base_d, base_q;
  logic outside_d, outside_q;
  line_addr_t mask_d, mask_q;
  logic walk_sent_d, walk_sent_q;
  logic [DrainWidth-1:0] drain_d, drain_q;
  logic cancel_d, cancel_q;
  logic failed_d, failed_q;
  logic same_d, same_q;
  logic [LineCountWidth-1:0] recall_left_d, recall_left_q;
  line_addr_t recall_addr_d, recall_addr_q;
  logic [RecallSlots-1:0] slot_busy_d, slot_busy_q;
  logic drain_valid_d, drain_valid_q;
  granule_id_t drain_granule_d, drain_granule_q;
  line_addr_t drain_base_d, drain_base_q;

  // Report registers
  logic end_valid_q;
  granule_id_t end_granule_q;
  logic status_done_q;
  logic status_cancelled_q;
  granule_id_t status_granule_q;
  logic report_owed_d, report_owed_q;
  logic end_owes;
  logic end_report;
  logic drain_report;

  // Fence after a flip to device bias
  logic fence_start;
  logic fence_done;
  logic finish;

  // Intake
  logic home_start;
  logic home_cancel;
  logic home_same;
  logic home_preempt;
  logic cancel_window;
  logic software_start;
  logic running;
  logic m2s_cancel;
  logic [GranuleLineShift+7:0] granule_lines;
  logic [LineAddrWidth-1:0] granule_offset;
  logic [LineAddrWidth:0] granule_start;

  // Recall issue and GO return
  logic held;
  logic slot_free_valid;
  logic [RecallSlotWidth-1:0] slot_free_index;
  logic recall_fire;
  logic [RspLanes-1:0] go_known;
  logic [RspLanes-1:0] go_error;
  logic [RspLanes-1:0] go_unexpected;
  logic [ErrInputs-1:0] err_event_valid;
  err_event_t [ErrInputs-1:0] err_event;
  logic err_pick_valid;
  logic [((ErrInputs > 1) ? $clog2(ErrInputs) : 1)-1:0] err_pick;

  // Home requests: a start when idle, a cancel of a running flip to device,
  // and nothing for a flip to host already under way. A request for the
  // granule of a flip that is still checking its bias waits.
  assign home_same = running && (state_q != FlipEnd) && (state_q != FlipFence) &&
                     (granule_q == home_flip_granule_i);
  assign home_flip_ready_o = init_done_i && ((state_q == FlipIdle) || home_same);
  assign home_start = home_flip_valid_i && home_flip_ready_o && (state_q == FlipIdle);
  assign home_cancel = home_flip_valid_i && home_flip_ready_o && home_same && to_device_q;

  // A flip to device bias can be cancelled from its setup, whose line range
  // the check has computed, until the cycle before its end
  assign cancel_window = to_device_q &&
      ((state_q == FlipSetup) || (state_q == FlipDrain) || (state_q == FlipRecall));

  // A home request of another granule cancels a flip to device bias, but
  // only while the home's intake is stalled. The request stands for a host
  // read that holds a tracker, and such reads can shut out the host read
  // behind which it keeps one of this flip's GOs. While messages still move
  // into trackers, that read reaches the port or a lookup, so the flip goes on.
  assign home_preempt = home_flip_valid_i && home_stalled_i && cancel_window;

  // A caching M2S read of the granule cancels a flip to device bias, so a
  // read that crosses the port up to the cycle after the last GO reaches the
  // engine cancels the flip before it writes the bias
  assign m2s_cancel = m2s_cancel_i && cancel_window;

  // Software waits behind the home
  assign flip_req_ready_o = init_done_i && (state_q == FlipIdle) && !home_flip_valid_i;
  assign software_start = flip_req_valid_i && flip_req_ready_o;

  // Granule to line range, the window base being aligned to the largest granule
  assign granule_lines = (LineCountWidth)'(1) << cfg_i.granule;
  assign granule_offset = LineAddrWidth'(granule_q) << (GranuleLineShift + 32'(cfg_i.granule));
  assign granule_start = {1'b0, cfg_i.dm_base} + {1'b0, granule_offset};

  // A miss, an eviction or a host access holds a line of the granule
  assign held = mshr_in_granule_i || evict_in_granule_i || home_in_granule_i;

  // Free recall slot
  au_prio_enc #(
      .Width(RecallSlots)
  ) u_slot_free (
      .request_i(~slot_busy_q),
      .valid_o  (slot_free_valid),
      .index_o  (slot_free_index)
  );

  assign recall_valid_o = (state_q == FlipRecall) && !cancel_q && !failed_q &&
                          (recall_left_q != '0) && slot_free_valid;
  assign recall_fire = recall_valid_o && recall_ready_i;

  always_comb begin
    recall_o = '0;
    recall_o.opcode = D2hRdOwnNoData;
    recall_o.cqid = {CqidRecall, CqidIndexWidth'(slot_free_index)};
    recall_o.addr = recall_addr_q;
  end

  // Check each GO against its slot
  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_go
    cqid_t cqid;
    logic [CqidIndexWidth-1:0] index;

    assign cqid = recall_go_i[lane].cqid;
    assign index = cqid[CqidIndexWidth-1:0];
    assign go_known[lane] = recall_go_valid_i[lane] && (cqid[CqidWidth-1-:2] == CqidRecall) &&
        ({1'b0, index} < (CqidIndexWidth + 1)'(RecallSlots)) &&
        slot_busy_q[RecallSlotWidth'(index)];
    assign go_error[lane] = go_known[lane] && (recall_go_i[lane].opcode != H2dGo);
    assign go_unexpected[lane] = recall_go_valid_i[lane] && !go_known[lane];
    assign err_event_valid[lane] = go_error[lane] || go_unexpected[lane];
    assign err_event[lane].cls = go_unexpected[lane] ? ErrProtocol : ErrGoError;
    assign err_event[lane].addr = drain_valid_q ? drain_base_q : base_q;
    assign err_event[lane].info = {{(16 - CqidWidth) {1'b0}}, cqid};
  end

  always_comb begin
    slot_busy_d = slot_busy_q;
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      if (go_known[lane]) begin
        slot_busy_d[RecallSlotWidth'(recall_go_i[lane].cqid[CqidIndexWidth-1:0])] = 1'b0;
      end
    end
    if (recall_fire) begin
      slot_busy_d[slot_free_index] = 1'b1;
    end
  end

  // Keep the granule of a cancelled flip blocked until its last recall GO
  always_comb begin
    drain_valid_d = (drain_valid_q || (state_q == FlipEnd)) && (slot_busy_d != '0);
    drain_granule_d = drain_granule_q;
    drain_base_d = drain_base_q;
    if ((state_q == FlipEnd) && !drain_valid_q && (slot_busy_d != '0)) begin
      drain_granule_d = granule_q;
      drain_base_d = base_q;
    end
  end

  // A completed flip to device bias keeps its granule blocked after the bias
  // write until the home's host-bias accesses of the granule have been taken
  // by the memory ports, because an accelerator fill could otherwise read a
  // line ahead of a host write still on its way to memory
  assign fence_start = write_valid_o && to_device_q;
  assign fence_done = (state_q == FlipFence) && (drain_q == '0) && !home_pending_i;
  assign finish = ((state_q == FlipEnd) && !fence_start) || fence_done;

  // A cancelled software flip with recalls left is reported once they have
  // drained, so that software sees its report after the last GO. A report of
  // a flip ending in the same cycle goes first.
  assign end_owes = (state_q == FlipEnd) && software_q && (cancel_q || failed_q) &&
                    !drain_valid_q && (slot_busy_d != '0);
  assign end_report = finish && software_q && !end_owes;
  assign drain_report = report_owed_q && !drain_valid_q && !end_report;
  assign report_owed_d = end_owes || (report_owed_q && !drain_report);

  // Flip sequence
  always_comb begin
    state_d = state_q;
    to_device_d = to_device_q;
    software_d = software_q;
    granule_d = granule_q;
    base_d = base_q;
    outside_d = outside_q;
    mask_d = mask_q;
    walk_sent_d = walk_sent_q;
    drain_d = drain_q;
    cancel_d = cancel_q || home_cancel || home_preempt || lookup_cancel_i || m2s_cancel;
    failed_d = failed_q || ((|go_error) && !drain_valid_q);
    same_d = same_q;
    recall_left_d = recall_left_q;
    recall_addr_d = recall_addr_q;

    case (state_q)
      FlipIdle: begin
        cancel_d = 1'b0;
        failed_d = 1'b0;
        same_d = 1'b0;
        walk_sent_d = 1'b0;
        // A home flip is checked too, because a software flip to host bias
        // may have ended after the lookup that asked for it. A flip of a
        // host-bias granule would wait for its host-bias misses, whose GOs
        // the host can keep behind reads that wait for this engine.
        if (home_start) begin
          state_d = FlipCheck;
          to_device_d = 1'b0;
          software_d = 1'b0;
          granule_d = home_flip_granule_i;
          drain_d = DrainWidth'(2);
        end else if (software_start) begin
          state_d = FlipCheck;
          to_device_d = flip_req_i.to_device;
          software_d = 1'b1;
          granule_d = flip_req_i.granule;
          drain_d = DrainWidth'(2);
        end
      end

      // Hold the home's lookups, read the bias, and end at once when the
      // granule already has the bias asked for. A granule that starts at or
      // past 2^52 holds no line of the window, so its flip ends the same way.
      FlipCheck: begin
        base_d = granule_start[LineAddrWidth-1:0];
        outside_d = granule_start[LineAddrWidth];
        mask_d = ~((LineAddrWidth'(granule_lines) << GranuleLineShift) - 1'b1);
        if (drain_q != '0) begin
          drain_d = drain_q - 1'b1;
        end else if ((check_device_i == to_device_q) || outside_q) begin
          state_d = FlipEnd;
          same_d  = 1'b1;
        end else begin
          state_d = FlipSetup;
        end
      end

      FlipSetup: begin
        state_d = FlipDrain;
        base_d = granule_start[LineAddrWidth-1:0];
        mask_d = ~((LineAddrWidth'(granule_lines) << GranuleLineShift) - 1'b1);
        drain_d = DrainWidth'(DrainCycles);
        recall_left_d = granule_lines << GranuleLineShift;
      end

      // Let the pipeline empty, then wait for misses and evictions of the
      // granule. Recalls also wait until a cancelled flip's recalls have
      // drained, so that every busy slot belongs to one flip.
      FlipDrain: begin
        if (drain_q != '0) begin
          drain_d = drain_q - 1'b1;
        end else if (cancel_q) begin
          state_d = FlipEnd;
        end else if (!held && !(to_device_q && drain_valid_q)) begin
          state_d = to_device_q ? FlipRecall : FlipWalk;
          recall_addr_d = base_q;
        end
      end

      FlipWalk: begin
        if (walk_req_ready_i) begin
          walk_sent_d = 1'b1;
        end
        if (walk_done_i) begin
          state_d = FlipSettle;
        end
      end

      // Victims of the granule chosen by other misses may still be leaving
      FlipSettle: begin
        if (!held) begin
          state_d = FlipEnd;
        end
      end

      // End at once on a cancel or a failure, and leave the GOs still owed
      // to the drain
      FlipRecall: begin
        if (recall_fire) begin
          recall_left_d = recall_left_q - 1'b1;
          recall_addr_d = recall_addr_q + 1'b1;
        end
        if (cancel_q || failed_q || ((recall_left_q == '0) && (slot_busy_q == '0))) begin
          state_d = FlipEnd;
        end
      end

      FlipEnd: begin
        if (fence_start) begin
          state_d = FlipFence;
          drain_d = DrainWidth'(FenceDelay);
        end else begin
          state_d = FlipIdle;
        end
      end

      // Hold the granule until the home's host-bias accesses have left
      FlipFence: begin
        if (drain_q != '0) begin
          drain_d = drain_q - 1'b1;
        end else if (!home_pending_i) begin
          state_d = FlipIdle;
        end
      end

      default: state_d = FlipIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FlipIdle;
      to_device_q <= 1'b0;
      software_q <= 1'b0;
      granule_q <= '0;
      base_q <= '0;
      outside_q <= 1'b0;
      mask_q <= '0;
      walk_sent_q <= 1'b0;
      drain_q <= '0;
      cancel_q <= 1'b0;
      failed_q <= 1'b0;
      same_q <= 1'b0;
      recall_left_q <= '0;
      recall_addr_q <= '0;
      slot_busy_q <= '0;
      drain_valid_q <= 1'b0;
      drain_granule_q <= '0;
      drain_base_q <= '0;
      end_valid_q <= 1'b0;
      end_granule_q <= '0;
      status_done_q <= 1'b0;
      status_cancelled_q <= 1'b0;
      status_granule_q <= '0;
      report_owed_q <= 1'b0;
    end else begin
      state_q <= state_d;
      to_device_q <= to_device_d;
      software_q <= software_d;
      granule_q <= granule_d;
      base_q <= base_d;
      outside_q <= outside_d;
      mask_q <= mask_d;
      walk_sent_q <= walk_sent_d;
      drain_q <= drain_d;
      cancel_q <= cancel_d;
      failed_q <= failed_d;
      same_q <= same_d;
      recall_left_q <= recall_left_d;
      recall_addr_q <= recall_addr_d;
      slot_busy_q <= slot_busy_d;
      drain_valid_q <= drain_valid_d;
      drain_granule_q <= drain_granule_d;
      drain_base_q <= drain_base_d;
      end_valid_q <= finish;
      end_granule_q <= granule_q;
      status_done_q <= end_report && !cancel_q && !failed_q;
      status_cancelled_q <= (end_report && (cancel_q || failed_q)) || drain_report;
      status_granule_q <= drain_report ? drain_granule_q : granule_q;
      report_owed_q <= report_owed_d;
    end
  end

  // Walker request
  assign walk_req_valid_o = (state_q == FlipWalk) && !walk_sent_q;
  always_comb begin
    walk_req_o = '0;
    walk_req_o.kind = OpWalkFlush;
    walk_req_o.base = base_q;
    walk_req_o.last = base_q | ~mask_q;
    walk_req_o.blocked = 1'b1;
  end

  // Bias check of a software flip
  assign check_hold_o = (state_q == FlipCheck) && (drain_q == DrainWidth'(2));
  assign check_read_o = (state_q == FlipCheck) && (drain_q == DrainWidth'(1));

  // A completed flip writes its bias, a cancelled or failed one writes nothing,
  // and neither does one that found the bias it asks for
  assign write_valid_o = (state_q == FlipEnd) && !cancel_q && !failed_q && !same_q;
  assign write_granule_o = granule_q;
  assign write_device_o = to_device_q;

  // Running flip: from its setup to its end or the end of its fence, but not
  // while a software flip checks its bias, nor when it found the bias it asks
  // for. Lookups see the flip as ended from the cycle it writes the bias.
  assign running = (state_q != FlipIdle) && (state_q != FlipCheck) &&
                   !((state_q == FlipEnd) && same_q);
  assign active_o = running;
  assign block_valid_o = running && (state_q != FlipSetup);
  assign ending_o = (state_q == FlipEnd) || (state_q == FlipFence);
  assign to_device_o = to_device_q;
  assign granule_o = granule_q;
  assign block_base_o = base_q;
  assign block_mask_o = mask_q;

  assign flip_end_valid_o = end_valid_q;
  assign flip_end_granule_o = end_granule_q;
  assign drain_valid_o = drain_valid_q;
  assign drain_granule_o = drain_granule_q;
  assign flip_status_o.busy = (state_q != FlipIdle);
  assign flip_status_o.done = status_done_q;
  assign flip_status_o.cancelled = status_cancelled_q;
  assign flip_status_o.granule = status_granule_q;

  // Report one error per cycle, the lowest lane first
  au_prio_enc #(
      .Width(ErrInputs)
  ) u_err_pick (
      .request_i(err_event_valid),
      .valid_o  (err_pick_valid),
      .index_o  (err_pick)
  );

  assign err_valid_o = err_pick_valid;
  if (ErrInputs > 1) begin : g_err_pick
    assign err_o = err_event[err_pick];
  end else begin : g_err_single
    assign err_o = err_event[0];
  end

  // Assertions
  `AU_ASSERT_INIT(recall_slots_fit, (RecallSlots >= 1) && (RecallSlots <= 2 ** CqidIndexWidth))
  `AU_ASSERT_KNOWN(known_outputs, {flip_req_ready_o, home_flip_ready_o, active_o, write_valid_o,
                                   flip_end_valid_o, walk_req_valid_o, recall_valid_o, err_valid_o})
  `AU_ASSERT_STABLE_VALID(walk_request_stable, walk_req_valid_o, walk_req_ready_i, walk_req_o)
  `AU_ASSERT(recall_only_to_device, recall_valid_o |-> to_device_q)
  `AU_ASSERT(walk_only_to_host, walk_req_valid_o |-> !to_device_q)
  `AU_ASSERT(walk_done_expected, walk_done_i |-> (state_q == FlipWalk) && walk_sent_q)
  `AU_ASSERT(granule_range_legal, (state_q == FlipSetup) |-> (cfg_i.granule <= 3'd5))
  `AU_ASSERT(granule_below_top, running |-> !outside_q)
  `AU_ASSERT(no_recall_after_cancel, cancel_q |-> !recall_valid_o)
  `AU_ASSERT(
      end_without_recalls,
      ((state_q == FlipEnd) && !cancel_q && !failed_q) |-> ((slot_busy_q == '0) || drain_valid_q))
  `AU_ASSERT(drain_holds_slots, drain_valid_q |-> (slot_busy_q != '0))
  `AU_ASSERT(
      busy_slots_owned,
      (slot_busy_q != '0) |-> drain_valid_q || (state_q == FlipRecall) || (state_q == FlipEnd))
  `AU_ASSERT(drain_only_after_cancel, (drain_valid_q && !$past(drain_valid_q)) |-> $past
                                      (state_q == FlipEnd) && $past(cancel_q || failed_q))
  `AU_ASSERT(drain_granule_stable, (drain_valid_q && $past(drain_valid_q)
                                   ) |-> (drain_granule_q == $past(drain_granule_q)))
  `AU_ASSERT(recall_not_while_draining, (state_q == FlipRecall) |-> !drain_valid_q)
  `AU_ASSERT(preempt_cancels, (home_flip_valid_i && home_stalled_i && cancel_window) |=> cancel_q)
  `AU_ASSERT(
      preempt_only_stalled,
      (!cancel_q && !home_same && !lookup_cancel_i && !m2s_cancel && !home_stalled_i) |=> !cancel_q)
  `AU_ASSERT(end_without_misses, write_valid_o |-> !held)
  `AU_ASSERT(single_report, $onehot0({status_done_q, status_cancelled_q}))
  `AU_ASSERT(one_report_owed, end_owes |-> !report_owed_q)
  `AU_ASSERT(report_owed_drains, report_owed_q |-> drain_valid_q || drain_report || end_report)
  `AU_ASSERT(
      lookup_cancel_running,
      lookup_cancel_i |-> to_device_q && ((state_q == FlipSetup) || (state_q == FlipDrain) || (state_q == FlipRecall)))
  `AU_ASSERT(same_bias_quiet,
             same_q |-> !cancel_q && !failed_q && ((slot_busy_q == '0) || drain_valid_q))
  `AU_ASSERT(
      fence_after_device_write,
      (state_q == FlipFence) |-> to_device_q && !cancel_q && !failed_q && !same_q && (slot_busy_q == '0))
  `AU_ASSERT(fence_follows_write, ((state_q == FlipFence) && !$past(state_q == FlipFence)
                                  ) |-> $past(fence_start))
  `AU_ASSERT(fence_delay_bound, (state_q == FlipFence) |-> (drain_q <= DrainWidth'(FenceDelay)))
  `AU_ASSERT(
      unblock_without_pending,
      ((state_q == FlipFence) && (state_d != FlipFence)) |-> !home_pending_i && (drain_q == '0))
  `AU_ASSERT(fence_holds_block, (state_q == FlipFence) |-> running && block_valid_o)
  `AU_ASSERT(end_broadcast_after_fence, end_valid_q |-> (state_q == FlipIdle))

endmodule
