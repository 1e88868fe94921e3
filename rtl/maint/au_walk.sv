// Range walker

`include "au_assert.svh"

module au_walk
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned Clients = 2,
    parameter int unsigned MaxSteps = WalkSteps,
    parameter int unsigned StepGap = 2,
    parameter int unsigned RetryGap = 16,
    parameter int unsigned HoldRetries = 4,
    localparam int unsigned ClientWidth = (Clients > 1) ? $clog2(Clients) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Clients, the lowest index first
    input  logic      [Clients-1:0] req_valid_i,
    output logic      [Clients-1:0] req_ready_o,
    input  walk_req_t [Clients-1:0] req_i,
    output logic      [Clients-1:0] done_o,
    output logic                    busy_o,

    // Walk source of the arbiter and the range read by S3
    output logic        walk_op_valid_o,
    input  logic        walk_op_ready_i,
    output pipe_op_t    walk_op_o,
    output walk_range_t walk_range_o,

    // Set in which S3 holds new MSHR allocations for a step that waits
    output logic       walk_hold_o,
    output line_addr_t walk_hold_addr_o,

    // Steps that claim an eviction entry, by the slot their operations
    // carry, and the number of older claims of each
    output walk_claims_t walk_claims_o,
    output walk_ranks_t  walk_ranks_o,

    // S3 result broadcast
    input logic         result_valid_i,
    input pipe_result_t result_i,

    // Lines handed to the eviction buffer by walk steps, and its releases
    input logic       wb_valid_i,
    input line_addr_t wb_addr_i,
    input logic       release_valid_i,
    input line_addr_t release_addr_i,

    // Longest step wait and busy-set retries, for the registers
    input  logic        stats_clear_i,
    output walk_stats_t stats_o
);

  localparam int unsigned Sets = Cfg.NumSets;
  localparam int unsigned Entries = Cfg.NumEvicts;
  localparam int unsigned StepWidth = $clog2(Sets + 1);
  localparam int unsigned CountWidth = $clog2(MaxSteps + 1);
  localparam int unsigned GapWidth = $clog2(StepGap + 1);
  localparam int unsigned RetryWidth = $clog2(RetryGap + 1);
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned StepIndexWidth = (MaxSteps > 1) ? $clog2(MaxSteps) : 1;
  localparam int unsigned TriesWidth = $clog2(HoldRetries + 1);
  localparam line_addr_t LastSetSpan = line_addr_t'(Sets) - 1'b1;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkSetup,
    WalkRun,
    WalkYield
  } walk_state_e;

  walk_state_e state_d, state_q;
  logic [ClientWidth-1:0] client_d, client_q;
  op_kind_e kind_d, kind_q;
  walk_range_t range_d, range_q;
  line_addr_t cursor_d, cursor_q;
  logic [StepWidth-1:0] remaining_d, remaining_q;
  logic [CountWidth-1:0] steps_d, steps_q;
  logic [GapWidth-1:0] gap_d, gap_q;
  logic [RetryWidth-1:0] retry_wait_d, retry_wait_q;
  logic op_valid_d, op_valid_q;
  line_addr_t op_addr_d, op_addr_q;
  logic [StepIndexWidth-1:0] op_step_d, op_step_q;
  logic [CountWidth-1:0] in_pipe_d, in_pipe_q;
  logic [Clients-1:0] done_d, done_q;

  // Client pick
  logic grant_valid;
  logic [ClientWidth-1:0] grant_index;
  logic grant;
  line_addr_t span;

  // Walk parked for a flip, and its steps that are not done
  logic preempt;
  logic park;
  logic resume;
  logic parked_d, parked_q;
  logic [ClientWidth-1:0] parked_client_q;
  op_kind_e parked_kind_q;
  walk_range_t parked_range_q;
  line_addr_t parked_cursor_q;
  logic [StepWidth-1:0] parked_remaining_q;
  logic [CountWidth-1:0] parked_steps_q;
  logic [MaxSteps-1:0] parked_slots_q;
  line_addr_t [MaxSteps-1:0] parked_addr_q;
  logic [MaxSteps-1:0][TriesWidth-1:0] parked_tries_q;
  logic [MaxSteps-1:0] reissue_d, reissue_q;
  logic reissue_valid;
  logic [StepIndexWidth-1:0] reissue_index;

  // Step issue
  logic op_fire;
  logic load_retry;
  logic load_reissue;
  logic load_new;
  logic step_result;
  logic step_done;
  logic step_retry;

  // Retry queue
  logic retry_push_ready;
  logic retry_pop_valid;
  logic [StepIndexWidth-1:0] retry_head;
  logic [CountWidth-1:0] retry_count;

  // Steps in flight and their MSHR retries
  logic [MaxSteps-1:0] slot_busy_d, slot_busy_q;
  line_addr_t [MaxSteps-1:0] slot_addr_q;
  logic [MaxSteps-1:0][TriesWidth-1:0] slot_tries_d, slot_tries_q;
  logic slot_free_valid;
  logic [StepIndexWidth-1:0] slot_free_index;
  logic [MaxSteps-1:0] slot_match;
  logic result_slot_valid;
  logic [StepIndexWidth-1:0] result_slot;
  logic [MaxSteps-1:0] claim_d, claim_q;
  logic [MaxSteps-1:0][MaxSteps-1:0] older_d, older_q;
  logic step_mshr_retry;
  logic hold_take;
  logic hold_d, hold_q;
  line_addr_t hold_addr_d, hold_addr_q;

  // Step figures
  logic [MaxSteps-1:0][WalkWaitBits-1:0] slot_wait_d, slot_wait_q;
  logic [MaxSteps-1:0] done_slots_q;
  logic busy_retry_q;
  logic [WalkWaitBits-1:0] done_wait;
  logic [WalkWaitBits-1:0] longest_d, longest_q;
  logic [WalkRetryBits-1:0] retries_d, retries_q;

  // Write-backs in flight, each with the client of its walk
  logic [Entries-1:0] wb_busy_d, wb_busy_q;
  logic [Entries-1:0] wb_released;
  logic [Entries-1:0] wb_own;
  line_addr_t [Entries-1:0] wb_addr_q;
  logic [Entries-1:0][ClientWidth-1:0] wb_client_q;
  logic wb_free_valid;
  logic [EntryWidth-1:0] wb_free_index;
  logic walk_end;

  // Pick a client
  au_prio_enc #(
      .Width(Clients)
  ) u_client_pick (
      .request_i(req_valid_i),
      .valid_o  (grant_valid),
      .index_o  (grant_index)
  );

  // Yield to a waiting flip at once, because the flip may not wait for a
  // maintenance step that waits for the host. The walk is parked, and the
  // flip granted, once no step of the walk is in the pipeline. The parked
  // walk resumes as the flip's walk ends.
  assign preempt = (state_q == WalkRun) && (client_q != '0) && req_valid_i[0] && !walk_end;
  assign park = (state_q == WalkYield) && !op_valid_q && (in_pipe_q == '0);
  assign resume = walk_end && parked_q;
  assign grant = ((state_q == WalkIdle) && grant_valid) || park;

  always_comb begin
    req_ready_o = '0;
    if (park) begin
      req_ready_o[0] = 1'b1;
    end else if (grant) begin
      req_ready_o[grant_index] = 1'b1;
    end
  end

  // Retry queue of the slots of steps that S3 sent back
  au_fifo #(
      .T    (logic [StepIndexWidth-1:0]),
      .Depth(MaxSteps)
  ) u_retry (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (park),
      .push_valid_i(step_retry),
      .push_ready_o(retry_push_ready),
      .push_data_i (result_slot),
      .pop_valid_o (retry_pop_valid),
      .pop_ready_i (load_retry),
      .pop_data_o  (retry_head),
      .count_o     (retry_count)
  );

  // Classify the results of walk steps
  assign step_result = result_valid_i && (result_i.op.source == SrcWalk);
  assign step_done = step_result && (result_i.outcome == OutcomeDone);
  assign step_retry = step_result && (result_i.outcome != OutcomeDone);

  // Refill the step register, a retried step first, then a step of a
  // resumed walk, then a new one. A step is loaded only into an empty
  // register, so the arbiter's late ready does not reach the cursor and the
  // step slots. The gap after each step hides the lost cycle.
  assign op_fire = walk_op_valid_o && walk_op_ready_i;
  assign load_retry = (state_q == WalkRun) && !op_valid_q && retry_pop_valid &&
                      (retry_wait_q == '0);
  assign load_reissue = (state_q == WalkRun) && !op_valid_q && !load_retry && reissue_valid &&
                        (retry_wait_q == '0);
  assign load_new = (state_q == WalkRun) && !op_valid_q && !load_retry && !reissue_valid &&
                    (remaining_q != '0) && (steps_q < CountWidth'(MaxSteps));

  au_prio_enc #(
      .Width(MaxSteps)
  ) u_reissue_pick (
      .request_i(reissue_q),
      .valid_o  (reissue_valid),
      .index_o  (reissue_index)
  );

  always_comb begin
    reissue_d = reissue_q;
    if (resume) begin
      reissue_d = parked_slots_q;
    end else if (load_reissue) begin
      reissue_d[reissue_index] = 1'b0;
    end
  end

  assign span = range_q.last - range_q.base;

  // Track every step from its first load to its done result
  au_prio_enc #(
      .Width(MaxSteps)
  ) u_slot_free (
      .request_i(~slot_busy_q),
      .valid_o  (slot_free_valid),
      .index_o  (slot_free_index)
  );

  assign step_mshr_retry = step_retry && (result_i.reason == WaitMshr);

  au_prio_enc #(
      .Width(MaxSteps)
  ) u_result_slot (
      .request_i(slot_match),
      .valid_o  (result_slot_valid),
      .index_o  (result_slot)
  );

  // A step turned back for an eviction entry claims one. It keeps the claim
  // while it waits for an MSHR or a bank, and gives it up with its next
  // result of any other kind, once it has taken an entry or is done. A new
  // claim ranks behind every claim held when it is made.
  always_comb begin
    claim_d = claim_q;
    older_d = older_q;
    for (int unsigned i = 0; i < MaxSteps; i++) begin
      if (step_result && slot_match[i]) begin
        if (step_retry && (result_i.reason == WaitEvict)) begin
          claim_d[i] = 1'b1;
          if (!claim_q[i]) begin
            older_d[i] = claim_q;
          end
        end else if (!step_retry || !(result_i.reason inside {WaitMshr, WaitBank})) begin
          claim_d[i] = 1'b0;
          older_d[i] = '0;
          for (int unsigned j = 0; j < MaxSteps; j++) begin
            older_d[j][i] = 1'b0;
          end
        end
      end
    end
    if (park) begin
      claim_d = '0;
      older_d = '0;
    end
  end

  always_comb begin
    slot_busy_d = slot_busy_q;
    slot_tries_d = slot_tries_q;
    hold_take = 1'b0;
    for (int unsigned i = 0; i < MaxSteps; i++) begin
      slot_match[i] = slot_busy_q[i] && (slot_addr_q[i] == result_i.op.addr);
      if (step_done && slot_match[i]) begin
        slot_busy_d[i] = 1'b0;
      end
      if (step_mshr_retry && slot_match[i] && (slot_tries_q[i] != TriesWidth'(HoldRetries))) begin
        slot_tries_d[i] = slot_tries_q[i] + 1'b1;
      end
      if (step_mshr_retry && slot_match[i] && (slot_tries_q[i] >= TriesWidth'(HoldRetries - 1))) begin
        hold_take = !hold_q;
      end
    end
    if (load_new) begin
      slot_busy_d[slot_free_index]  = 1'b1;
      slot_tries_d[slot_free_index] = '0;
    end
    if (park) begin
      slot_busy_d = '0;
    end else if (resume) begin
      slot_busy_d  = parked_slots_q;
      slot_tries_d = parked_tries_q;
    end
  end

  // Hold the set of the first step that has waited HoldRetries times for an
  // MSHR, until that step is done or its walk is parked. One set is held at
  // a time.
  always_comb begin
    hold_d = hold_q;
    hold_addr_d = hold_addr_q;
    if (park) begin
      hold_d = 1'b0;
    end else if (hold_take) begin
      hold_d = 1'b1;
      hold_addr_d = result_i.op.addr;
    end else if (hold_q && step_done && (result_i.op.addr == hold_addr_q)) begin
      hold_d = 1'b0;
    end
  end

  // Count the cycles of every step from its load to its done result
  always_comb begin
    for (int unsigned i = 0; i < MaxSteps; i++) begin
      slot_wait_d[i] = slot_wait_q[i];
      if (slot_busy_q[i] && (slot_wait_q[i] != '1)) begin
        slot_wait_d[i] = slot_wait_q[i] + 1'b1;
      end
    end
    if (load_new) begin
      slot_wait_d[slot_free_index] = '0;
    end
    if (load_reissue) begin
      slot_wait_d[reissue_index] = '0;
    end
  end

  // Compare a step's wait in the cycle after its done result, when its count
  // has stopped. A clear keeps what arrives in its own cycle.
  always_comb begin
    done_wait = '0;
    for (int unsigned i = 0; i < MaxSteps; i++) begin
      done_wait = done_wait | (done_slots_q[i] ? slot_wait_q[i] : '0);
    end
  end

  always_comb begin
    longest_d = stats_clear_i ? '0 : longest_q;
    retries_d = stats_clear_i ? '0 : retries_q;
    if ((done_slots_q != '0) && (done_wait > longest_d)) begin
      longest_d = done_wait;
    end
    if (busy_retry_q && (retries_d != '1)) begin
      retries_d = retries_d + 1'b1;
    end
  end

  // Match the release of an eviction entry with its write-back slot
  always_comb begin
    wb_released = '0;
    wb_own = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      wb_released[i] = release_valid_i && wb_busy_q[i] && (wb_addr_q[i] == release_addr_i);
      wb_own[i] = wb_busy_q[i] && (wb_client_q[i] == client_q);
    end
  end

  // Find a free write-back slot. A slot released in this cycle counts as
  // free, because the eviction buffer reports a release one cycle after it
  // frees the entry, which a write-back may take in that same cycle.
  au_prio_enc #(
      .Width(Entries)
  ) u_wb_free (
      .request_i(~wb_busy_q | wb_released),
      .valid_o  (wb_free_valid),
      .index_o  (wb_free_index)
  );

  always_comb begin
    wb_busy_d = wb_busy_q & ~wb_released;
    if (wb_valid_i && wb_free_valid) begin
      wb_busy_d[wb_free_index] = 1'b1;
    end
  end

  // A walk ends without waiting for the write-backs of a parked walk
  assign walk_end = (state_q == WalkRun) && (remaining_q == '0) && (steps_q == '0) &&
                    (wb_own == '0) && !wb_valid_i;

  // Count the steps between their issue and their result
  always_comb begin
    in_pipe_d = in_pipe_q;
    if (op_fire && !step_result) begin
      in_pipe_d = in_pipe_q + 1'b1;
    end else if (!op_fire && step_result) begin
      in_pipe_d = in_pipe_q - 1'b1;
    end
  end

  // Walk sequence
  always_comb begin
    state_d = state_q;
    client_d = client_q;
    kind_d = kind_q;
    range_d = range_q;
    cursor_d = cursor_q;
    remaining_d = remaining_q;
    steps_d = steps_q;
    gap_d = gap_q;
    retry_wait_d = retry_wait_q;
    op_valid_d = op_valid_q;
    op_addr_d = op_addr_q;
    op_step_d = op_step_q;
    parked_d = parked_q;
    done_d = '0;

    if (gap_q != '0) begin
      gap_d = gap_q - 1'b1;
    end
    if (retry_wait_q != '0) begin
      retry_wait_d = retry_wait_q - 1'b1;
    end

    // Issue, load and count steps
    if (op_fire) begin
      op_valid_d = 1'b0;
      gap_d = GapWidth'(StepGap - 1);
    end
    if (load_retry) begin
      op_valid_d = 1'b1;
      op_addr_d  = slot_addr_q[retry_head];
      op_step_d  = retry_head;
    end else if (load_reissue) begin
      op_valid_d = 1'b1;
      op_addr_d  = slot_addr_q[reissue_index];
      op_step_d  = reissue_index;
    end else if (load_new) begin
      op_valid_d = 1'b1;
      op_addr_d = cursor_q;
      op_step_d = slot_free_index;
      cursor_d = cursor_q + 1'b1;
      remaining_d = remaining_q - 1'b1;
    end
    if (load_new && !step_done) begin
      steps_d = steps_q + 1'b1;
    end else if (!load_new && step_done) begin
      steps_d = steps_q - 1'b1;
    end

    // Hold a step that waits for a resource back, so that it does not spin
    // in the pipeline. A set step with ways left runs again at once.
    if (step_retry && (result_i.reason != WaitNone)) begin
      retry_wait_d = RetryWidth'(RetryGap);
    end

    case (state_q)
      WalkIdle: begin
        if (grant) begin
          state_d = WalkSetup;
          client_d = grant_index;
          kind_d = req_i[grant_index].kind;
          range_d.base = req_i[grant_index].base;
          range_d.last = req_i[grant_index].last;
          range_d.by_set = 1'b0;
          range_d.blocked = req_i[grant_index].blocked;
        end
      end

      // Walk set by set when the range covers at least one line per set
      WalkSetup: begin
        state_d = WalkRun;
        range_d.by_set = (span >= LastSetSpan);
        if (span >= LastSetSpan) begin
          cursor_d = '0;
          remaining_d = StepWidth'(Sets);
        end else begin
          cursor_d = range_q.base;
          remaining_d = StepWidth'(span) + 1'b1;
        end
      end

      WalkRun: begin
        if (resume) begin
          done_d[client_q] = 1'b1;
          parked_d = 1'b0;
          client_d = parked_client_q;
          kind_d = parked_kind_q;
          range_d = parked_range_q;
          cursor_d = parked_cursor_q;
          remaining_d = parked_remaining_q;
          steps_d = parked_steps_q;
        end else if (walk_end) begin
          state_d = WalkIdle;
          done_d[client_q] = 1'b1;
        end else if (preempt) begin
          state_d = WalkYield;
        end
      end

      // Let the last step leave the pipeline, then give the walker to the flip
      WalkYield: begin
        if (park) begin
          state_d = WalkSetup;
          parked_d = 1'b1;
          steps_d = '0;
          client_d = '0;
          kind_d = req_i[0].kind;
          range_d.base = req_i[0].base;
          range_d.last = req_i[0].last;
          range_d.by_set = 1'b0;
          range_d.blocked = req_i[0].blocked;
        end
      end

      default: state_d = WalkIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      client_q <= '0;
      kind_q <= OpWalkClean;
      range_q <= '0;
      cursor_q <= '0;
      remaining_q <= '0;
      steps_q <= '0;
      gap_q <= '0;
      retry_wait_q <= '0;
      op_valid_q <= 1'b0;
      op_addr_q <= '0;
      op_step_q <= '0;
      claim_q <= '0;
      older_q <= '0;
      in_pipe_q <= '0;
      done_q <= '0;
      wb_busy_q <= '0;
      slot_busy_q <= '0;
      slot_tries_q <= '0;
      hold_q <= 1'b0;
      hold_addr_q <= '0;
      slot_wait_q <= '0;
      done_slots_q <= '0;
      busy_retry_q <= 1'b0;
      longest_q <= '0;
      retries_q <= '0;
      parked_q <= 1'b0;
      reissue_q <= '0;
      parked_client_q <= '0;
      parked_kind_q <= OpWalkClean;
      parked_range_q <= '0;
      parked_cursor_q <= '0;
      parked_remaining_q <= '0;
      parked_steps_q <= '0;
      parked_slots_q <= '0;
      parked_tries_q <= '0;
    end else begin
      state_q <= state_d;
      client_q <= client_d;
      kind_q <= kind_d;
      range_q <= range_d;
      cursor_q <= cursor_d;
      remaining_q <= remaining_d;
      steps_q <= steps_d;
      gap_q <= gap_d;
      retry_wait_q <= retry_wait_d;
      op_valid_q <= op_valid_d;
      op_addr_q <= op_addr_d;
      op_step_q <= op_step_d;
      claim_q <= claim_d;
      older_q <= older_d;
      in_pipe_q <= in_pipe_d;
      done_q <= done_d;
      wb_busy_q <= wb_busy_d;
      slot_busy_q <= slot_busy_d;
      slot_tries_q <= slot_tries_d;
      hold_q <= hold_d;
      hold_addr_q <= hold_addr_d;
      slot_wait_q <= slot_wait_d;
      done_slots_q <= step_done ? slot_match : '0;
      busy_retry_q <= step_mshr_retry;
      longest_q <= longest_d;
      retries_q <= retries_d;
      parked_q <= parked_d;
      reissue_q <= reissue_d;
      if (park) begin
        parked_client_q <= client_q;
        parked_kind_q <= kind_q;
        parked_range_q <= range_q;
        parked_cursor_q <= cursor_q;
        parked_remaining_q <= remaining_q;
        parked_steps_q <= steps_q;
        parked_slots_q <= slot_busy_q;
        parked_tries_q <= slot_tries_q;
      end
    end
  end

  // Record the address and client of every handed-over line
  always_ff @(posedge clk_i) begin
    if (wb_valid_i && wb_free_valid) begin
      wb_addr_q[wb_free_index]   <= wb_addr_i;
      wb_client_q[wb_free_index] <= client_q;
    end
  end

  // Record the address of every step, and bring back those of a parked walk
  always_ff @(posedge clk_i) begin
    if (resume) begin
      slot_addr_q <= parked_addr_q;
    end else if (load_new) begin
      slot_addr_q[slot_free_index] <= cursor_q;
    end
  end

  // Keep the step addresses of a parked walk. Its busy slots are the steps
  // not done, each issued again once the walk resumes.
  always_ff @(posedge clk_i) begin
    if (park) begin
      parked_addr_q <= slot_addr_q;
    end
  end

  // Outputs
  always_comb begin
    walk_op_o = '0;
    walk_op_o.source = SrcWalk;
    walk_op_o.kind = kind_q;
    walk_op_o.policy = PolicyWriteBack;
    walk_op_o.addr = op_addr_q;
    walk_op_o.slot = slot_t'(op_step_q);
  end

  assign walk_op_valid_o = op_valid_q && (gap_q == '0);
  assign walk_range_o = range_q;
  assign walk_hold_o = hold_q;
  assign walk_hold_addr_o = hold_addr_q;
  assign walk_claims_o = walk_claims_t'(claim_q);
  assign done_o = done_q;
  assign busy_o = (state_q != WalkIdle);
  assign stats_o = '{busy_retries: retries_q, longest_wait: longest_q};

  // Rank each claim by the claims older than it
  always_comb begin
    walk_ranks_o = '0;
    for (int unsigned i = 0; i < MaxSteps; i++) begin
      walk_ranks_o[i] = WalkRankBits'($countones(older_q[i]));
    end
  end

  // Claims are totally ordered: of two claims exactly one is the older
  logic claim_order_ok;

  always_comb begin
    claim_order_ok = 1'b1;
    for (int unsigned i = 0; i < MaxSteps; i++) begin
      if (((older_q[i] & ~claim_q) != '0) || (!claim_q[i] && (older_q[i] != '0))) begin
        claim_order_ok = 1'b0;
      end
      for (int unsigned j = 0; j < MaxSteps; j++) begin
        if (claim_q[i] && claim_q[j] && (i != j) && (older_q[i][j] == older_q[j][i])) begin
          claim_order_ok = 1'b0;
        end
      end
    end
  end

  // Assertions
  `AU_ASSERT_INIT(
      walk_sizes,
      (Sets >= 2) && (MaxSteps >= 1) && (StepGap >= 1) && (Entries >= 1) && (HoldRetries >= 1))
  `AU_ASSERT_INIT(walk_claims_fit, (MaxSteps <= WalkSteps) && (MaxSteps <= (1 << SlotWidth)))
  `AU_ASSERT_KNOWN(known_outputs, {walk_op_valid_o, req_ready_o, done_o, busy_o})
  `AU_ASSERT_STABLE_VALID(walk_op_stable, walk_op_valid_o, walk_op_ready_i, walk_op_o)
  `AU_ASSERT(walk_kind_legal,
             walk_op_valid_o |-> (walk_op_o.kind inside {OpWalkClean, OpWalkFlush}))
  `AU_ASSERT(
      request_kind_legal,
      (state_q == WalkIdle && grant_valid) |-> (req_i[grant_index].kind inside {OpWalkClean, OpWalkFlush}))
  `AU_ASSERT(
      result_expected,
      step_result |-> (state_q inside {WalkRun, WalkYield}) && (steps_q != '0) && (in_pipe_q != '0))
  `AU_ASSERT(result_never_replays, step_result |-> (result_i.outcome != OutcomeReplay))
  `AU_ASSERT(retry_has_room, step_retry |-> retry_push_ready)
  `AU_ASSERT(steps_bounded, steps_q <= CountWidth'(MaxSteps))
  `AU_ASSERT(retries_counted, retry_count <= steps_q)
  `AU_ASSERT(wb_has_slot, wb_valid_i |-> wb_free_valid)
  `AU_ASSERT(wb_only_walking, wb_valid_i |-> (state_q inside {WalkRun, WalkYield}))
  `AU_ASSERT(range_held_while_running, ((state_q == WalkRun) && !resume) |=> $stable(range_q))
  `AU_ASSERT(step_has_slot, load_new |-> slot_free_valid)
  `AU_ASSERT(result_has_slot, step_result |-> $onehot(slot_match))
  `AU_ASSERT(result_slot_carried,
             step_result |-> result_slot_valid && (result_i.op.slot == slot_t'(result_slot)))
  `AU_ASSERT(claims_only_busy, (claim_q & ~slot_busy_q) == '0)
  `AU_ASSERT(claims_in_order, claim_order_ok)
  `AU_ASSERT(claims_of_one_walk, !$stable(range_q.blocked) |-> (claim_q == '0))
  `AU_ASSERT(hold_only_walking, hold_q |-> (state_q inside {WalkRun, WalkYield}))
  `AU_ASSERT_ONEHOT0(one_done, done_q)
  `AU_ASSERT_ONEHOT0(one_step_done, done_slots_q)
  `AU_ASSERT(done_slot_stopped, (done_slots_q != '0) |-> ((done_slots_q & slot_busy_q) == '0))
  `AU_ASSERT(idle_slots_not_counting, ((slot_busy_q == '0) && !load_new) |=> $stable(slot_wait_q))
  `AU_ASSERT(longest_only_grows, !stats_clear_i |=> (longest_q >= $past(longest_q)))
  `AU_ASSERT(in_pipe_bounded, in_pipe_q <= steps_q)
  `AU_ASSERT(flip_preempts, preempt |=> (state_q == WalkYield))
  `AU_ASSERT(yield_only_maintenance, (state_q == WalkYield) |-> (client_q != '0) && !parked_q)
  `AU_ASSERT(park_without_steps_in_pipe,
             park |-> !op_valid_q && (in_pipe_q == '0) && !step_result && !wb_valid_i)
  `AU_ASSERT(parked_only_maintenance, parked_q |-> (parked_client_q != '0))
  `AU_ASSERT(parked_steps_counted, parked_q |-> (parked_steps_q == CountWidth'($countones
                                   (parked_slots_q))))
  `AU_ASSERT(flip_runs_while_parked, parked_q |-> (client_q == '0) && (state_q != WalkIdle))
  `AU_ASSERT(yield_for_waiting_flip, (state_q == WalkYield) |-> req_valid_i[0])
  `AU_ASSERT(reissue_only_busy, (reissue_q & ~slot_busy_q) == '0)
  `AU_ASSERT(reissue_only_running, (reissue_q != '0) |-> (state_q inside {WalkRun, WalkYield}))

  if (StepGap > 1) begin : g_gap_check
    `AU_ASSERT(gap_after_step, op_fire |=> !walk_op_valid_o)
  end

endmodule
