// Walker and maintenance engine unit test

module tb_au_maint;

  import au_pkg::*;

  // Take the build configuration, with the grid overrides of the runner
  function automatic au_cfg_t bench_cfg();
    au_cfg_t cfg;
    cfg = AuCfgDefault;
`ifdef AU_TB_SETS
    cfg.NumSets = `AU_TB_SETS;
`endif
`ifdef AU_TB_WAYS
    cfg.NumWays = `AU_TB_WAYS;
`endif
`ifdef AU_TB_EVICTS
    cfg.NumEvicts = `AU_TB_EVICTS;
`endif
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = bench_cfg();
  localparam int unsigned Sets = Cfg.NumSets;
  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned Evicts = Cfg.NumEvicts;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned S3Latency = 3;

  // Step limits and the busy-set hold of the walker document
  localparam int unsigned MaxSteps = 4;
  localparam int unsigned RetryGap = 16;
  localparam int unsigned HoldRetries = 4;
  localparam longint unsigned HoldBound = HoldRetries * MaxSteps * (RetryGap + 10);
  localparam longint unsigned WalkTimeout = 400000;

  // Lines of the cache come from a region a few cache sizes wide
  localparam line_addr_t Region = line_addr_t'(64'h1_2340_0000 >> LineOffsetBits);
  localparam int unsigned RegionLines = 6 * Sets;

  // Bookkeeping
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL [cycle %0d] %s", cycle, what);
      // Stop early, because later checks only repeat the first fault
      if (failed == 30) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "unit test stopped after %0d failures", failed);
      end
    end
  endfunction

  function automatic void progress(string what);
    $display("[cycle %0d] %s", cycle, what);
  endfunction

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic                      flip_walk_valid = 1'b0;
  walk_req_t                 flip_walk = '0;
  logic          [      1:0] req_valid;
  logic          [      1:0] req_ready;
  walk_req_t     [      1:0] req;
  logic          [      1:0] done;
  logic                      walk_busy;
  logic                      walk_op_valid;
  logic                      walk_op_ready = 1'b0;
  pipe_op_t                  walk_op;
  walk_range_t               walk_range;
  logic                      result_valid = 1'b0;
  pipe_result_t              result = '0;
  logic                      wb_valid = 1'b0;
  line_addr_t                wb_addr = '0;
  logic                      release_valid = 1'b0;
  line_addr_t                release_addr = '0;
  logic                      cmd_valid = 1'b0;
  logic                      cmd_ready;
  maint_cmd_t                cmd = '0;
  maint_status_t             status;
  logic                      maint_walk_valid;
  logic                      maint_walk_ready;
  walk_req_t                 maint_walk;
  logic                      stats_clear = 1'b0;
  walk_stats_t               stats;
  logic                      walk_hold;
  line_addr_t                walk_hold_addr;
  walk_claims_t              walk_claims;
  walk_ranks_t               walk_ranks;

  assign req_valid = {maint_walk_valid, flip_walk_valid};
  assign req = {maint_walk, flip_walk};
  assign maint_walk_ready = req_ready[1];

  au_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .done_o         (done),
      .busy_o         (walk_busy),
      .walk_op_valid_o(walk_op_valid),
      .walk_op_ready_i(walk_op_ready),
      .walk_op_o      (walk_op),
      .walk_range_o   (walk_range),
      .walk_hold_o    (walk_hold),
      .walk_hold_addr_o(walk_hold_addr),
      .walk_claims_o  (walk_claims),
      .walk_ranks_o   (walk_ranks),
      .result_valid_i (result_valid),
      .result_i       (result),
      .wb_valid_i     (wb_valid),
      .wb_addr_i      (wb_addr),
      .release_valid_i(release_valid),
      .release_addr_i (release_addr),
      .stats_clear_i  (stats_clear),
      .stats_o        (stats)
  );

  au_maint u_maint (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .status_o        (status),
      .walk_req_valid_o(maint_walk_valid),
      .walk_req_ready_i(maint_walk_ready),
      .walk_req_o      (maint_walk),
      .walk_done_i     (done[1])
  );

  // Cache model, the stand-in for the tag array
  bit tag_valid[Sets][Ways];
  line_addr_t tag_line[Sets][Ways];
  mesi_e tag_state[Sets][Ways];
  bit tag_device[Sets][Ways];

  function automatic int unsigned set_of(line_addr_t addr);
    return int'(addr) & (Sets - 1);
  endfunction

  // Misses in flight, each reserving a way until it installs its line
  typedef struct {
    line_addr_t addr;
    int unsigned way;
    mesi_e state;
    longint unsigned release_cycle;
  } miss_t;
  miss_t misses[$];

  // Eviction buffer entries, from walk steps or from other traffic
  typedef struct {
    line_addr_t addr;
    bit walk;
    int unsigned client;
    longint unsigned release_cycle;
  } evict_t;
  evict_t evicts[$];
  int unsigned evict_capacity = Evicts;

  // The buffer reads the claims of the walker's steps and their ranks. A
  // claimed step of rank k may take an entry while more than k are free, so
  // that the k older claims are left theirs, and every other allocation only
  // an entry that the claims leave open. Clearing honor_claims makes the
  // stand-in ignore claims and ranks, to show what they buy.
  bit honor_claims = 1;

  function automatic int unsigned claim_count();
    return honor_claims ? $countones(walk_claims) : 0;
  endfunction

  function automatic int unsigned free_entries(int unsigned room);
    return (evicts.size() < room) ? room - evicts.size() : 0;
  endfunction

  function automatic bit entry_open(int unsigned room, bit claimed, int unsigned rank = 0);
    return claimed ? (free_entries(room) > rank) : (free_entries(room) > claim_count());
  endfunction

  function automatic void add_entry(line_addr_t addr, bit walk, int unsigned client,
                                    longint unsigned release_cycle);
    evict_t entry;
    entry.addr = addr;
    entry.walk = walk;
    entry.client = client;
    entry.release_cycle = release_cycle;
    evicts.push_back(entry);
  endfunction

  // A stand-in accelerator whose write-back misses take every open entry in
  // each cycle in which no walk step is in S3. Its lines lie far from the
  // region, so that no release of its entries matches a walk's write-back.
  localparam line_addr_t AccelRegion = line_addr_t'(64'h5_6780_0000 >> LineOffsetBits);
  bit accel_load = 0;
  int unsigned accel_entries = 0;
  bit walk_in_s3 = 0;

  // Eviction waits of the loaded walk, from a step's first WaitEvict to the
  // result that takes an entry. A step that finds f entries free while k
  // steps claim gets a claim of rank k, and may take an entry once more than
  // k are free. An allocation without a claim needs more free entries than
  // there are claims, and a younger claim more than its own rank, so either
  // leaves the step more free entries than its rank. An older claim takes
  // one entry and moves the step up one. More entries than its rank are
  // therefore free from the (k + 1 - f)-th release after the WaitEvict until
  // the step takes one, and never before. With at least MaxSteps entries
  // that release comes no later than that of the entries in use at the
  // WaitEvict. With fewer, k + 1 - NumEvicts of the releases are of entries
  // that older claims took meanwhile (one on the grid point). No try after
  // that release may turn the step back, and none before it may give it an
  // entry. The retry queue holds at most MaxSteps steps and lets one go
  // RetryGap cycles after each result, and a trip through the pipeline takes
  // up to 10 cycles, so the step takes its entry within
  // MaxSteps * (RetryGap + 10) (104) cycles of that release. Steps that also
  // waited for an MSHR are left out, and no claim of the walk may end
  // without an entry.
  localparam longint unsigned EvictBound = MaxSteps * (RetryGap + 10);
  bit evict_watch = 0;
  longint unsigned evict_wait_start[line_addr_t];
  int unsigned evict_wait_need[line_addr_t];
  int unsigned evict_wait_seen[line_addr_t];
  longint unsigned evict_wait_due[line_addr_t];
  bit evict_wait_beyond[line_addr_t];
  bit evict_wait_mshr[line_addr_t];
  int unsigned evict_waits = 0;
  int unsigned evict_mshr_waits = 0;
  int unsigned evict_late = 0;
  int unsigned evict_turned = 0;
  int unsigned evict_early = 0;
  int unsigned evict_beyond = 0;
  int unsigned claims_dropped = 0;
  longint unsigned evict_longest = 0;
  longint unsigned evict_past_due = 0;

  // Count a release for every waiting step, and note when a step is due
  function automatic void note_release();
    foreach (evict_wait_start[addr]) begin
      if (evict_wait_seen[addr] < evict_wait_need[addr]) begin
        evict_wait_seen[addr]++;
        if (evict_wait_seen[addr] == evict_wait_need[addr]) evict_wait_due[addr] = cycle;
      end
    end
  endfunction

  function automatic void watch_evict_wait(line_addr_t addr, outcome_e outcome,
                                           wait_reason_e reason, bit wb, int unsigned room);
    longint unsigned waited;
    bit due;
    if (outcome == OutcomeRetry && reason == WaitMshr) evict_wait_mshr[addr] = 1;
    due = evict_wait_due.exists(addr) && cycle > evict_wait_due[addr];

    // Note the older claims and the free entries at the first WaitEvict
    if (outcome == OutcomeRetry && reason == WaitEvict && !evict_wait_start.exists(addr)) begin
      int unsigned older = $countones(walk_claims);
      int unsigned free = free_entries(room);
      evict_wait_start[addr] = cycle;
      evict_wait_need[addr] = (older + 1 > free) ? older + 1 - free : 0;
      evict_wait_seen[addr] = 0;
      evict_wait_beyond[addr] = (older + 1 > room);
      if (evict_wait_need[addr] == 0) evict_wait_due[addr] = cycle;
      return;
    end
    if (!evict_wait_start.exists(addr)) return;

    // Turned back once the releases are in
    if (outcome == OutcomeRetry && reason == WaitEvict && !evict_wait_mshr.exists(addr)) begin
      if (due) evict_turned++;
      if (honor_claims) begin
        check(!due, $sformatf("step %0h turned back for an eviction entry %0d cycles after %s",
                              addr, cycle - evict_wait_due[addr], "the releases it waited for"));
      end
      return;
    end
    if (!wb) return;

    // Took its entry: not before the releases, and within the bound after
    waited = cycle - evict_wait_start[addr];
    if (evict_wait_mshr.exists(addr)) begin
      evict_mshr_waits++;
    end else begin
      check_evict_wait(addr, waited, due);
    end
    evict_wait_start.delete(addr);
    evict_wait_need.delete(addr);
    evict_wait_seen.delete(addr);
    evict_wait_due.delete(addr);
    evict_wait_beyond.delete(addr);
  endfunction

  function automatic void check_evict_wait(line_addr_t addr, longint unsigned waited, bit due);
    evict_waits++;
    if (evict_wait_beyond[addr]) evict_beyond++;
    if (waited > evict_longest) evict_longest = waited;
    if (!due) begin
      evict_early++;
    end else begin
      if (cycle - evict_wait_due[addr] > evict_past_due) begin
        evict_past_due = cycle - evict_wait_due[addr];
      end
      if (cycle > evict_wait_due[addr] + EvictBound) evict_late++;
    end
    if (honor_claims) begin
      check(due, $sformatf("step %0h took an eviction entry after %0d of the %0d releases %s", addr,
                           evict_wait_seen[addr], evict_wait_need[addr],
                           "its older claims leave it"));
      check(!due || cycle <= evict_wait_due[addr] + EvictBound, $sformatf(
            "step %0h took an eviction entry %0d cycles after its first WaitEvict, %0d after %s",
            addr, waited, cycle - evict_wait_due[addr], "the releases it waited for"));
    end
  endfunction

  // A host that keeps the GOs of the maintenance walk's write-backs. Its
  // entries stay in the buffer, and it may take all but the last two, which
  // the eviction buffer keeps for device-memory writes.
  localparam longint unsigned Never = 64'h7fff_ffff_ffff_ffff;
  bit maint_stall = 0;

  function automatic int unsigned stalled_room();
    return (evict_capacity > 2) ? evict_capacity - 2 : 1;
  endfunction

  // Walk steps between the arbiter and S3
  typedef struct {
    pipe_op_t op;
    longint unsigned s3_cycle;
  } step_t;
  step_t steps[$];

  // What the running walk must do
  bit walk_active = 0;
  int unsigned walk_client = 0;
  walk_req_t walk_expect;
  bit walk_by_set = 0;
  int unsigned line_done[line_addr_t];
  int unsigned set_done[int unsigned];
  int unsigned walks_done = 0;
  int unsigned retries = 0;
  int unsigned handed = 0;
  int unsigned written_back[line_addr_t];
  int unsigned handed_lines[line_addr_t];

  // Snapshot of the cache before the walk
  bit snap_valid[Sets][Ways];
  line_addr_t snap_line[Sets][Ways];
  mesi_e snap_state[Sets][Ways];
  bit snap_device[Sets][Ways];

  // Traffic knobs
  int unsigned op_ready_pct = 60;
  bit force_busy = 0;
  int unsigned miss_pct = 0;
  int unsigned evict_noise_pct = 0;
  int unsigned bank_busy_pct = 0;

  // Sets kept busy by a stream of misses on their two top ways, and the
  // misses the held set turned away
  int unsigned stream_sets[$];
  int unsigned stream_refused = 0;
  localparam int unsigned StreamSlice = 2 * Ways + 2;

  function automatic bit in_walk(line_addr_t addr);
    return addr >= walk_expect.base && addr <= walk_expect.last;
  endfunction

  function automatic bit set_reserved(int unsigned set);
    foreach (misses[i]) begin
      if (set_of(misses[i].addr) == set) return 1;
    end
    return 0;
  endfunction

  // S3 turns away every miss of the held set
  function automatic bit set_held(int unsigned set);
    return walk_hold && (set_of(walk_hold_addr) == set);
  endfunction

  function automatic bit way_missing(int unsigned set, int unsigned way);
    foreach (misses[i]) begin
      if (set_of(misses[i].addr) == set && misses[i].way == way) return 1;
    end
    return 0;
  endfunction

  function automatic bit line_missing(line_addr_t addr);
    foreach (misses[i]) begin
      if (misses[i].addr == addr) return 1;
    end
    return 0;
  endfunction

  function automatic bit needs_action(int unsigned set, int unsigned way, op_kind_e kind);
    if (!tag_valid[set][way]) return 0;
    return (kind == OpWalkFlush) || (tag_state[set][way] == StateM);
  endfunction

  // Apply the walk to one way, the way S3 does. Returns WaitEvict when the
  // eviction buffer has no entry open to the step, WaitBank when the bank
  // cannot take the victim read of a modified line, and WaitNone once done.
  function automatic wait_reason_e act_on_way(int unsigned set, int unsigned way, op_kind_e kind,
                                              bit claimed, int unsigned rank, output bit wb,
                                              output line_addr_t addr);
    longint unsigned release_cycle;
    bit stalled;
    wb = 0;
    addr = tag_line[set][way];
    stalled = maint_stall && (walk_client == 1);
    if (tag_state[set][way] == StateM || !tag_device[set][way]) begin
      if (!entry_open(stalled ? stalled_room() : evict_capacity, claimed, rank)) return WaitEvict;
    end
    if (tag_state[set][way] == StateM && bank_busy_pct != 0 &&
        $urandom_range(0, 99) < bank_busy_pct) begin
      return WaitBank;
    end
    if (tag_state[set][way] == StateM || !tag_device[set][way]) begin
      release_cycle = cycle + ((tag_state[set][way] == StateM) ? longint'($urandom_range(
          10, 150)) : longint'($urandom_range(1, 4)));
      if (stalled) release_cycle = Never;
      add_entry(addr, 1, walk_client, release_cycle);
      wb = 1;
      if (tag_state[set][way] == StateM) written_back[addr]++;
    end
    if (kind == OpWalkClean && tag_device[set][way]) begin
      tag_state[set][way] = StateE;
    end else begin
      tag_valid[set][way] = 0;
      tag_state[set][way] = StateI;
    end
    return WaitNone;
  endfunction

  // Decide one walk step in its S3 cycle
  task automatic decide(input pipe_op_t op, output outcome_e outcome, output wait_reason_e reason,
                        output bit wb, output line_addr_t addr);
    bit claimed;
    int unsigned rank;
    wb = 0;
    addr = '0;
    outcome = OutcomeDone;
    reason = WaitNone;
    claimed = honor_claims && (int'(op.slot) < MaxSteps) && walk_claims[op.slot];
    rank = claimed ? int'(walk_ranks[op.slot]) : 0;
    if (force_busy) begin
      outcome = OutcomeRetry;
      reason  = WaitMshr;
      return;
    end
    if (!walk_range.by_set) begin
      int unsigned set = set_of(op.addr);
      if (line_missing(op.addr)) begin
        outcome = OutcomeRetry;
        reason  = WaitMshr;
        return;
      end
      for (int unsigned way = 0; way < Ways; way++) begin
        if (tag_valid[set][way] && tag_line[set][way] == op.addr &&
            needs_action(set, way, op.kind)) begin
          reason = act_on_way(set, way, op.kind, claimed, rank, wb, addr);
          if (reason != WaitNone) outcome = OutcomeRetry;
          return;
        end
      end
    end else begin
      int unsigned set = int'(op.addr[SetBits-1:0]);
      int unsigned matching = 0;
      int unsigned first = 0;
      if (set_reserved(set)) begin
        outcome = OutcomeRetry;
        reason  = WaitMshr;
        return;
      end
      for (int unsigned way = 0; way < Ways; way++) begin
        if (needs_action(set, way, op.kind) && tag_line[set][way] >= walk_range.base &&
            tag_line[set][way] <= walk_range.last) begin
          if (matching == 0) first = way;
          matching++;
        end
      end
      if (matching != 0) begin
        reason = act_on_way(set, first, op.kind, claimed, rank, wb, addr);
        if (reason != WaitNone || matching > 1) outcome = OutcomeRetry;
      end
    end
  endtask

  // Pipeline, eviction buffer and miss stand-ins, driven at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      walk_op_ready <= 1'b0;
      result_valid <= 1'b0;
      wb_valid <= 1'b0;
      release_valid <= 1'b0;
      steps.delete();
      evicts.delete();
      misses.delete();
    end else begin
      walk_op_ready <= ($urandom_range(0, 99) < op_ready_pct);

      // S3 of the step issued three cycles ago. The result carries the
      // operation as issued, its step slot included.
      result_valid <= 1'b0;
      wb_valid <= 1'b0;
      walk_in_s3 = 0;
      if (steps.size() != 0 && steps[0].s3_cycle == cycle) begin
        pipe_result_t decision;
        bit wb;
        line_addr_t addr;
        outcome_e outcome;
        wait_reason_e reason;
        decide(steps[0].op, outcome, reason, wb, addr);
        if (evict_watch) watch_evict_wait(steps[0].op.addr, outcome, reason, wb, evict_capacity);
        walk_in_s3 = 1;
        decision = '0;
        decision.op = steps[0].op;
        decision.outcome = outcome;
        decision.reason = reason;
        result_valid <= 1'b1;
        result <= decision;
        wb_valid <= wb;
        wb_addr <= addr;
        if (wb) begin
          handed++;
          handed_lines[addr]++;
        end
        if (outcome == OutcomeRetry) begin
          retries++;
        end else if (walk_range.by_set) begin
          set_done[int'(steps[0].op.addr[SetBits-1:0])]++;
        end else begin
          line_done[steps[0].op.addr]++;
        end
        void'(steps.pop_front());
      end

      // Take every open entry for accelerator misses while S3 is free
      if (accel_load && !walk_in_s3) begin
        while (entry_open(evict_capacity, 0)) begin
          add_entry(AccelRegion + line_addr_t'(accel_entries), 0, 0,
                    cycle + longint'($urandom_range(30, 300)));
          accel_entries++;
        end
      end

      // Release one due eviction entry per cycle. A freed entry can be taken
      // from the next cycle on.
      release_valid <= 1'b0;
      foreach (evicts[i]) begin
        if (evicts[i].release_cycle <= cycle) begin
          release_valid <= 1'b1;
          release_addr  <= evicts[i].addr;
          if (evict_watch) note_release();
          evicts.delete(i);
          break;
        end
      end

      // Misses install their lines
      for (int i = misses.size() - 1; i >= 0; i--) begin
        if (misses[i].release_cycle <= cycle) begin
          automatic int unsigned set = set_of(misses[i].addr);
          tag_valid[set][misses[i].way] = 1;
          tag_line[set][misses[i].way] = misses[i].addr;
          tag_state[set][misses[i].way] = misses[i].state;
          tag_device[set][misses[i].way] = 0;
          misses.delete(i);
        end
      end

      // Refill the streams of busy sets, which the hold stops
      foreach (stream_sets[i]) begin
        for (int unsigned way = Ways - 2; way < Ways; way++) begin
          if (!way_missing(stream_sets[i], way)) begin
            if (set_held(stream_sets[i])) begin
              stream_refused++;
            end else begin
              stream_miss(stream_sets[i], way);
            end
          end
        end
      end

      // Other traffic: new misses outside the walk, and eviction entries
      if ($urandom_range(0, 99) < miss_pct) new_miss(0);
      if ($urandom_range(0, 99) < evict_noise_pct && entry_open(evict_capacity, 0)) begin
        line_addr_t addr;
        addr = Region + line_addr_t'($urandom_range(0, RegionLines - 1));
        add_entry(addr, 0, 0, cycle + longint'($urandom_range(30, 300)));
      end
    end
  end

  // Open a miss on an invalid way, inside the walk or outside it
  function automatic void new_miss(bit in_range);
    miss_t miss;
    int unsigned set;
    line_addr_t addr;
    addr = Region + line_addr_t'($urandom_range(0, RegionLines - 1));
    if (walk_active && (in_walk(addr) != in_range)) return;
    if (line_missing(addr)) return;
    set = set_of(addr);
    if (set_held(set)) return;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (tag_valid[set][way] && tag_line[set][way] == addr) return;
    end
    foreach (misses[i]) begin
      if (set_of(misses[i].addr) == set) return;
    end
    for (int unsigned way = 0; way < Ways; way++) begin
      if (!tag_valid[set][way]) begin
        miss.addr = addr;
        miss.way = way;
        miss.state = ($urandom_range(0, 1) != 0) ? StateM : StateE;
        miss.release_cycle = cycle + longint'($urandom_range(20, 400));
        misses.push_back(miss);
        return;
      end
    end
  endfunction

  // Open a stream miss on a top way, which drops the stream line it holds.
  // Stream lines lie above every line that fill_cache places.
  function automatic void stream_miss(int unsigned set, int unsigned way);
    miss_t miss;
    tag_valid[set][way] = 0;
    tag_state[set][way] = StateI;
    miss.addr = Region + line_addr_t'(set) + line_addr_t'(Sets) * line_addr_t'(StreamSlice + way);
    miss.way = way;
    miss.state = StateE;
    miss.release_cycle = cycle + longint'($urandom_range(20, 60));
    misses.push_back(miss);
  endfunction

  // Check the walker at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (walk_op_valid && walk_op_ready) begin
        step_t step;
        check(walk_active, "walk step outside a walk");
        check(walk_op.source == SrcWalk && walk_op.kind == walk_expect.kind, $sformatf(
              "step source %0d kind %0d", walk_op.source, walk_op.kind));
        if (walk_by_set) begin
          check(walk_op.addr < line_addr_t'(Sets), $sformatf("set step %0h", walk_op.addr));
        end else begin
          check(in_walk(walk_op.addr), $sformatf("line step %0h outside the range", walk_op.addr));
        end
        step.op = walk_op;
        step.s3_cycle = cycle + S3Latency;
        steps.push_back(step);
      end
      if (walk_active && walk_op_valid) begin
        check(walk_range.base == walk_expect.base && walk_range.last == walk_expect.last &&
              walk_range.by_set == walk_by_set, "range seen by S3");
      end
    end
  end

  // Every step of the walk is in the pipeline, waits for its retry or is
  // done. It is issued again only after a retry, and a step that waits for a
  // resource no earlier than RetryGap cycles after its result.
  typedef enum int {
    StepInPipe,
    StepRetry,
    StepDone
  } step_phase_e;
  step_phase_e step_phase[line_addr_t];
  longint unsigned step_retry_cycle[line_addr_t];
  wait_reason_e step_retry_reason[line_addr_t];
  longint unsigned step_issue_cycle[line_addr_t];
  int unsigned step_busy_tries[line_addr_t];
  int unsigned step_other_tries[line_addr_t];
  int unsigned step_reissues = 0;

  // Hold of the walker document: raised with the HoldRetries-th WaitMshr
  // result of a step while no set is held, or with a later one once the
  // hold is free, and dropped after that step's done result
  bit hold_expected = 0;
  line_addr_t hold_expected_addr = '0;
  bit hold_agrees;
  bit hold_differed = 0;
  int unsigned held_steps[line_addr_t];
  int unsigned holds_taken = 0;
  int unsigned holds_deferred = 0;
  longint unsigned longest_to_hold = 0;
  int unsigned bounded_holds = 0;
  longint unsigned longest_mixed_to_hold = 0;
  int unsigned longest_mixed_tries = 0;

  // Step slots of the walk, and the claims of the walker document: a claim
  // is set by a WaitEvict result of its slot's step, kept by WaitMshr and
  // WaitBank results, cleared by any other result, and every claim is
  // cleared when the walk is parked
  int unsigned step_slot[line_addr_t];
  walk_claims_t claims_expected = '0;
  bit claims_differed = 0;
  int unsigned claims_made = 0;
  int unsigned claims_kept = 0;
  int unsigned claims_most = 0;

  // Slots of the claims, oldest first. A new claim ranks behind every claim
  // held when it is made, a kept claim keeps its place, and a cleared claim
  // leaves the order, so the younger ones move up. A slot's rank is its
  // place, and zero without a claim.
  int unsigned claim_order[$];
  walk_ranks_t ranks_expected = '0;
  bit ranks_differed = 0;
  int unsigned rank_most = 0;
  int unsigned claims_moved_up = 0;

  function automatic string ranks_text(walk_ranks_t ranks);
    string text = "";
    for (int unsigned i = 0; i < MaxSteps; i++) text = {text, $sformatf(" %0d", ranks[i])};
    return text;
  endfunction

  function automatic void drop_claim(int unsigned slot);
    foreach (claim_order[i]) begin
      if (claim_order[i] == slot) begin
        if (i + 1 < claim_order.size()) claims_moved_up++;
        claim_order.delete(i);
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_expected = 0;
      hold_differed = 0;
      claims_expected = '0;
      claims_differed = 0;
      claim_order.delete();
      ranks_expected = '0;
      ranks_differed = 0;
      step_phase.delete();
      step_slot.delete();
      step_issue_cycle.delete();
      step_busy_tries.delete();
      step_other_tries.delete();
    end else begin
      bit hold_next;
      line_addr_t hold_next_addr;
      line_addr_t addr;
      walk_claims_t claims_next;
      int unsigned slot;
      bit claims_agree;
      bit ranks_agree;
      hold_next = hold_expected;
      hold_next_addr = hold_expected_addr;
      claims_next = claims_expected;

      // Compare the claims in the same way
      claims_agree = (walk_claims == claims_expected);
      if (claims_agree || !claims_differed) begin
        check(claims_agree, $sformatf("walker claims %b, expected %b", walk_claims,
                                      claims_expected));
      end
      claims_differed = !claims_agree;
      if ($countones(walk_claims) > claims_most) claims_most = $countones(walk_claims);

      // Compare the ranks in the same way
      ranks_agree = (walk_ranks == ranks_expected);
      if (ranks_agree || !ranks_differed) begin
        check(ranks_agree, $sformatf("walker ranks by slot%s, expected%s (claims %b)",
                                     ranks_text(walk_ranks), ranks_text(ranks_expected),
                                     claims_expected));
      end
      ranks_differed = !ranks_agree;
      for (int unsigned i = 0; i < MaxSteps; i++) begin
        if (claims_expected[i] && int'(ranks_expected[i]) > rank_most) begin
          rank_most = ranks_expected[i];
        end
      end

      // Compare the hold with the model of the previous edge, and report a
      // difference once until they agree again
      hold_agrees = (walk_hold == hold_expected) &&
          (!hold_expected || walk_hold_addr == hold_expected_addr);
      if (hold_agrees || !hold_differed) begin
        check(hold_agrees, $sformatf("walker hold %0d for step %0h, expected %0d for step %0h",
                                     walk_hold, walk_hold_addr, hold_expected,
                                     hold_expected_addr));
      end
      hold_differed = !hold_agrees;

      // Follow each step from its first issue
      if (walk_op_valid && walk_op_ready) begin
        addr = walk_op.addr;
        if (!step_issue_cycle.exists(addr)) step_issue_cycle[addr] = cycle;

        // A step keeps its slot, and no two steps in flight share one
        check(int'(walk_op.slot) < MaxSteps, $sformatf("step %0h in slot %0d", addr, walk_op.slot));
        if (step_slot.exists(addr)) begin
          check(int'(walk_op.slot) == step_slot[addr], $sformatf(
                "step %0h issued again in slot %0d, it had slot %0d", addr, walk_op.slot,
                step_slot[addr]));
        end else begin
          line_addr_t sharing;
          bit shared;
          sharing = '0;
          shared = 0;
          foreach (step_slot[other]) begin
            if (step_slot[other] == int'(walk_op.slot) && step_phase.exists(other) &&
                step_phase[other] != StepDone) begin
              shared = 1;
              sharing = other;
            end
          end
          check(!shared, $sformatf("step %0h takes slot %0d of step %0h, which is in flight", addr,
                                   walk_op.slot, sharing));
          step_slot[addr] = walk_op.slot;
        end
        if (step_phase.exists(addr)) begin
          check(step_phase[addr] == StepRetry, $sformatf("step %0h issued again while %s", addr,
                                                         (step_phase[addr] == StepDone) ?
                                                         "done" : "in the pipeline"));
          if (step_phase[addr] == StepRetry && step_retry_reason[addr] != WaitNone) begin
            check(cycle - step_retry_cycle[addr] >= RetryGap, $sformatf(
                  "step %0h issued again %0d cycles after its retry", addr,
                  cycle - step_retry_cycle[addr]));
          end
          step_reissues++;
        end
        step_phase[addr] = StepInPipe;
      end

      // Results, and the hold they raise or drop
      if (result_valid && result.op.source == SrcWalk) begin
        addr = result.op.addr;
        check(step_phase.exists(addr) && step_phase[addr] == StepInPipe, $sformatf(
              "result of step %0h, which is not in the pipeline", addr));
        slot = step_slot.exists(addr) ? step_slot[addr] : 0;
        if (result.outcome != OutcomeDone && result.reason == WaitEvict) begin
          if (!claims_next[slot]) begin
            claims_made++;
            claim_order.push_back(slot);
          end
          claims_next[slot] = 1'b1;
        end else if (result.outcome == OutcomeDone ||
                     !(result.reason inside {WaitMshr, WaitBank})) begin
          if (claims_next[slot]) begin
            drop_claim(slot);
            if (evict_watch && !wb_valid) claims_dropped++;
          end
          claims_next[slot] = 1'b0;
        end else if (claims_next[slot]) begin
          claims_kept++;
        end
        if (result.outcome == OutcomeDone) begin
          step_phase[addr] = StepDone;
          if (hold_expected && hold_expected_addr == addr) hold_next = 0;
        end else begin
          step_phase[addr] = StepRetry;
          step_retry_cycle[addr] = cycle;
          step_retry_reason[addr] = result.reason;
          if (result.reason != WaitMshr) begin
            step_other_tries[addr] = step_other_tries.exists(addr) ? step_other_tries[addr] + 1 : 1;
          end else begin
            step_busy_tries[addr] = step_busy_tries.exists(addr) ? step_busy_tries[addr] + 1 : 1;
            if (step_busy_tries[addr] >= HoldRetries && !hold_expected) begin
              hold_next = 1;
              hold_next_addr = addr;
              holds_taken++;
              held_steps[addr] = held_steps.exists(addr) ? held_steps[addr] + 1 : 1;
              // A step that takes the hold with its count, and was turned back
              // for nothing but MSHRs, waited within the bound once the
              // arbiter took it. Retries for other reasons come between the
              // counted ones and are not bounded.
              if (step_busy_tries[addr] == HoldRetries && !step_other_tries.exists(addr)) begin
                if (cycle - step_issue_cycle[addr] > longest_to_hold) begin
                  longest_to_hold = cycle - step_issue_cycle[addr];
                end
                check(cycle - step_issue_cycle[addr] <= HoldBound, $sformatf(
                      "step %0h reached the hold %0d cycles after its first issue", addr,
                      cycle - step_issue_cycle[addr]));
                bounded_holds++;
              end else if (step_busy_tries[addr] == HoldRetries &&
                           cycle - step_issue_cycle[addr] > longest_mixed_to_hold) begin
                longest_mixed_to_hold = cycle - step_issue_cycle[addr];
                longest_mixed_tries = step_other_tries[addr];
              end
            end else if (step_busy_tries[addr] == HoldRetries && hold_expected_addr != addr) begin
              holds_deferred++;
            end
          end
        end
      end
      // A parked walk gives its hold and its claims up
      if (walk_parks()) begin
        hold_next   = 0;
        claims_next = '0;
        claim_order.delete();
      end
      hold_expected = hold_next;
      hold_expected_addr = hold_next_addr;
      claims_expected = claims_next;
      ranks_expected = '0;
      foreach (claim_order[i]) ranks_expected[claim_order[i]] = WalkRankBits'(i);
    end
  end

  // The flip client is granted while a maintenance walk runs only when the
  // walker parks that walk, seen at the ports as a grant while busy
  function automatic bit walk_parks();
    return req_valid[0] && req_ready[0] && walk_busy;
  endfunction

  function automatic void start_walk(int unsigned client, walk_req_t request);
    check(!walk_active, "walk granted while another runs");
    walk_active = 1;
    walk_client = client;
    walk_expect = request;
    walk_by_set = (request.last - request.base) >= line_addr_t'(Sets - 1);
    line_done.delete();
    set_done.delete();
    written_back.delete();
    handed_lines.delete();
    step_phase.delete();
    step_slot.delete();
    step_issue_cycle.delete();
    step_busy_tries.delete();
    step_other_tries.delete();
    held_steps.delete();
    handed = 0;
    retries = 0;
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        snap_valid[set][way] = tag_valid[set][way];
        snap_line[set][way]  = tag_line[set][way];
        snap_state[set][way] = tag_state[set][way];
        snap_device[set][way] = tag_device[set][way];
      end
    end
  endfunction

  // At the end: every step done once, every write-back released, and every
  // line of the range clean or gone
  function automatic void end_walk(int unsigned client);
    int unsigned bad_steps = 0;
    int unsigned bad_lines = 0;
    int unsigned lost = 0;
    int unsigned unfinished = 0;
    int unsigned handed_wrong = 0;
    check(walk_active && client == walk_client, $sformatf("done for client %0d", client));
    check(steps.size() == 0, "walk ended with steps in the pipeline");
    foreach (step_phase[addr]) begin
      if (step_phase[addr] != StepDone) unfinished++;
    end
    check(unfinished == 0, $sformatf("walk ended with %0d steps not done", unfinished));
    foreach (evicts[i]) begin
      check(!evicts[i].walk || evicts[i].client != client, $sformatf(
            "walk ended before the write-back of %0h", evicts[i].addr));
    end
    if (walk_by_set) begin
      for (int unsigned set = 0; set < Sets; set++) begin
        if (!set_done.exists(set) || set_done[set] != 1) bad_steps++;
      end
      check(set_done.size() == Sets, "set steps outside the cache");
    end else begin
      for (line_addr_t addr = walk_expect.base; addr <= walk_expect.last; addr++) begin
        if (!line_done.exists(addr) || line_done[addr] != 1) bad_steps++;
        if (addr == walk_expect.last) break;
      end
      check(longint'(line_done.size()) == longint'(walk_expect.last - walk_expect.base) + 1,
            "line steps outside the range");
    end
    check(bad_steps == 0, $sformatf("%0d steps not done exactly once", bad_steps));
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        // Lines of the range are clean after a clean and gone after a flush
        if (tag_valid[set][way] && in_walk(tag_line[set][way]) &&
            (tag_state[set][way] == StateM || walk_expect.kind == OpWalkFlush)) begin
          bad_lines++;
          if (bad_lines <= 3) begin
            progress($sformatf("line %0h set %0d way %0d state %0d kept", tag_line[set][way], set,
                               way, tag_state[set][way]));
          end
        end
        // Dirty lines of the range that were there are written back once
        if (snap_valid[set][way] && in_walk(snap_line[set][way]) && snap_state[set][way] == StateM
            && (!written_back.exists(snap_line[set][way]) ||
                written_back[snap_line[set][way]] != 1)) begin
          lost++;
        end
        // Lines of the range that needed an eviction entry got exactly one
        if (snap_valid[set][way] && in_walk(snap_line[set][way]) &&
            (snap_state[set][way] == StateM ||
             (walk_expect.kind == OpWalkFlush && !snap_device[set][way])) &&
            (!handed_lines.exists(snap_line[set][way]) ||
             handed_lines[snap_line[set][way]] != 1)) begin
          handed_wrong++;
        end
        // Lines outside the range keep their state
        if (snap_valid[set][way] && !in_walk(snap_line[set][way]) &&
            (!tag_valid[set][way] || tag_line[set][way] != snap_line[set][way] ||
             tag_state[set][way] != snap_state[set][way])) begin
          bad_lines++;
          if (bad_lines <= 3) begin
            progress($sformatf("line %0h set %0d way %0d changed outside the range",
                               snap_line[set][way], set, way));
          end
        end
      end
    end
    check(bad_lines == 0, $sformatf("%0d lines in the wrong state after the walk", bad_lines));
    check(lost == 0, $sformatf("%0d dirty lines not written back exactly once", lost));
    check(handed_wrong == 0, $sformatf("%0d lines of the range not handed over exactly once",
                                       handed_wrong));
    foreach (handed_lines[addr]) begin
      check(handed_lines[addr] == 1, $sformatf("line %0h handed over %0d times", addr,
                                               handed_lines[addr]));
    end
    walk_active = 0;
    walks_done++;
  endfunction

  // Fill the cache with lines of the region in random states. Way w of a set
  // holds the line that lies (w + rotation) mod 2W cache sizes above the region.
  task automatic fill_cache();
    while (misses.size() != 0) tick();
    for (int unsigned set = 0; set < Sets; set++) begin
      int unsigned rotation = $urandom_range(0, 2 * Ways - 1);
      for (int unsigned way = 0; way < Ways; way++) begin
        int unsigned slice = (way + Ways * $urandom_range(0, 1) + rotation) % (2 * Ways);
        tag_valid[set][way] = ($urandom_range(0, 9) < 8);
        tag_line[set][way] = Region + line_addr_t'(set) + line_addr_t'(Sets) * line_addr_t'(slice);
        tag_state[set][way] = tag_valid[set][way] ? mesi_e'($urandom_range(1, 3)) : StateI;
        tag_device[set][way] = ($urandom_range(0, 1) != 0);
      end
    end
  endtask

  // Stimulus
  task automatic tick(int unsigned count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_walk();
    longint unsigned start = cycle;
    while ((walk_active || walk_busy || status.busy || flip_walk_valid || cmd_valid) &&
           cycle - start < WalkTimeout) begin
      tick();
    end
    check(!walk_active && !walk_busy, "walk hangs");

    // Name the steps that a hung walk turned back and never issued again
    if (walk_active) begin
      int unsigned lost = 0;
      foreach (step_phase[addr]) begin
        if (step_phase[addr] == StepRetry && cycle - step_retry_cycle[addr] > WalkTimeout / 2) begin
          lost++;
        end
      end
      check(lost == 0, $sformatf("%0d steps turned back and not issued again", lost));
    end
    check_stats();
  endtask

  // Step figures seen by the bench. A step is timed from the first cycle it is
  // offered, which is one or two cycles after the walker loads it and starts
  // its own count.
  longint unsigned step_offered[line_addr_t];
  longint unsigned bench_longest = 0;
  longint unsigned bench_retries = 0;
  int unsigned bench_steps_done = 0;
  int unsigned stats_checks = 0;
  int unsigned last_busy_retries = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_offered.delete();
      bench_longest = 0;
      bench_retries = 0;
      bench_steps_done = 0;
    end else begin
      // Steps of a parked walk are timed again from their next offer
      if (walk_parks()) step_offered.delete();
      if (walk_op_valid && !step_offered.exists(walk_op.addr)) begin
        step_offered[walk_op.addr] = cycle;
      end
      if (result_valid && result.op.source == SrcWalk) begin
        if (result.outcome == OutcomeDone && step_offered.exists(result.op.addr)) begin
          if (cycle - step_offered[result.op.addr] > bench_longest) begin
            bench_longest = cycle - step_offered[result.op.addr];
          end
          step_offered.delete(result.op.addr);
          bench_steps_done++;
        end else if (result.outcome != OutcomeDone && result.reason == WaitMshr) begin
          bench_retries++;
        end
      end
    end
  end

  // Compare the walker's figures with the bench's, then clear both
  task automatic check_stats();
    longint unsigned retries_expected;
    tick(4);
    retries_expected = (bench_retries > 32'h7fff) ? 32'h7fff : bench_retries;
    if (bench_steps_done == 0) begin
      check(stats.longest_wait == '0, "longest step wait without a step");
    end else if (bench_longest + 1 >= 64'hffff) begin
      check(stats.longest_wait == 16'hffff, $sformatf(
            "longest step wait %0d, bench saw %0d, expected saturation", stats.longest_wait,
            bench_longest));
    end else begin
      check(longint'(stats.longest_wait) > bench_longest &&
                longint'(stats.longest_wait) <= bench_longest + 2, $sformatf(
            "longest step wait %0d, bench saw %0d from the first offer",
            stats.longest_wait, bench_longest));
    end
    check(longint'(stats.busy_retries) == retries_expected, $sformatf(
          "busy-set retries %0d, bench saw %0d", stats.busy_retries, bench_retries));
    stats_checks++;
    last_busy_retries = stats.busy_retries;
    stats_clear = 1'b1;
    tick();
    stats_clear = 1'b0;
    bench_longest = 0;
    bench_retries = 0;
    bench_steps_done = 0;
    tick(2);
    check(stats == '0, "step figures after a clear");
  endtask

  // Walk of the flip client, held until the checker has seen it granted
  int unsigned flip_grants = 0;
  task automatic flip_client_walk(op_kind_e kind, line_addr_t base, line_addr_t last);
    longint unsigned start = cycle;
    int unsigned grants = flip_grants;
    walk_req_t request;
    request.kind = kind;
    request.base = base;
    request.last = last;
    flip_walk = request;
    flip_walk_valid = 1'b1;
    do tick(); while (flip_grants == grants && cycle - start < WalkTimeout);
    check(flip_grants != grants, "flip client walk not granted");
    flip_walk_valid = 1'b0;
  endtask

  // Context of a walk parked for the flip client
  bit parked = 0;
  int unsigned parks = 0;
  int unsigned parked_client;
  walk_req_t parked_expect;
  bit parked_by_set;
  int unsigned parked_line_done[line_addr_t];
  int unsigned parked_set_done[int unsigned];
  int unsigned parked_written_back[line_addr_t];
  int unsigned parked_handed_lines[line_addr_t];
  int unsigned parked_handed;
  int unsigned parked_retries;
  step_phase_e parked_phase[line_addr_t];
  int unsigned parked_slot[line_addr_t];
  longint unsigned parked_retry_cycle[line_addr_t];
  wait_reason_e parked_retry_reason[line_addr_t];
  longint unsigned parked_issue_cycle[line_addr_t];
  int unsigned parked_busy_tries[line_addr_t];
  int unsigned parked_other_tries[line_addr_t];
  int unsigned parked_held_steps[line_addr_t];
  bit parked_snap_valid[Sets][Ways];
  line_addr_t parked_snap_line[Sets][Ways];
  mesi_e parked_snap_state[Sets][Ways];
  bit parked_snap_device[Sets][Ways];

  // Park the running walk. No step of it may be in the pipeline, and every
  // step not done has had a result.
  function automatic void park_walk();
    int unsigned in_pipe = 0;
    check(walk_active && walk_client == 1 && !parked, "flip granted with no walk to park");
    check(steps.size() == 0, "walk parked with steps in the pipeline");
    foreach (step_phase[addr]) begin
      if (step_phase[addr] == StepInPipe) in_pipe++;
    end
    check(in_pipe == 0, $sformatf("walk parked with %0d steps awaiting a result", in_pipe));
    parked = 1;
    parks++;
    parked_client = walk_client;
    parked_expect = walk_expect;
    parked_by_set = walk_by_set;
    parked_line_done = line_done;
    parked_set_done = set_done;
    parked_written_back = written_back;
    parked_handed_lines = handed_lines;
    parked_handed = handed;
    parked_retries = retries;
    parked_phase = step_phase;
    parked_slot = step_slot;
    parked_retry_cycle = step_retry_cycle;
    parked_retry_reason = step_retry_reason;
    parked_issue_cycle = step_issue_cycle;
    parked_busy_tries = step_busy_tries;
    parked_other_tries = step_other_tries;
    parked_held_steps = held_steps;
    parked_snap_valid = snap_valid;
    parked_snap_line = snap_line;
    parked_snap_state = snap_state;
    parked_snap_device = snap_device;
    walk_active = 0;
  endfunction

  // Bring the parked walk back after the flip client's walk. Lines that the
  // flip walk handled lie outside the parked range, and their new state is
  // taken into the parked walk's snapshot.
  function automatic void resume_walk();
    walk_req_t flip_range;
    flip_range = walk_expect;
    walk_active = 1;
    walk_client = parked_client;
    walk_expect = parked_expect;
    walk_by_set = parked_by_set;
    line_done = parked_line_done;
    set_done = parked_set_done;
    written_back = parked_written_back;
    handed_lines = parked_handed_lines;
    handed = parked_handed;
    retries = parked_retries;
    step_phase = parked_phase;
    step_slot = parked_slot;
    step_retry_cycle = parked_retry_cycle;
    step_retry_reason = parked_retry_reason;
    step_issue_cycle = parked_issue_cycle;
    step_busy_tries = parked_busy_tries;
    step_other_tries = parked_other_tries;
    held_steps = parked_held_steps;
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        snap_valid[set][way]  = parked_snap_valid[set][way];
        snap_line[set][way]   = parked_snap_line[set][way];
        snap_state[set][way]  = parked_snap_state[set][way];
        snap_device[set][way] = parked_snap_device[set][way];
        if (snap_valid[set][way] && snap_line[set][way] >= flip_range.base &&
            snap_line[set][way] <= flip_range.last) begin
          check(!in_walk(snap_line[set][way]), "flip range overlaps the parked walk");
          snap_valid[set][way]  = tag_valid[set][way];
          snap_line[set][way]   = tag_line[set][way];
          snap_state[set][way]  = tag_state[set][way];
          snap_device[set][way] = tag_device[set][way];
        end
      end
    end
    parked = 0;
  endfunction

  // Walk ends first, then grants, which may come in the same cycle. A flip
  // walk that ends while another walk is parked resumes that walk.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < 2; c++) begin
        if (done[c]) begin
          end_walk(c);
          if (c == 0 && parked) resume_walk();
        end
      end
      if (req_valid[0] && req_ready[0]) begin
        if (walk_parks()) park_walk();
        start_walk(0, req[0]);
        flip_grants++;
      end else if (req_valid[1] && req_ready[1]) begin
        start_walk(1, req[1]);
      end
      check(!(req_ready[0] && req_ready[1]), "one client granted at a time");
    end
  end

  // Maintenance commands and their expected walk
  int unsigned maint_done_count = 0;
  int unsigned cmd_taken = 0;
  int unsigned maint_expected = 0;
  bit maint_expect_walk = 0;
  walk_req_t maint_expect;
  always @(posedge clk) begin
    if (rst_n) begin
      if (status.done) maint_done_count++;
      if (cmd_valid && cmd_ready) cmd_taken++;
      if (maint_walk_valid && maint_walk_ready) begin
        check(maint_expect_walk, "maintenance walk for a command that needs none");
        check(maint_walk.kind == maint_expect.kind && maint_walk.base == maint_expect.base &&
              maint_walk.last == maint_expect.last, $sformatf(
              "maintenance walk kind %0d %0h to %0h, expected kind %0d %0h to %0h",
              maint_walk.kind, maint_walk.base, maint_walk.last, maint_expect.kind,
              maint_expect.base, maint_expect.last));
        maint_expect_walk = 0;
      end
    end
  end

  task automatic maint_command(maint_op_e op, bit whole, line_addr_t base, line_addr_t lines);
    longint unsigned start = cycle;
    logic [LineAddrWidth:0] end_line;
    int unsigned done_before = maint_done_count;
    int unsigned taken = cmd_taken;
    cmd.op = op;
    cmd.whole = whole;
    cmd.base = base;
    cmd.lines = lines;
    end_line = {1'b0, base} + {1'b0, lines} - 1;
    maint_expect.kind = (op == MaintClean) ? OpWalkClean : OpWalkFlush;
    maint_expect.base = whole ? '0 : base;
    maint_expect.last = (whole || end_line[LineAddrWidth]) ? '1 : end_line[LineAddrWidth-1:0];
    maint_expect_walk = (op != MaintNone) && (whole || lines != '0);
    cmd_valid = 1'b1;
    do tick(); while (cmd_taken == taken && cycle - start < WalkTimeout);
    cmd_valid = 1'b0;
    check(status.busy, "maintenance busy after the command is taken");
    while (maint_done_count == done_before && cycle - start < WalkTimeout) tick();
    check(maint_done_count == done_before + 1, "one done pulse per command");
    check(!status.busy, "maintenance idle after done");
    check(!maint_expect_walk, "maintenance command walked");
  endtask

  // Range shapes of one walk kind through the flip client
  task automatic range_shapes(op_kind_e kind);
    line_addr_t base;
    fill_cache();
    progress("one line");
    flip_client_walk(kind, Region + 5, Region + 5);
    wait_walk();
    progress("short range across a set wrap");
    base = Region + line_addr_t'(Sets - 3);
    flip_client_walk(kind, base, base + 9);
    wait_walk();
    progress("one line short of the set count, by line");
    fill_cache();
    base = Region + 17;
    flip_client_walk(kind, base, base + line_addr_t'(Sets - 2));
    wait_walk();
    progress("exactly the set count, by set");
    fill_cache();
    flip_client_walk(kind, base, base + line_addr_t'(Sets - 1));
    wait_walk();
    progress("unaligned range past the set count, by set");
    fill_cache();
    flip_client_walk(kind, base + 3, base + line_addr_t'(3 * Sets + 5));
    wait_walk();
    progress("range covering every line of the region");
    fill_cache();
    flip_client_walk(kind, Region, Region + line_addr_t'(RegionLines - 1));
    wait_walk();
  endtask

  // Set steps of a flush walk meet sets that a stream of misses keeps
  // reserved until the walker holds them: three sets among the first steps,
  // so that two of them reach the count while another set is held, and the
  // last set. Each of these steps must take the hold exactly once.
  task automatic busy_set_walk();
    int unsigned hot[$];
    int unsigned holds_before = holds_taken;
    int unsigned deferred_before = holds_deferred;
    int unsigned refused_before = stream_refused;
    int unsigned reissues_before = step_reissues;
    int unsigned bounded_before = bounded_holds;
    fill_cache();
    hot = '{1, 2, 3, Sets - 1};
    foreach (hot[i]) begin
      for (int unsigned way = Ways - 2; way < Ways; way++) begin
        tag_valid[hot[i]][way] = 0;
        tag_state[hot[i]][way] = StateI;
      end
    end
    stream_sets = hot;
    longest_to_hold = 0;
    tick(4);
    flip_client_walk(OpWalkFlush, Region, Region + line_addr_t'(2 * Sets - 1));
    wait_walk();
    stream_sets.delete();
    foreach (hot[i]) begin
      check(held_steps.exists(hot[i]) && held_steps[hot[i]] == 1, $sformatf(
            "busy set %0d held %0d times", hot[i],
            held_steps.exists(hot[i]) ? held_steps[hot[i]] : 0));
      check(step_busy_tries.exists(hot[i]) && step_busy_tries[hot[i]] >= HoldRetries, $sformatf(
            "busy set %0d turned back fewer than %0d times", hot[i], HoldRetries));
    end
    check(holds_taken - holds_before == hot.size(), $sformatf(
          "%0d holds for %0d busy sets", holds_taken - holds_before, hot.size()));
    check(holds_deferred - deferred_before >= 1,
          "no busy set reached the count while another was held");
    check(bounded_holds - bounded_before == hot.size() - (holds_deferred - deferred_before),
          $sformatf("%0d holds taken at once within the bound", bounded_holds - bounded_before));
    check(stream_refused > refused_before, "the held set turned away no miss");
    progress($sformatf("  %0d holds, %0d deferred, %0d steps issued again, %0d busy-set retries",
                       holds_taken - holds_before, holds_deferred - deferred_before,
                       step_reissues - reissues_before, last_busy_retries));
    progress($sformatf("  longest wait from a first issue to a hold taken at once %0d, bound %0d",
                       longest_to_hold, HoldBound));
  endtask

  // Line steps of a clean by range whose lines have long misses in flight,
  // each ending well after the one before, so that every step takes the hold
  // once, the second and third after waiting for it
  task automatic busy_line_walk();
    line_addr_t base = Region + 200;
    line_addr_t hot[$];
    int unsigned holds_before = holds_taken;
    int unsigned deferred_before = holds_deferred;
    int unsigned bounded_before = bounded_holds;
    fill_cache();
    for (int unsigned k = 0; k < 3; k++) begin
      miss_t miss;
      line_addr_t addr = base + line_addr_t'(k + 1);
      int unsigned set = set_of(addr);
      for (int unsigned way = 0; way < Ways; way++) begin
        if (tag_line[set][way] == addr) tag_valid[set][way] = 0;
      end
      tag_valid[set][0] = 0;
      tag_state[set][0] = StateI;
      miss.addr = addr;
      miss.way = 0;
      miss.state = (k == 1) ? StateE : StateM;
      miss.release_cycle = cycle + 500 + 600 * k;
      misses.push_back(miss);
      hot.push_back(addr);
    end
    longest_to_hold = 0;
    maint_command(MaintClean, 0, base, line_addr_t'(12));
    wait_walk();
    foreach (hot[i]) begin
      check(held_steps.exists(hot[i]) && held_steps[hot[i]] == 1, $sformatf(
            "line step %0h held %0d times", hot[i],
            held_steps.exists(hot[i]) ? held_steps[hot[i]] : 0));
    end
    check(holds_taken - holds_before == 3, $sformatf("%0d holds for 3 busy lines",
                                                     holds_taken - holds_before));
    check(holds_deferred - deferred_before == 2, $sformatf(
          "%0d busy lines reached the count while another was held",
          holds_deferred - deferred_before));
    check(bounded_holds - bounded_before == 1, $sformatf("%0d holds taken at once within the bound",
                                                         bounded_holds - bounded_before));
    progress($sformatf("  %0d holds, %0d deferred, %0d busy-set retries",
                       holds_taken - holds_before, holds_deferred - deferred_before,
                       last_busy_retries));
    progress($sformatf("  longest wait from a first issue to a hold taken at once %0d, bound %0d",
                       longest_to_hold, HoldBound));
  endtask

  // Let the host answer the maintenance walk's write-backs again
  function automatic void release_stall();
    maint_stall = 0;
    foreach (evicts[i]) begin
      if (evicts[i].release_cycle == Never) begin
        evicts[i].release_cycle = cycle + longint'($urandom_range(10, 150));
      end
    end
  endfunction

  function automatic int unsigned stalled_entries();
    int unsigned count = 0;
    foreach (evicts[i]) begin
      if (evicts[i].release_cycle == Never) count++;
    end
    return count;
  endfunction

  // A flip walk requested while a maintenance walk waits for eviction
  // entries that the host holds. The walker must park the maintenance walk
  // within a few cycles, and the flip walk must end while the host still
  // holds them. The maintenance command then ends once the host answers.
  localparam longint unsigned PreemptBound = 64;
  localparam longint unsigned StalledFlipTimeout = 40_000;
  longint unsigned longest_preempt = 0;

  task automatic preempted_walk(line_addr_t maint_base, line_addr_t maint_lines,
                                line_addr_t flip_base, line_addr_t flip_last);
    longint unsigned start;
    int unsigned parks_before = parks;
    int unsigned done_before = maint_done_count;
    fill_cache();
    maint_stall = 1;
    fork
      maint_command(MaintClean, 0, maint_base, maint_lines);
    join_none

    // Wait until the maintenance walk has filled its share of the buffer
    start = cycle;
    while (stalled_entries() < stalled_room() && cycle - start < WalkTimeout) tick();
    check(stalled_entries() == stalled_room(), "maintenance walk did not fill its entries");
    tick(100);
    check(walk_active && walk_client == 1, "maintenance walk not waiting for entries");

    // Ask for a flip walk
    start = cycle;
    flip_client_walk(OpWalkFlush, flip_base, flip_last);
    check(cycle - start <= PreemptBound, $sformatf(
          "flip walk granted %0d cycles after its request", cycle - start));
    if (cycle - start > longest_preempt) longest_preempt = cycle - start;
    check(parks == parks_before + 1, "maintenance walk not parked for the flip");
    start = cycle;
    while (walk_client == 0 && walk_active && cycle - start < StalledFlipTimeout) tick();
    check(!(walk_client == 0 && walk_active), "flip walk waits for the held entries");
    check(stalled_entries() == stalled_room(), "held entries released during the flip walk");
    progress($sformatf("  flip walk ended after %0d cycles with %0d entries held", cycle - start,
                       stalled_entries()));
    check(walk_active && walk_client == 1, "maintenance walk not resumed after the flip");
    check(status.busy && maint_done_count == done_before, "maintenance command ended while held");

    // Let the host answer, and finish the command
    tick(200);
    release_stall();
    wait fork;
    wait_walk();
  endtask

  // A clean of dirty lines, one line step each, while the accelerator takes
  // every entry the claims leave open. With claims every step must take its
  // entry at its first try after the releases its older claims leave it,
  // and within EvictBound cycles of them. With the stand-in ignoring claims
  // and ranks at least one step must wait longer, which shows that the check
  // can fail.
  localparam int unsigned LoadedLines = (Sets >= 128) ? 96 : 48;

  task automatic loaded_walk(bit claims, output longint unsigned longest,
                             output longint unsigned past_release);
    line_addr_t base = Region + line_addr_t'(Sets / 8);
    int unsigned made_before = claims_made;
    fill_cache();
    for (int unsigned k = 0; k < LoadedLines; k++) begin
      line_addr_t addr = base + line_addr_t'(k);
      int unsigned set = set_of(addr);
      for (int unsigned way = 0; way < Ways; way++) begin
        if (tag_line[set][way] == addr) tag_valid[set][way] = 0;
      end
      tag_valid[set][0] = 1;
      tag_line[set][0] = addr;
      tag_state[set][0] = StateM;
      tag_device[set][0] = 0;
    end

    // Let the accelerator fill the buffer, then clean the lines
    honor_claims = claims;
    evict_watch = 1;
    evict_wait_start.delete();
    evict_wait_need.delete();
    evict_wait_seen.delete();
    evict_wait_due.delete();
    evict_wait_beyond.delete();
    evict_wait_mshr.delete();
    evict_waits = 0;
    evict_mshr_waits = 0;
    evict_late = 0;
    evict_turned = 0;
    evict_early = 0;
    evict_beyond = 0;
    claims_dropped = 0;
    evict_longest = 0;
    evict_past_due = 0;
    claims_most = 0;
    accel_load = 1;
    tick(4);
    check(evicts.size() == evict_capacity, "the accelerator left entries free");
    maint_command(MaintClean, 0, base, line_addr_t'(LoadedLines));
    wait_walk();
    accel_load = 0;
    evict_watch = 0;
    honor_claims = 1;
    check(evict_wait_start.size() == 0, "steps still wait for an eviction entry");
    check(evict_waits >= MaxSteps, $sformatf("only %0d steps waited for an eviction entry",
                                             evict_waits));
    check(claims_dropped == 0, $sformatf("%0d claims ended without an entry", claims_dropped));
    if (claims) begin
      check(claims_made > made_before, "no step claimed an entry");
      if (evict_capacity < MaxSteps) begin
        check(evict_beyond != 0, "no step waited for an entry taken by an older claim");
      end
    end else begin
      check(evict_late != 0, $sformatf("no step waited past %0d cycles without claims",
                                       EvictBound));
    end
    progress($sformatf(
             "  %0d steps waited for an entry, longest %0d cycles, %0d after the releases %s",
             evict_waits, evict_longest, evict_past_due, "they waited for"));
    progress($sformatf(
             "  %0d of them waited for an entry taken by an older claim, %0d left out for MSHRs",
             evict_beyond, evict_mshr_waits));
    progress($sformatf("  %0d past the bound of %0d cycles, %0d turned back after %s, %0d %s",
                       evict_late, EvictBound, evict_turned, "the releases", evict_early,
                       "took an entry before them"));
    progress($sformatf("  %0d claims made, at most %0d at once", claims_made - made_before,
                       claims_most));
    longest = evict_longest;
    past_release = evict_past_due;

    // Let the accelerator's entries leave
    while (evicts.size() != 0) tick();
  endtask

  longint unsigned loaded_longest[2];
  longint unsigned loaded_past[2];

  initial begin
    progress($sformatf("walker and maintenance unit test: %0d sets, %0d ways, %0d evictions", Sets,
                       Ways, Evicts));
    tick(3);
    rst_n <= 1'b1;
    tick(2);
    check(!walk_busy && !status.busy && cmd_ready, "idle after reset");

    progress("flush walks of every range shape");
    range_shapes(OpWalkFlush);
    progress("clean walks of every range shape");
    range_shapes(OpWalkClean);

    // Walks while misses and evictions come and go, with a small eviction buffer
    progress("walks under miss and eviction traffic, eviction buffer nearly full");
    fill_cache();
    evict_capacity = (Evicts > 4) ? 4 : Evicts;
    evict_noise_pct = 20;
    miss_pct = 10;
    bank_busy_pct = 10;
    for (int unsigned i = 0; i < 30; i++) new_miss(1);
    flip_client_walk(OpWalkFlush, Region + 100, Region + 100 + line_addr_t'(Sets / 2));
    wait_walk();
    for (int unsigned i = 0; i < 30; i++) new_miss(1);
    flip_client_walk(OpWalkClean, Region, Region + line_addr_t'(2 * Sets));
    wait_walk();
    evict_capacity = Evicts;
    evict_noise_pct = 0;
    miss_pct = 0;
    bank_busy_pct = 0;
    progress($sformatf("  %0d claims made, %0d kept through MSHR or bank waits", claims_made,
                       claims_kept));
    check(claims_kept != 0, "no claim was kept through an MSHR or bank wait");

    // Maintenance commands of each kind
    progress("clean by range");
    fill_cache();
    maint_command(MaintClean, 0, Region + 40, line_addr_t'(Sets / 4));
    progress("invalidate by range, dirty lines written back");
    maint_command(MaintInvalidate, 0, Region + 7, line_addr_t'(3 * Sets));
    progress("clean and invalidate by range");
    fill_cache();
    maint_command(MaintCleanInvalidate, 0, Region + 1, line_addr_t'(Sets + 1));
    progress("clean of the whole cache");
    fill_cache();
    maint_command(MaintClean, 1, '0, '0);
    progress("invalidate of the whole cache");
    maint_command(MaintInvalidate, 1, Region, line_addr_t'(5));
    progress("clean and invalidate of the whole cache under traffic");
    fill_cache();
    miss_pct = 10;
    evict_noise_pct = 10;
    maint_command(MaintCleanInvalidate, 1, '0, '0);
    miss_pct = 0;
    evict_noise_pct = 0;
    wait_walk();
    progress("range running past the top of the address space");
    maint_command(MaintInvalidate, 0, '1 - line_addr_t'(10), line_addr_t'(100));
    progress("empty range and no operation");
    maint_command(MaintClean, 0, Region, '0);
    maint_command(MaintNone, 1, '0, '0);

    // Both clients at once: the flip engine goes first
    progress("both clients at once");
    fill_cache();
    fork
      maint_command(MaintClean, 0, Region, line_addr_t'(Sets / 8));
      begin
        tick(1);
        flip_client_walk(OpWalkFlush, Region + line_addr_t'(Sets), Region +
                         line_addr_t'(Sets + Sets / 8));
      end
    join
    wait_walk();

    // A flip walk while a maintenance walk waits for the host
    progress("flip walk while a maintenance walk by set waits for eviction entries");
    preempted_walk(Region, line_addr_t'(2 * Sets), Region + line_addr_t'(3 * Sets + 5),
                   Region + line_addr_t'(3 * Sets + 5 + Sets / 4));
    progress("flip walk by set while a maintenance walk by line waits for eviction entries");
    preempted_walk(Region + 40, line_addr_t'(Sets / 2), Region + line_addr_t'(4 * Sets),
                   Region + line_addr_t'(6 * Sets - 1));

    // Busy sets and lines held until their steps are done
    progress("busy sets: set steps held for a stream of misses");
    busy_set_walk();
    progress("busy sets: line steps held for long misses");
    busy_line_walk();

    // A step held far past both counter ranges: first never taken, then
    // turned back for an MSHR on every try
    progress("step figures saturate");
    fill_cache();
    op_ready_pct = 0;
    flip_client_walk(OpWalkClean, Region + 5, Region + 5);
    tick(66_000);
    op_ready_pct = 60;
    force_busy = 1;
    while (bench_retries < 33_000 && cycle < 3_000_000) tick(100);
    force_busy = 0;
    check(bench_retries >= 33_000, "the held step was not turned back often enough");
    wait_walk();

    // Reset in the middle of a walk
    progress("reset during a walk");
    fill_cache();
    flip_client_walk(OpWalkFlush, Region, Region + line_addr_t'(RegionLines - 1));
    tick(200);
    rst_n <= 1'b0;
    tick(2);
    walk_active = 0;
    parked = 0;
    rst_n <= 1'b1;
    tick(2);
    check(!walk_busy && !status.busy, "idle after reset in a walk");
    fill_cache();
    flip_client_walk(OpWalkClean, Region + 9, Region + 9 + line_addr_t'(Sets / 2));
    wait_walk();

    // Eviction entries for a walk under a stream of write-back misses
    progress("clean under accelerator write-backs, with claims");
    loaded_walk(1, loaded_longest[1], loaded_past[1]);
    progress("clean under accelerator write-backs, stand-in ignoring claims");
    loaded_walk(0, loaded_longest[0], loaded_past[0]);

    progress($sformatf("%0d walks done, step figures checked %0d times", walks_done,
                       stats_checks));
    progress($sformatf("%0d walks parked for a flip, longest wait for the grant %0d cycles", parks,
                       longest_preempt));
    progress($sformatf("%0d holds, %0d of them after waiting for another, %0d steps issued again",
                       holds_taken, holds_deferred, step_reissues));
    progress($sformatf("longest wait to a hold taken at once after other retries %0d (%0d retries)",
                       longest_mixed_to_hold, longest_mixed_tries));
    progress($sformatf("%0d claims made, %0d kept through MSHR or bank waits", claims_made,
                       claims_kept));
    progress($sformatf("highest rank %0d, %0d claims moved up by an older one leaving", rank_most,
                       claims_moved_up));
    check(rank_most == MaxSteps - 1, $sformatf("no claim ranked %0d", MaxSteps - 1));
    progress($sformatf("longest eviction wait %0d cycles with claims, %0d without (%0d and %0d %s)",
                       loaded_longest[1], loaded_longest[0], loaded_past[1], loaded_past[0],
                       "after the releases waited for"));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "walker and maintenance unit test failed");
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 4_000_000;
  initial begin
    #(64'd10 * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
