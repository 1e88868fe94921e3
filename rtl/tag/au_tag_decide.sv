// Tag pipeline S3 decision

`include "au_assert.svh"

module au_tag_decide
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned Banks = Cfg.NumBanks,
    localparam int unsigned SetBits = $clog2(Cfg.NumSets),
    localparam int unsigned TagBits = LineAddrWidth - SetBits,
    localparam int unsigned WayIndexWidth = $clog2(Ways),
    localparam int unsigned PlruBits = Ways - 1
) (
    // CleanEvict selected for clean victims in E
    input logic cfg_clean_evict_i,

    // Operation in S3 and what S1 and S2 found
    input logic                                           valid_i,
    input pipe_op_t                                       op_i,
    input mshr_lookup_t                                   mshr_i,
    input evict_lookup_t                                  evict_i,
    input logic                                           replay_hit_i,
    input logic                                           hit_i,
    input logic          [WayIndexWidth-1:0]              hit_way_i,
    input logic                                           error_i,
    input mesi_e         [         Ways-1:0]              states_i,
    input logic          [         Ways-1:0]              poisons_i,
    input logic          [         Ways-1:0][TagBits-1:0] tags_i,
    input logic          [     PlruBits-1:0]              plru_i,
    input line_data_t                                     wdata_i,
    input line_mask_t                                     wmask_i,

    // Device memory: the line's window and bias, the ways' window, and the
    // home's hold on the line
    input logic            window_i,
    input logic            device_i,
    input logic            blocked_i,
    input logic            set_held_i,
    input logic [Ways-1:0] way_window_i,
    input logic            home_hit_i,

    // Resources answered in this cycle
    input logic                     mshr_alloc_ready_i,
    input logic                     merge_accept_i,
    input evict_ready_t             evict_alloc_ready_i,
    input evict_id_t                evict_alloc_id_i,
    input logic         [Banks-1:0] bank_ready_i,

    // Decision
    output logic         result_valid_o,
    output pipe_result_t result_o,
    output logic         mshr_alloc_valid_o,
    output mshr_alloc_t  mshr_alloc_o,
    output logic         merge_valid_o,
    output mshr_id_t     merge_id_o,
    output mshr_op_t     merge_o,
    output logic         evict_alloc_valid_o,
    output evict_alloc_t evict_alloc_o,
    output logic         array_req_valid_o,
    output array_req_t   array_req_o,
    output logic         write_done_valid_o,
    output write_done_t  write_done_o,

    // Tag and pseudo-LRU updates for S4
    output logic                      tag_write_o,
    output logic  [WayIndexWidth-1:0] tag_way_o,
    output mesi_e                     tag_state_o,
    output logic                      tag_poison_o,
    output logic                      touch_o,
    output logic  [WayIndexWidth-1:0] touch_way_o
);

  logic accel;
  logic scrub;
  logic write;
  logic device;
  policy_e policy;
  logic direct;
  logic bank_ok;
  logic [Ways-1:0] reserved;
  logic [Ways-1:0] unreserved_invalid;
  logic invalid_found;
  logic [WayIndexWidth-1:0] invalid_way;
  logic plru_found;
  logic [WayIndexWidth-1:0] plru_way;
  logic victim_found;
  logic [WayIndexWidth-1:0] victim_way;
  mesi_e victim_state;
  logic victim_reads;
  logic victim_device;
  logic victim_leaves;
  mesi_e hit_state;
  logic hit_poison;
  logic merge_allowed;
  logic no_victim;
  logic [WayIndexWidth-1:0] scrub_way;
  logic plan_tag_write;
  logic plan_touch;

  // Plan: what the operation needs and what it does
  logic need_mshr;
  logic need_evict;
  logic need_bank;
  logic resources_ok;
  logic plan_merge;
  logic plan_array;
  logic plan_done;
  logic plan_write_done;
  wait_reason_e plan_reason;
  wait_reason_e missing_reason;
  mshr_alloc_t plan_mshr;
  evict_alloc_t plan_evict;
  array_req_t plan_array_req;

  assign accel = (op_i.source == SrcPort) || (op_i.source == SrcReplay);
  assign scrub = (op_i.source == SrcScrub);
  assign write = (op_i.kind == OpWrite);
  assign device = window_i && device_i;

  // A host-bias line of the window is never allocated
  assign policy = (window_i && !device_i && (op_i.policy == PolicyWriteBack)) ?
      PolicyStreaming : op_i.policy;
  assign direct = (policy == PolicyDirect);
  assign reserved = mshr_i.reserved_ways[Ways-1:0];
  assign bank_ok = bank_ready_i[op_i.addr[$clog2(Banks)-1:0]];
  assign hit_state = states_i[hit_way_i];
  assign hit_poison = poisons_i[hit_way_i];
  assign scrub_way = op_i.way[WayIndexWidth-1:0];
  assign merge_allowed = mshr_i.can_merge && !mshr_i.no_way && !direct &&
      (!write || mshr_i.write_merge_ok);

  // Victim: an invalid unreserved way first, else pseudo-LRU among unreserved
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      unreserved_invalid[way] = !reserved[way] && (states_i[way] == StateI);
    end
  end

  au_prio_enc #(
      .Width(Ways)
  ) u_invalid_enc (
      .request_i(unreserved_invalid),
      .valid_o  (invalid_found),
      .index_o  (invalid_way)
  );

  au_plru_tree #(
      .Ways(Ways)
  ) u_victim (
      .state_i       (plru_i),
      .touch_valid_i (1'b0),
      .touch_way_i   ('0),
      .state_o       (),
      .eligible_i    (~reserved),
      .victim_valid_o(plru_found),
      .victim_way_o  (plru_way)
  );

  assign victim_found = invalid_found || plru_found;
  assign victim_way = invalid_found ? invalid_way : plru_way;
  assign victim_state = states_i[victim_way];

  // Only dirty victims, and E victims sent as CleanEvict, read their data. A
  // victim in the window is a device-bias line, dropped silently when clean.
  assign victim_device = way_window_i[victim_way];
  assign victim_reads = (victim_state == StateM) ||
      ((victim_state == StateE) && cfg_clean_evict_i && !victim_device);
  assign victim_leaves = (victim_state == StateM) || ((victim_state != StateI) && !victim_device);

  // Decide in the priority order of the flows
  always_comb begin
    need_mshr = 1'b0;
    need_evict = 1'b0;
    need_bank = 1'b0;
    plan_merge = 1'b0;
    plan_array = 1'b0;
    plan_done = 1'b1;
    plan_write_done = 1'b0;
    plan_reason = WaitNone;
    plan_mshr = '0;
    plan_evict = '0;
    plan_array_req = '0;
    plan_tag_write = 1'b0;
    tag_way_o = hit_way_i;
    tag_state_o = StateI;
    tag_poison_o = 1'b0;
    plan_touch = 1'b0;
    touch_way_o = hit_way_i;

    plan_mshr.addr = op_i.addr;
    plan_mshr.device = device;
    plan_mshr.op.write = write;
    plan_mshr.op.full = op_i.full;
    plan_mshr.op.port = op_i.port;
    plan_mshr.op.slot = op_i.slot;
    plan_evict.port = op_i.port;
    plan_evict.slot = op_i.slot;
    plan_array_req.addr = op_i.addr;
    plan_array_req.way = way_t'(hit_way_i);
    plan_array_req.port = op_i.port;
    plan_array_req.slot = op_i.slot;
    plan_array_req.evict = evict_alloc_id_i;

    if (error_i) begin
      // S4 writes the corrected set and the operation runs again
      plan_done   = !accel;
      plan_reason = accel ? WaitRetry : WaitNone;
    end else if (scrub) begin
      // Poison a modified line or drop a clean one, if the way still holds it.
      // A clean host-memory line leaves with CleanEvictNoData, so that the
      // host stops counting it as held. Without a free eviction entry the
      // scrub is dropped and the line stays until a later read asks again.
      if (states_i[scrub_way] != StateI && (tags_i[scrub_way] == op_i.addr[LineAddrWidth-1:SetBits])
          && !reserved[scrub_way] && !mshr_i.hit && !evict_i.hit) begin
        plan_tag_write = 1'b1;
        tag_way_o = scrub_way;
        tag_state_o = (states_i[scrub_way] == StateM) ? StateM : StateI;
        tag_poison_o = (states_i[scrub_way] == StateM);
        need_evict = (states_i[scrub_way] != StateM) && !way_window_i[scrub_way];
        plan_evict.addr = op_i.addr;
        plan_evict.kind = EvictCleanNoData;
        plan_evict.poison = poisons_i[scrub_way];
        plan_evict.port = '0;
        plan_evict.slot = '0;
      end
    end else if (!accel) begin
      // Snoops, host accesses and walk steps are decided apart
      plan_done = 1'b1;
    end else if (window_i && blocked_i) begin
      plan_done   = 1'b0;
      plan_reason = WaitGranule;
    end else if (home_hit_i) begin
      plan_done   = 1'b0;
      plan_reason = WaitLine;
    end else if (op_i.source == SrcPort && replay_hit_i) begin
      plan_done   = 1'b0;
      plan_reason = WaitLine;
    end else if (evict_i.hit) begin
      plan_done   = 1'b0;
      plan_reason = WaitLine;
    end else if (mshr_i.hit) begin
      if (merge_allowed) begin
        plan_merge = 1'b1;
        plan_done  = merge_accept_i;
      end else begin
        plan_done = 1'b0;
      end
      plan_reason = merge_accept_i && merge_allowed ? WaitNone : WaitLine;
    end else if (hit_i) begin
      if (direct) begin
        // Write the line back first, then run again as a miss. A clean
        // device-bias line is dropped and the operation runs again at once.
        need_evict = 1'b1;
        need_bank = (hit_state == StateM);
        plan_done = 1'b0;
        plan_reason = WaitLine;
        plan_evict.addr = op_i.addr;
        plan_evict.kind = device ? EvictDevice : (hit_state == StateM) ? EvictDirty :
            EvictCleanNoData;
        plan_evict.mask = device ? '1 : '0;
        plan_evict.data_from_array = (hit_state == StateM);
        plan_evict.poison = hit_poison;
        plan_array = (hit_state == StateM);
        plan_array_req.kind = ArrayVictim;
        plan_array_req.poisoned = hit_poison;
        plan_tag_write = 1'b1;
        tag_state_o = StateI;
        if (device && (hit_state != StateM)) begin
          need_evict  = 1'b0;
          plan_reason = WaitRetry;
        end
      end else if (!write) begin
        need_bank = 1'b1;
        plan_array = 1'b1;
        plan_array_req.kind = ArrayRead;
        plan_array_req.poisoned = hit_poison;
        plan_touch = 1'b1;
      end else if (hit_state != StateS) begin
        // A full write clears the poison, a partial one keeps it
        need_bank = 1'b1;
        plan_array = 1'b1;
        plan_write_done = 1'b1;
        plan_array_req.kind = ArrayWrite;
        plan_array_req.mask = wmask_i;
        plan_array_req.data = wdata_i;
        plan_tag_write = (hit_state == StateE) || (hit_poison && op_i.full);
        tag_state_o = StateM;
        tag_poison_o = hit_poison && !op_i.full;
        plan_touch = 1'b1;
      end else begin
        // Upgrade in place; the way stays S and reserved
        need_mshr = 1'b1;
        plan_mshr.kind = op_i.full ? MissRdOwnNoData : MissRdOwn;
        plan_mshr.has_way = 1'b1;
        plan_mshr.way = way_t'(hit_way_i);
        plan_mshr.upgrade = 1'b1;
        plan_touch = 1'b1;
      end
    end else if (policy == PolicyWriteBack) begin
      // Allocate a way and evict its line
      need_mshr = 1'b1;
      need_evict = victim_found && victim_leaves;
      need_bank = victim_found && victim_reads;
      plan_mshr.kind = !write ? MissRdShared : op_i.full ? MissRdOwnNoData : MissRdOwn;
      plan_mshr.has_way = 1'b1;
      plan_mshr.way = way_t'(victim_way);
      plan_evict.addr = {tags_i[victim_way], op_i.addr[SetBits-1:0]};
      plan_evict.kind = victim_device ? EvictDevice : (victim_state == StateM) ? EvictDirty :
          victim_reads ? EvictClean : EvictCleanNoData;
      plan_evict.mask = victim_device ? '1 : '0;
      plan_evict.data_from_array = victim_reads;
      plan_evict.poison = poisons_i[victim_way];
      plan_evict.port = '0;
      plan_evict.slot = '0;
      plan_array = victim_reads;
      plan_array_req.kind = ArrayVictim;
      plan_array_req.addr = plan_evict.addr;
      plan_array_req.way = way_t'(victim_way);
      plan_array_req.poisoned = poisons_i[victim_way];
      plan_array_req.port = '0;
      plan_array_req.slot = '0;
      // The victim keeps its tag until the fill tag write, hidden by the reservation.
      // Writing it invalid here would take the tag write port on nearly every miss
      // once the cache is full, and the fill tag writes would starve behind it.
      plan_touch = 1'b1;
      touch_way_o = victim_way;
    end else if (!write) begin
      // Non-allocating read
      need_mshr = 1'b1;
      plan_mshr.kind = MissRdCurr;
    end else if (device) begin
      // Non-allocating device-bias write, byte-strobed at memory
      need_evict = 1'b1;
      plan_evict.addr = op_i.addr;
      plan_evict.kind = EvictDevice;
      plan_evict.mask = wmask_i;
      plan_evict.data = wdata_i;
    end else if (op_i.full) begin
      // Non-allocating full write
      need_evict = 1'b1;
      plan_evict.addr = op_i.addr;
      plan_evict.kind = EvictItoMWr;
      plan_evict.mask = wmask_i;
      plan_evict.data = wdata_i;
    end else begin
      // Non-allocating partial write: fetch, merge in the eviction entry, write back
      need_mshr = 1'b1;
      need_evict = 1'b1;
      plan_mshr.kind = MissRdOwn;
      plan_mshr.to_evict = 1'b1;
      plan_mshr.evict = evict_alloc_id_i;
      plan_evict.addr = op_i.addr;
      plan_evict.kind = EvictWriteOut;
      plan_evict.mask = wmask_i;
      plan_evict.data = wdata_i;
    end
  end

  // Check that every resource is there, or replay naming the first missing one
  always_comb begin
    missing_reason = WaitNone;
    if (need_mshr && (!mshr_alloc_ready_i || set_held_i)) begin
      missing_reason = WaitMshr;
    end else if (need_evict && !evict_open(
            evict_alloc_ready_i, plan_evict.kind, plan_evict.data_from_array
        )) begin
      missing_reason = WaitEvict;
    end else if (need_bank && !bank_ok) begin
      missing_reason = WaitBank;
    end
  end

  // A miss with no unreserved way waits for an MSHR to finish
  assign no_victim = accel && !error_i && !(window_i && blocked_i) && !home_hit_i &&
      !(op_i.source == SrcPort && replay_hit_i) && !evict_i.hit && !mshr_i.hit && !hit_i &&
      (policy == PolicyWriteBack) && !victim_found;

  assign resources_ok = (missing_reason == WaitNone) && !no_victim;

  // Outputs
  assign mshr_alloc_valid_o = valid_i && need_mshr && resources_ok;
  assign mshr_alloc_o = plan_mshr;
  assign merge_valid_o = valid_i && plan_merge;
  assign merge_id_o = mshr_i.id;
  assign merge_o = plan_mshr.op;
  assign evict_alloc_valid_o = valid_i && need_evict && resources_ok;
  assign evict_alloc_o = plan_evict;
  assign array_req_valid_o = valid_i && plan_array && resources_ok;
  assign array_req_o = plan_array_req;
  assign write_done_valid_o = valid_i && plan_write_done && resources_ok;
  assign write_done_o = '{port: op_i.port, slot: op_i.slot, error: 1'b0};

  assign tag_write_o = valid_i && plan_tag_write && resources_ok;
  assign touch_o = valid_i && plan_touch && resources_ok;

  assign result_valid_o = valid_i;
  always_comb begin
    result_o.op = op_i;
    result_o.op.way = way_t'(hit_way_i);
    if (no_victim) begin
      result_o.outcome = OutcomeReplay;
      result_o.reason  = WaitMshr;
    end else if (!resources_ok) begin
      result_o.outcome = OutcomeReplay;
      result_o.reason  = missing_reason;
    end else if (!plan_done) begin
      result_o.outcome = accel ? OutcomeReplay : OutcomeRetry;
      result_o.reason  = plan_reason;
    end else begin
      result_o.outcome = OutcomeDone;
      result_o.reason  = WaitNone;
    end
    if (!accel && error_i) begin
      result_o.outcome = OutcomeRetry;
    end
  end

  // Assertions. The checks on the decision are clocked in the tag pipeline,
  // so that they hold off while the stage registers are in reset.
  `AU_ASSERT_INIT(decide_ways_power_of_two, (Ways >= 2) && ((Ways & (Ways - 1)) == 0))

endmodule
