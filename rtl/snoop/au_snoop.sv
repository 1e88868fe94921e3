// Snoop engine

`include "au_assert.svh"

module au_snoop
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_snoop_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.H2dReqCredits,
    localparam int unsigned Evicts = Cfg.NumEvicts,
    localparam int unsigned Banks = Cfg.NumBanks
) (
    input logic clk_i,
    input logic rst_ni,

    // Snoops from the host agent
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  h2d_req_t req_i,
    output logic     done_o,

    // Responses and data toward the host agent
    output logic      rsp_valid_o,
    input  logic      rsp_ready_i,
    output d2h_rsp_t  rsp_o,
    output logic      data_valid_o,
    input  logic      data_ready_i,
    output d2h_data_t data_o,

    // Arbiter and S3 decision
    output logic          op_valid_o,
    input  logic          op_ready_i,
    output pipe_op_t      op_o,
    input  logic          result_valid_i,
    input  snoop_result_t result_i,
    input  evict_id_t     result_evict_i,

    // Wake-ups: a fill tag write or an MSHR release of the line
    input logic       tag_write_valid_i,
    input line_addr_t tag_write_addr_i,
    input logic       mshr_release_valid_i,
    input line_addr_t mshr_release_addr_i,

    // Stage line toward the eviction buffer's snoop stage
    output logic         stage_valid_o,
    input  logic         stage_ready_i,
    output evict_snoop_t stage_o,

    // Answers and data wake-ups of the eviction buffer
    input logic                       evict_answer_valid_i,
    input evict_answer_t              evict_answer_i,
    input logic                       evict_answer_data_wait_i,
    input logic          [Evicts-1:0] evict_data_wake_i,

    // Snoop slots and lines of the data array
    input  logic          [Banks-1:0] slot_free_i,
    input  logic                      array_valid_i,
    output logic                      array_ready_o,
    input  snoop_return_t             array_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned IdWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned EvictBits = (Evicts > 1) ? $clog2(Evicts) : 1;

  typedef logic [IdWidth-1:0] index_t;

  // Trackers
  tracker_t [Entries-1:0] track_d, track_q;
  logic [Entries-1:0] free;
  logic [Entries-1:0] ready;
  logic [Entries-1:0] urgent;
  logic [Entries-1:0] wake;
  logic [Entries-1:0] data_wake;
  logic [Entries-1:0] slot_wake;
  logic [Entries-1:0] done;
  logic free_found;
  index_t free_index;
  logic done_found;
  index_t done_index;
  logic alloc;

  // Issue
  logic [Entries-1:0] issue_request;
  logic [Entries-1:0] issue_grant;
  index_t issue_index;
  logic issue;

  // Decisions and answers
  index_t result_index;
  index_t answer_index;
  index_t array_index;
  logic answer_data;
  logic array_take;

  // Stage line
  logic stage_join;
  logic stage_join_ready;
  logic stage_enter;
  index_t stage_head;

  // Data buffer
  logic buffer_write;
  index_t buffer_windex;
  line_data_t buffer_wdata;
  line_data_t buffer_rdata;

  // Response port
  logic [Entries-1:0] rsp_candidate;
  logic [Entries-1:0] rsp_grant;
  index_t rsp_pick;
  logic rsp_load;
  logic rsp_accept;
  logic rsp_valid_q;
  index_t rsp_id_q;
  d2h_rsp_t rsp_q;

  // Data port
  logic [Entries-1:0] data_candidate;
  logic [Entries-1:0] data_grant;
  index_t data_pick;
  logic data_load;
  logic data_accept;
  logic data_valid_q;
  index_t data_id_q;
  uqid_t data_uqid_q;
  logic data_poison_q;

  // Errors
  logic err_valid_q;
  err_event_t err_q;

  // Intake: a tracker per credit, so a free one is always there
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      free[i] = (track_q[i].phase == TrackFree);
      ready[i] = (track_q[i].phase == TrackReady);
      urgent[i] = ready[i] && (!track_q[i].conflict || (track_q[i].age >= AgeWidth'(YieldBound)));
      wake[i]  = (tag_write_valid_i && (tag_write_addr_i == track_q[i].addr)) ||
          (mshr_release_valid_i && (mshr_release_addr_i == track_q[i].addr));
      data_wake[i] = evict_data_wake_i[track_q[i].evict_id[EvictBits-1:0]];
      slot_wake[i] = (Banks > 1) ? slot_free_i[track_q[i].addr[BankBits-1:0]] : slot_free_i[0];
      done[i]  = (track_q[i].phase == TrackReply) && !track_q[i].rsp_pending &&
          !track_q[i].data_wait && !track_q[i].data_pending;
    end
  end

  au_prio_enc #(
      .Width(Entries)
  ) u_free_enc (
      .request_i(free),
      .valid_o  (free_found),
      .index_o  (free_index)
  );

  assign req_ready_o = free_found;
  assign alloc = req_valid_i && free_found;

  // Issue one ready tracker at a time at the arbiter's top priority. Snoops
  // that have met a conflict give way to the others for a while, so that a
  // burst of woken waiters does not add to the latency of a snoop without one.
  assign issue_request = (|urgent) ? urgent : ready;

  au_rr_arb #(
      .Inputs(Entries)
  ) u_issue_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (issue_request),
      .advance_i    (issue),
      .grant_o      (issue_grant),
      .grant_index_o(issue_index)
  );

  assign op_valid_o = |ready;
  assign issue = op_valid_o && op_ready_i;

  always_comb begin
    op_o = '0;
    op_o.source = SrcSnoop;
    op_o.kind = snoop_kind(track_q[issue_index].opcode);
    op_o.addr = track_q[issue_index].addr;
    op_o.tracker = tracker_id_t'(issue_index);
  end

  // Free one finished tracker per cycle, which returns its credit
  au_prio_enc #(
      .Width(Entries)
  ) u_done_enc (
      .request_i(done),
      .valid_o  (done_found),
      .index_o  (done_index)
  );

  assign done_o = done_found;

  // Stage line: a snoop that found the stage busy, or others in line, waits
  // here and enters the stage directly when it is first and the stage is
  // free. The S3 decision sees the stage busy while the line is not empty.
  assign stage_join = result_valid_i && (result_i.action == SnoopStageWait);

  au_fifo #(
      .T    (index_t),
      .Depth(Entries)
  ) u_stage_line (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(stage_join),
      .push_ready_o(stage_join_ready),
      .push_data_i (result_index),
      .pop_valid_o (stage_valid_o),
      .pop_ready_i (stage_ready_i),
      .pop_data_o  (stage_head),
      .count_o     ()
  );

  assign stage_enter = stage_valid_o && stage_ready_i;

  always_comb begin
    stage_o = '0;
    stage_o.id = track_q[stage_head].evict_id;
    stage_o.addr = track_q[stage_head].addr;
    stage_o.kind = snoop_kind(track_q[stage_head].opcode);
    stage_o.tracker = tracker_id_t'(stage_head);
  end

  // Route answers. A line from the eviction buffer takes the buffer's write
  // port, and the data array holds its line for a cycle.
  assign result_index = index_t'(result_i.tracker);
  assign answer_index = index_t'(evict_answer_i.tracker);
  assign array_index = index_t'(array_i.tracker);
  assign answer_data = evict_answer_valid_i && (evict_answer_i.outcome == EvictSnoopDirty);
  assign array_ready_o = !answer_data;
  assign array_take = array_valid_i && array_ready_o;

  // Tracker updates
  always_comb begin
    track_d = track_q;

    for (int unsigned i = 0; i < Entries; i++) begin
      // Age while the snoop meets nothing in flight
      if ((track_q[i].phase == TrackReady || track_q[i].phase == TrackIssued) &&
          (track_q[i].age != AgeWidth'(AgeBound))) begin
        track_d[i].age = track_q[i].age + 1'b1;
      end

      // Wake a snoop waiting for its MSHR, or remember the wake-up in flight
      if (wake[i] && (track_q[i].phase == TrackWait)) begin
        track_d[i].phase = TrackReady;
      end
      if (wake[i] && (track_q[i].phase == TrackIssued)) begin
        track_d[i].woken = 1'b1;
      end

      // Wake a snoop whose eviction entry has its data, or whose bank's
      // snoop slot is free
      if (data_wake[i] && (track_q[i].phase == TrackData)) begin
        track_d[i].phase = TrackReady;
      end
      if (slot_wake[i] && (track_q[i].phase == TrackSlot)) begin
        track_d[i].phase = TrackReady;
      end
    end

    if (alloc) begin
      track_d[free_index] = '0;
      track_d[free_index].phase = TrackReady;
      track_d[free_index].opcode = req_i.opcode;
      track_d[free_index].uqid = req_i.uqid;
      track_d[free_index].addr = req_i.addr;
    end

    if (issue) begin
      track_d[issue_index].phase = TrackIssued;
      track_d[issue_index].woken = 1'b0;
    end

    // Hand the first snoop in line to the free stage
    if (stage_enter) begin
      track_d[stage_head].phase = TrackEvict;
    end

    // Apply the S3 decision; each pass through the pipeline is aged on its own
    if (result_valid_i) begin
      track_d[result_index].age = '0;
      case (result_i.action)
        SnoopAnswer, SnoopArrayData: begin
          track_d[result_index].phase = TrackReply;
          track_d[result_index].rsp = array_response(track_q[result_index].opcode, result_i.state);
          track_d[result_index].rsp_pending = 1'b1;
          track_d[result_index].data_wait = (result_i.action == SnoopArrayData);
        end
        SnoopToEvict: begin
          track_d[result_index].phase = TrackEvict;
          track_d[result_index].conflict = 1'b1;
          track_d[result_index].evict_id = result_evict_i;
        end
        SnoopWait: begin
          track_d[result_index].phase =
              (track_q[result_index].woken || wake[result_index]) ? TrackReady : TrackWait;
          track_d[result_index].conflict = 1'b1;
        end
        SnoopStageWait: begin
          track_d[result_index].phase = TrackStage;
          track_d[result_index].conflict = 1'b1;
          track_d[result_index].evict_id = result_evict_i;
        end
        default: begin
          // A retry on a line in M met a busy snoop slot, any other a tag error
          track_d[result_index].phase = (result_i.state == StateM) ? TrackSlot : TrackReady;
        end
      endcase
    end

    // Apply the eviction buffer's answer
    if (evict_answer_valid_i) begin
      if (evict_answer_i.outcome == EvictSnoopRetry) begin
        // A data write in the cycle of the stage's decision arrives with the
        // answer, so it is taken here
        track_d[answer_index].phase =
            (evict_answer_data_wait_i && !data_wake[answer_index]) ? TrackData : TrackReady;
      end else begin
        track_d[answer_index].phase = TrackReply;
        track_d[answer_index].rsp =
            evict_response(track_q[answer_index].opcode, evict_answer_i.outcome);
        track_d[answer_index].rsp_pending = 1'b1;
        track_d[answer_index].data_pending = answer_data;
        track_d[answer_index].poison = evict_answer_i.poison;
      end
    end

    // Take a line from the data array
    if (array_take) begin
      track_d[array_index].data_wait = 1'b0;
      track_d[array_index].data_pending = 1'b1;
      track_d[array_index].poison = array_i.poisoned || array_i.uncorrectable;
    end

    // Send
    if (rsp_accept) begin
      track_d[rsp_id_q].rsp_pending = 1'b0;
    end
    if (data_accept) begin
      track_d[data_id_q].data_pending = 1'b0;
    end

    if (done_found) begin
      track_d[done_index].phase = TrackFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= '0;
    end else begin
      track_q <= track_d;
    end
  end

  // Data buffer, one line per tracker
  assign buffer_write  = answer_data || array_take;
  assign buffer_windex = answer_data ? answer_index : array_index;
  assign buffer_wdata  = answer_data ? evict_answer_i.data : array_i.data;

  au_ram_1r1w #(
      .Depth(Entries),
      .Width(LineBits)
  ) u_buffer (
      .clk_i  (clk_i),
      .write_i(buffer_write),
      .waddr_i(buffer_windex),
      .wdata_i(buffer_wdata),
      .wmask_i('1),
      .read_i (data_load),
      .raddr_i(data_pick),
      .rdata_o(buffer_rdata)
  );

  // Response port
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      rsp_candidate[i] = track_q[i].rsp_pending && !(rsp_valid_q && (rsp_id_q == index_t'(i)));
    end
  end

  au_rr_arb #(
      .Inputs(Entries)
  ) u_rsp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (rsp_candidate),
      .advance_i    (rsp_load),
      .grant_o      (rsp_grant),
      .grant_index_o(rsp_pick)
  );

  assign rsp_accept = rsp_valid_q && rsp_ready_i;
  assign rsp_load   = (|rsp_candidate) && (!rsp_valid_q || rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_id_q <= '0;
    end else if (rsp_load) begin
      rsp_valid_q <= 1'b1;
      rsp_id_q <= rsp_pick;
    end else if (rsp_accept) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_q.opcode <= track_q[rsp_pick].rsp;
      rsp_q.uqid   <= track_q[rsp_pick].uqid;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Data port
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      data_candidate[i] = track_q[i].data_pending && !(data_valid_q && (data_id_q == index_t'(i)));
    end
  end

  au_rr_arb #(
      .Inputs(Entries)
  ) u_data_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (data_candidate),
      .advance_i    (data_load),
      .grant_o      (data_grant),
      .grant_index_o(data_pick)
  );

  assign data_accept = data_valid_q && data_ready_i;
  assign data_load   = (|data_candidate) && (!data_valid_q || data_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_id_q <= '0;
      data_uqid_q <= '0;
      data_poison_q <= 1'b0;
    end else if (data_load) begin
      data_valid_q <= 1'b1;
      data_id_q <= data_pick;
      data_uqid_q <= track_q[data_pick].uqid;
      data_poison_q <= track_q[data_pick].poison;
    end else if (data_accept) begin
      data_valid_q <= 1'b0;
    end
  end

  assign data_valid_o  = data_valid_q;
  assign data_o.uqid   = data_uqid_q;
  assign data_o.bogus  = 1'b0;
  assign data_o.poison = data_poison_q;
  assign data_o.data   = buffer_rdata;

  // Log an uncorrectable line that goes to the host poisoned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= array_take && array_i.uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (array_take) begin
      err_q.cls  <= ErrVictimPoisoned;
      err_q.addr <= track_q[array_index].addr;
      err_q.info <= 16'(track_q[array_index].uqid);
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Assertions
`ifndef SYNTHESIS
  logic [Entries-1:0] same_line;
  logic [Entries-1:0] stage_wait;
  logic [Entries-1:0] at_evict;
  logic [Entries-1:0] rsp_sent_q;
  logic [Entries-1:0] data_sent_q;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      same_line[i]  = !free[i] && !done[i] && (track_q[i].addr == req_i.addr);
      stage_wait[i] = (track_q[i].phase == TrackStage);
      at_evict[i]   = (track_q[i].phase == TrackEvict);
    end
  end

  // Count what each tracker sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_sent_q  <= '0;
      data_sent_q <= '0;
    end else begin
      if (alloc) begin
        rsp_sent_q[free_index]  <= 1'b0;
        data_sent_q[free_index] <= 1'b0;
      end
      if (rsp_accept) begin
        rsp_sent_q[rsp_id_q] <= 1'b1;
      end
      if (data_accept) begin
        data_sent_q[data_id_q] <= 1'b1;
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_check
    `AU_ASSERT(age_bounded,
               (track_q[i].phase != TrackFree && !track_q[i].conflict) |->
               (track_q[i].age < AgeWidth'(AgeBound)))
    // Every wait ends in the cycle after its event
    `AU_ASSERT(mshr_wait_bounded,
               (track_q[i].phase == TrackWait && wake[i]) |=> (track_q[i].phase == TrackReady))
    `AU_ASSERT(stage_wait_bounded,
               (stage_wait[i] && stage_valid_o && (stage_head == index_t'(i)) &&
                evict_answer_valid_i) |=> (track_q[i].phase == TrackEvict))
    `AU_ASSERT(data_wait_bounded,
               (track_q[i].phase == TrackData && data_wake[i]) |=> (track_q[i].phase == TrackReady))
    `AU_ASSERT(slot_wait_bounded,
               (track_q[i].phase == TrackSlot && slot_wake[i]) |=> (track_q[i].phase == TrackReady))
    `AU_ASSERT(stage_waiter_in_line, stage_wait[i] |-> stage_valid_o)
    `AU_ASSERT(one_response,
               done[i] && done_found && (done_index == index_t'(i)) |->
               (rsp_sent_q[i] && (data_sent_q[i] == forwards(
                   track_q[i].rsp
               ))))
  end

  `AU_ASSERT(one_snoop_per_line, alloc |-> !(|same_line))
  `AU_ASSERT_ONEHOT0(one_snoop_at_evict, at_evict)
  `AU_ASSERT(stage_wait_has_owner, (|stage_wait) |-> ((|at_evict) || stage_enter))
  `AU_ASSERT(stage_head_waits, stage_valid_o |-> stage_wait[stage_head])
  `AU_ASSERT(stage_line_has_room, stage_join |-> stage_join_ready)
  `AU_COVER(stage_line_two_deep, stage_valid_o && (|(stage_wait & ~(Entries'(1) << stage_head))))
  `AU_ASSERT(response_sent_once, rsp_accept |-> !rsp_sent_q[rsp_id_q])
  `AU_ASSERT(data_sent_once, data_accept |-> !data_sent_q[data_id_q])
  `AU_ASSERT(data_only_when_forwarded, data_accept |-> forwards(track_q[data_id_q].rsp))
`endif

  `AU_ASSERT_INIT(entries_in_range, (Entries >= 1) && (Entries <= MaxTrackers))
  `AU_ASSERT_KNOWN(inputs_known, {req_valid_i, op_ready_i, result_valid_i, evict_answer_valid_i,
                                  array_valid_i, rsp_ready_i, data_ready_i, stage_ready_i,
                                  evict_data_wake_i, slot_free_i})
  `AU_ASSERT(never_full, req_valid_i |-> req_ready_o)
  `AU_ASSERT(result_to_issued, result_valid_i |-> (track_q[result_index].phase == TrackIssued))
  `AU_ASSERT(answer_to_evict_wait,
             evict_answer_valid_i |-> (track_q[answer_index].phase == TrackEvict))
  `AU_ASSERT(line_to_waiting, array_take |-> track_q[array_index].data_wait)
  `AU_ASSERT_ONEHOT0(one_issue, issue_grant)
  `AU_ASSERT_ONEHOT0(one_response_pick, rsp_grant)
  `AU_ASSERT_ONEHOT0(one_data_pick, data_grant)
  `AU_ASSERT(not_issued_twice, !(issue && result_valid_i && (result_index == issue_index)))
  `AU_ASSERT_STABLE_VALID(rsp_stable, rsp_valid_o, rsp_ready_i, rsp_o)
  `AU_ASSERT_STABLE_VALID(data_stable, data_valid_o, data_ready_i, data_o)
  `AU_COVER(snoop_waits, result_valid_i && result_i.action == SnoopWait)
  `AU_COVER(snoop_to_evict, result_valid_i && result_i.action == SnoopToEvict)
  `AU_COVER(snoop_waits_for_stage, result_valid_i && result_i.action == SnoopStageWait)
  `AU_COVER(snoop_waits_for_data, evict_answer_valid_i && evict_answer_data_wait_i)
  `AU_COVER(snoop_waits_for_slot,
            result_valid_i && (result_i.action == SnoopRetry) && (result_i.state == StateM))
  `AU_COVER(snoop_forwards_line, array_take)

endmodule
