// Replay queue

`include "au_assert.svh"

module au_req_replay
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Slots = Cfg.ReplaySlots,
    localparam int unsigned SlotIndexWidth = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned CountWidth = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline position of every operation
    input logic             issue_valid_i,
    input line_addr_t       issue_addr_i,
    input logic       [3:0] stage_valid_i,
    input line_addr_t [3:0] stage_addr_i,
    input logic             fill_pending_i,
    input line_addr_t       fill_pending_addr_i,

    // S3 results
    input logic         result_valid_i,
    input pipe_result_t result_i,

    // Line lookup for S1
    input  line_addr_t lookup_addr_i,
    output logic       lookup_hit_o,

    // Releases
    input logic       mshr_release_valid_i,
    input line_addr_t mshr_release_addr_i,
    input logic       evict_release_valid_i,
    input line_addr_t evict_release_addr_i,
    input logic       home_release_valid_i,
    input line_addr_t home_release_addr_i,

    // End of a bias flip, which wakes every granule wait
    input logic flip_end_valid_i,

    // Pick toward the arbiter
    output logic                      pick_valid_o,
    output pipe_op_t                  pick_op_o,
    input  logic                      pick_take_i,
    output logic     [CountWidth-1:0] free_count_o
);

  localparam int unsigned SetBits = $clog2(Cfg.NumSets);
  localparam int unsigned BankTickWidth = 2;
  localparam int unsigned BackstopWidth = 6;

  typedef logic [Slots-1:0] slot_mask_t;

  // Entry state
  logic [Slots-1:0] valid_d, valid_q;
  logic [Slots-1:0] busy_d, busy_q;
  logic [Slots-1:0] ready_d, ready_q;
  wait_reason_e [Slots-1:0] reason_d, reason_q;
  pipe_op_t [Slots-1:0] op_d, op_q;
  slot_mask_t [Slots-1:0] older_d, older_q;
  slot_mask_t [Slots-1:0] blocker_d, blocker_q;
  logic [CountWidth-1:0] free_count_d, free_count_q;
  logic [BackstopWidth-1:0] retry_timer_q;
  logic bank_tick;
  logic backstop_tick;

  // Releases seen by the operations in S1, S2 and S3
  logic [2:0] seen_line_d, seen_line_q;
  logic [2:0] seen_any_d, seen_any_q;
  logic [2:0] seen_flip_d, seen_flip_q;

  logic release_any;
  logic result_seen_line;
  logic result_seen_any;
  logic result_seen_flip;
  logic result_accel;
  logic result_push;
  logic result_return;
  logic result_free;
  replay_id_t result_id;
  logic [SlotIndexWidth-1:0] result_slot;
  logic free_found;
  logic [SlotIndexWidth-1:0] free_slot;
  logic result_ready;

  slot_mask_t set_busy;
  slot_mask_t eligible;
  slot_mask_t oldest;
  slot_mask_t same_line;
  slot_mask_t lookup_match;
  logic pick_found;
  logic [SlotIndexWidth-1:0] pick_slot;

  function automatic logic release_matches(line_addr_t addr);
    return (mshr_release_valid_i && (mshr_release_addr_i == addr)) ||
        (evict_release_valid_i && (evict_release_addr_i == addr)) ||
        (home_release_valid_i && (home_release_addr_i == addr));
  endfunction

  function automatic logic same_set(line_addr_t left, line_addr_t right);
    return left[SetBits-1:0] == right[SetBits-1:0];
  endfunction

  assign release_any = mshr_release_valid_i || evict_release_valid_i;

  // Track releases while an operation is between S0 and its S3 decision
  always_comb begin
    seen_line_d[0] = issue_valid_i && release_matches(issue_addr_i);
    seen_any_d[0]  = issue_valid_i && release_any;
    seen_flip_d[0] = issue_valid_i && flip_end_valid_i;
    for (int stage = 1; stage < 3; stage++) begin
      seen_line_d[stage] = stage_valid_i[stage-1] &&
          (seen_line_q[stage-1] || release_matches(stage_addr_i[stage-1]));
      seen_any_d[stage] = stage_valid_i[stage-1] && (seen_any_q[stage-1] || release_any);
      seen_flip_d[stage] = stage_valid_i[stage-1] && (seen_flip_q[stage-1] || flip_end_valid_i);
    end
  end

  assign result_seen_line = seen_line_q[2] || release_matches(result_i.op.addr);
  assign result_seen_any = seen_any_q[2] || release_any;
  assign result_seen_flip = seen_flip_q[2] || flip_end_valid_i;

  // Classify the S3 result
  assign result_accel = result_valid_i &&
      ((result_i.op.source == SrcPort) || (result_i.op.source == SrcReplay));
  assign result_push = result_accel && (result_i.op.source == SrcPort) &&
      (result_i.outcome == OutcomeReplay);
  assign result_return = result_accel && (result_i.op.source == SrcReplay) &&
      (result_i.outcome == OutcomeReplay);
  assign result_free = result_accel && (result_i.op.source == SrcReplay) &&
      (result_i.outcome == OutcomeDone);
  assign result_id = result_i.op.replay_id;
  assign result_slot = result_id[SlotIndexWidth-1:0];

  always_comb begin
    case (result_i.reason)
      WaitLine: result_ready = result_seen_line;
      WaitMshr, WaitEvict, WaitBank: result_ready = result_seen_any;
      WaitGranule: result_ready = result_seen_flip;
      default: result_ready = 1'b1;
    endcase
  end

  // Find a free slot for a new entry
  au_prio_enc #(
      .Width(Slots)
  ) u_free_enc (
      .request_i(~valid_q),
      .valid_o  (free_found),
      .index_o  (free_slot)
  );

  // Compare the lines of the entries
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      same_line[slot] = valid_q[slot] && (op_q[slot].addr == result_i.op.addr);
      lookup_match[slot] = valid_q[slot] && (op_q[slot].addr == lookup_addr_i);
    end
  end

  assign lookup_hit_o = |lookup_match;

  // Same-set interlock per entry
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      set_busy[slot] = fill_pending_i && same_set(op_q[slot].addr, fill_pending_addr_i);
      for (int stage = 0; stage < 4; stage++) begin
        if (stage_valid_i[stage] && same_set(op_q[slot].addr, stage_addr_i[stage])) begin
          set_busy[slot] = 1'b1;
        end
      end
    end
  end

  // Pick the oldest entry that may leave
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      eligible[slot] = valid_q[slot] && ready_q[slot] && !busy_q[slot] &&
          (blocker_q[slot] == '0) && !set_busy[slot];
    end
    for (int slot = 0; slot < Slots; slot++) begin
      oldest[slot] = eligible[slot] && ((older_q[slot] & eligible) == '0);
    end
  end

  au_prio_enc #(
      .Width(Slots)
  ) u_pick_enc (
      .request_i(oldest),
      .valid_o  (pick_found),
      .index_o  (pick_slot)
  );

  assign pick_valid_o = pick_found;
  always_comb begin
    pick_op_o = op_q[pick_slot];
    pick_op_o.source = SrcReplay;
    pick_op_o.replay_id = replay_id_t'(pick_slot);
  end

  // Bank waits retry on a short free-running tick. Resource waits also retry on
  // a long one, so an MSHR file or eviction buffer that refuses without a later
  // release cannot strand an entry.
  assign bank_tick = (retry_timer_q[BankTickWidth-1:0] == '1);
  assign backstop_tick = (retry_timer_q == '1);

  // Next entry state
  always_comb begin
    valid_d = valid_q;
    busy_d = busy_q;
    ready_d = ready_q;
    reason_d = reason_q;
    op_d = op_q;
    older_d = older_q;
    blocker_d = blocker_q;
    free_count_d = free_count_q;

    // Wake waiting entries
    for (int slot = 0; slot < Slots; slot++) begin
      if (valid_q[slot] && !busy_q[slot] && !ready_q[slot]) begin
        case (reason_q[slot])
          WaitLine: ready_d[slot] = release_matches(op_q[slot].addr);
          WaitMshr, WaitEvict: ready_d[slot] = release_any || backstop_tick;
          WaitBank: ready_d[slot] = release_any || bank_tick;
          WaitGranule: ready_d[slot] = flip_end_valid_i;
          default: ready_d[slot] = 1'b1;
        endcase
      end
    end

    // Mark the picked entry in flight
    if (pick_take_i) begin
      busy_d[pick_slot] = 1'b1;
    end

    // A replayed operation returns to its own entry and keeps its age
    if (result_return) begin
      busy_d[result_slot]   = 1'b0;
      ready_d[result_slot]  = result_ready;
      reason_d[result_slot] = result_i.reason;
    end

    // Free the entry of a finished operation
    if (result_free) begin
      valid_d[result_slot] = 1'b0;
      busy_d[result_slot] = 1'b0;
      ready_d[result_slot] = 1'b0;
      reason_d[result_slot] = WaitNone;
      op_d[result_slot] = '0;
      older_d[result_slot] = '0;
      blocker_d[result_slot] = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        // The next entry of the line may have waited on this one only
        if (blocker_q[slot][result_slot] && !busy_q[slot]) begin
          ready_d[slot] = 1'b1;
        end
        older_d[slot][result_slot]   = 1'b0;
        blocker_d[slot][result_slot] = 1'b0;
      end
      free_count_d = free_count_q + 1'b1;
    end

    // Place a new port operation behind every entry
    if (result_push && free_found) begin
      valid_d[free_slot] = 1'b1;
      busy_d[free_slot] = 1'b0;
      ready_d[free_slot] = result_ready;
      reason_d[free_slot] = result_i.reason;
      op_d[free_slot] = result_i.op;
      op_d[free_slot].source = SrcReplay;
      op_d[free_slot].replay_id = replay_id_t'(free_slot);
      older_d[free_slot] = valid_q;
      blocker_d[free_slot] = same_line;
      free_count_d = free_count_q - 1'b1;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_q <= '0;
      ready_q <= '0;
      reason_q <= '{default: WaitNone};
      op_q <= '0;
      older_q <= '0;
      blocker_q <= '0;
      free_count_q <= CountWidth'(Slots);
      retry_timer_q <= '0;
      seen_line_q <= '0;
      seen_any_q <= '0;
      seen_flip_q <= '0;
    end else begin
      valid_q <= valid_d;
      busy_q <= busy_d;
      ready_q <= ready_d;
      reason_q <= reason_d;
      op_q <= op_d;
      older_q <= older_d;
      blocker_q <= blocker_d;
      free_count_q <= free_count_d;
      retry_timer_q <= retry_timer_q + 1'b1;
      seen_line_q <= seen_line_d;
      seen_any_q <= seen_any_d;
      seen_flip_q <= seen_flip_d;
    end
  end

  assign free_count_o = free_count_q;

  // Assertions
  `AU_ASSERT_INIT(slots_in_range, (Slots >= 1) && (Slots <= MaxReplay))
  `AU_ASSERT(push_finds_slot, result_push |-> free_found)
  `AU_ASSERT(return_to_busy_entry, result_return |-> (valid_q[result_slot] && busy_q[result_slot]))
  `AU_ASSERT(free_busy_entry, result_free |-> (valid_q[result_slot] && busy_q[result_slot]))
  `AU_ASSERT(take_needs_pick, pick_take_i |-> pick_found)
  `AU_ASSERT(free_count_matches, free_count_q == CountWidth'($countones(~valid_q)))
  `AU_ASSERT(blockers_are_older, (blocker_q & ~older_q) == '0)
  `AU_ASSERT(blockers_valid, $countones(blocker_q) == 0 || (valid_q != '0))
  `AU_ASSERT_ONEHOT0(pick_onehot, oldest)

`ifndef SYNTHESIS
  // Older entries of the picked entry's line
  slot_mask_t pick_older_line;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      pick_older_line[slot] = valid_q[slot] && older_q[pick_slot][slot] &&
          (op_q[slot].addr == op_q[pick_slot].addr);
    end
  end

  `AU_ASSERT(pick_not_in_flight, pick_found |-> (valid_q[pick_slot] && !busy_q[pick_slot]))
  `AU_ASSERT(pick_oldest_of_line, pick_found |-> (pick_older_line == '0))
`endif
  `AU_COVER(queue_full, valid_q == '1)
  `AU_COVER(granule_wait_woken_in_flight,
            result_return && (result_i.reason == WaitGranule) && result_seen_flip)
  `AU_COVER(line_wait_woken_in_flight,
            result_return && (result_i.reason == WaitLine) && result_seen_line)

endmodule
