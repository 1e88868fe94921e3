// Bias table and flip engine unit test

module tb_au_bias;

  import au_pkg::*;
  import au_cxl_pkg::*;

  // Take the build configuration, with the grid overrides of the runner
  function automatic au_cfg_t bench_cfg();
    au_cfg_t cfg;
    cfg = AuCfgDefault;
`ifdef AU_TB_SETS
    cfg.NumSets = `AU_TB_SETS;
`endif
`ifdef AU_TB_GRANULES
    cfg.BiasGranules = `AU_TB_GRANULES;
`endif
`ifdef AU_TB_RSP_LANES
    cfg.H2dRspLanes = `AU_TB_RSP_LANES;
`endif
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = bench_cfg();
  localparam int unsigned Granules = Cfg.BiasGranules;
  localparam int unsigned RspLanes = Cfg.H2dRspLanes;
  localparam int unsigned RecallSlots = 16;
  localparam int unsigned DrainCycles = 8;
  localparam longint unsigned FlipTimeout = 200000;

  // Window base at 32 GiB, a multiple of the largest granule
  localparam line_addr_t WindowBase = line_addr_t'(64'h8_0000_0000 >> LineOffsetBits);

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
  csr_cfg_t                    cfg = '0;
  logic                        init_done;
  logic                        pipe_read = 1'b0;
  granule_id_t                 pipe_granule = '0;
  logic                        pipe_device;
  logic                        pipe_blocked;
  logic                        query_valid = 1'b0;
  logic                        query_ready;
  granule_id_t                 query_granule = '0;
  logic                        answer_valid;
  logic                        answer_device;
  logic                        lookup_valid = 1'b0;
  granule_id_t                 lookup_granule = '0;
  logic                        lookup_caching = 1'b0;
  logic                        lookup_hold;
  logic                        m2s_cancel = 1'b0;
  logic                        lookup_valid_out;
  logic                        lookup_device;
  logic        [          1:0] lookup_flip;
  logic                        home_flip_valid = 1'b0;
  logic                        home_flip_ready;
  granule_id_t                 home_flip_granule = '0;
  logic                        home_stalled = 1'b0;
  logic                        flip_end_valid;
  granule_id_t                 flip_end_granule;
  logic                        flip_req_valid = 1'b0;
  logic                        flip_req_ready;
  flip_req_t                   flip_req = '0;
  flip_status_t                flip_status;
  logic                        block_valid;
  line_addr_t                  block_base;
  line_addr_t                  block_mask;
  logic                        mshr_in_granule = 1'b0;
  logic                        evict_in_granule = 1'b0;
  logic                        home_in_granule = 1'b0;
  logic                        host_pending = 1'b0;
  logic                        walk_req_valid;
  logic                        walk_req_ready = 1'b0;
  walk_req_t                   walk_req;
  logic                        walk_done = 1'b0;
  logic                        recall_valid;
  logic                        recall_ready = 1'b0;
  d2h_req_t                    recall;
  logic        [ RspLanes-1:0] recall_go_valid = '0;
  h2d_rsp_t    [ RspLanes-1:0] recall_go = '0;
  logic                        err_valid;
  err_event_t                  err;

  au_bias #(
      .Cfg        (Cfg),
      .RecallSlots(RecallSlots),
      .DrainCycles(DrainCycles)
  ) u_bias (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .init_done_o          (init_done),
      .pipe_read_i          (pipe_read),
      .pipe_granule_i       (pipe_granule),
      .pipe_device_o        (pipe_device),
      .pipe_blocked_o       (pipe_blocked),
      .query_valid_i        (query_valid),
      .query_ready_o        (query_ready),
      .query_granule_i      (query_granule),
      .answer_valid_o       (answer_valid),
      .answer_device_o      (answer_device),
      .home_lookup_valid_i  (lookup_valid),
      .home_lookup_granule_i(lookup_granule),
      .home_lookup_caching_i(lookup_caching),
      .home_lookup_hold_o   (lookup_hold),
      .m2s_cancel_i         (m2s_cancel),
      .home_lookup_valid_o  (lookup_valid_out),
      .home_lookup_device_o (lookup_device),
      .home_lookup_flip_o   (lookup_flip),
      .home_flip_valid_i    (home_flip_valid),
      .home_flip_ready_o    (home_flip_ready),
      .home_flip_granule_i  (home_flip_granule),
      .home_stalled_i       (home_stalled),
      .flip_end_valid_o     (flip_end_valid),
      .flip_end_granule_o   (flip_end_granule),
      .granule_wake_o       (),
      .flip_req_valid_i     (flip_req_valid),
      .flip_req_ready_o     (flip_req_ready),
      .flip_req_i           (flip_req),
      .flip_status_o        (flip_status),
      .block_valid_o        (block_valid),
      .block_base_o         (block_base),
      .block_mask_o         (block_mask),
      .mshr_in_granule_i    (mshr_in_granule),
      .evict_in_granule_i   (evict_in_granule),
      .home_in_granule_i    (home_in_granule),
      .home_pending_i       (host_pending),
      .walk_req_valid_o     (walk_req_valid),
      .walk_req_ready_i     (walk_req_ready),
      .walk_req_o           (walk_req),
      .walk_done_i          (walk_done),
      .recall_valid_o       (recall_valid),
      .recall_ready_i       (recall_ready),
      .recall_o             (recall),
      .recall_go_valid_i    (recall_go_valid),
      .recall_go_i          (recall_go),
      .err_valid_o          (err_valid),
      .err_o                (err)
  );

  // Reference model of the table and the running flip
  bit model_device[Granules];
  bit flip_active = 0;
  bit flip_to_device = 0;
  bit flip_software = 0;
  int unsigned flip_granule = 0;
  longint unsigned flip_start = 0;
  longint unsigned flip_run_from = 0;
  bit flip_same = 0;
  int unsigned flips_same = 0;
  int unsigned lookup_cancels = 0;
  int unsigned port_cancels_seen = 0;
  bit port_cancel_at_valid = 0;
  longint unsigned port_cancel_at = 0;
  bit flip_cancel = 0;
  longint unsigned flip_cancel_cycle = 0;
  bit flip_failed = 0;
  int unsigned flip_recalls = 0;
  bit flip_walked = 0;
  bit flip_walk_done = 0;
  int unsigned flips_done = 0;
  int unsigned flips_cancelled = 0;
  int unsigned flips_home = 0;
  int unsigned home_merges = 0;
  int unsigned software_taken = 0;
  int unsigned home_taken = 0;
  int unsigned preempts = 0;
  bit recalled[line_addr_t];

  // A completed flip to device bias writes the bias two cycles after its last
  // GO and then holds the granule, its fence, until the home's stand-in has
  // been low in a cycle from the second after the write on. The flip ends in
  // the cycle after that.
  bit write_at_valid = 0;
  longint unsigned write_at = 0;
  bit flip_written = 0;
  longint unsigned fence_due = 0;
  int unsigned fences = 0;
  int unsigned fence_cycles_max = 0;
  int unsigned fence_blocks_seen = 0;
  bit pending_hold = 0;
  int unsigned pending_pct = 0;

  // Recalls of a cancelled flip that the engine still counts, and its granule
  int unsigned drain_left = 0;
  int unsigned drain_granule = 0;
  int unsigned drain_blocks_seen = 0;
  int unsigned drains = 0;

  // Report of a cancelled software flip, owed until its recalls have drained
  bit report_owed = 0;
  int unsigned report_owed_granule = 0;
  longint unsigned report_due = 0;
  int unsigned reports_deferred = 0;

  // Granule geometry from the model's own configuration
  function automatic longint unsigned granule_lines();
    return longint'(1024) << cfg.granule;
  endfunction

  function automatic longint unsigned granule_start(int unsigned granule);
    return longint'(cfg.dm_base) + longint'(granule) * granule_lines();
  endfunction

  function automatic line_addr_t granule_base(int unsigned granule);
    return line_addr_t'(granule_start(granule));
  endfunction

  function automatic bit in_granule(line_addr_t addr, int unsigned granule);
    return (longint'(addr) >= granule_start(granule)) &&
        (longint'(addr) < granule_start(granule) + granule_lines());
  endfunction

  // A granule that starts at or past 2^52 holds no line of the window
  function automatic bit granule_outside(int unsigned granule);
    return granule_start(granule) >= (64'd1 << LineAddrWidth);
  endfunction

  // Misses and evictions that hold lines, released at their cycle
  typedef struct {
    line_addr_t addr;
    int unsigned kind;
    longint unsigned release_cycle;
  } held_t;
  held_t held[$];

  function automatic bit held_in(int unsigned granule);
    foreach (held[i]) begin
      if (in_granule(held[i].addr, granule)) return 1;
    end
    return 0;
  endfunction

  // Kinds of holder: 0 eviction, 1 miss, 2 host access of the home
  task automatic hold_lines(int unsigned granule, int unsigned count, int unsigned kind,
                            int unsigned min_delay,
                            int unsigned max_delay);
    for (int unsigned i = 0; i < count; i++) begin
      held_t entry;
      entry.addr = granule_base(granule) + line_addr_t'($urandom_range(0, granule_lines() - 1));
      entry.kind = kind;
      entry.release_cycle = cycle + longint'($urandom_range(min_delay, max_delay));
      held.push_back(entry);
    end
  endtask

  // Recalls sent and not yet answered
  typedef struct {
    cqid_t cqid;
    line_addr_t addr;
    longint unsigned due;
    bit error;
  } recall_t;
  recall_t outstanding[$];
  int unsigned go_error_next = 0;
  bit go_bogus_next = 0;
  bit go_keep_last = 0;
  bit go_hold_all = 0;
  longint unsigned go_release_at = 0;
  int unsigned expect_errors = 0;
  int unsigned errors_seen = 0;

  // Host behaviour knobs
  int unsigned recall_ready_pct = 70;
  int unsigned go_delay_max = 60;
  int unsigned walk_ready_pct = 50;
  int unsigned background_pct = 50;
  bit walk_victim = 0;

  // Walker stand-in
  bit walk_running = 0;
  longint unsigned walk_due = 0;

  // Reads waiting for their answers
  typedef struct {
    bit valid;
    int unsigned granule;
    bit caching;
  } read_t;
  read_t pipe_pending;
  read_t home_pending[2];
  read_t query_pending[2];
  bit hold_q = 0;

  // Drive the stand-ins at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      held.delete();
      outstanding.delete();
      recall_ready <= 1'b0;
      walk_req_ready <= 1'b0;
      walk_done <= 1'b0;
      recall_go_valid <= '0;
      mshr_in_granule <= 1'b0;
      evict_in_granule <= 1'b0;
      home_in_granule <= 1'b0;
      host_pending <= 1'b0;
    end else begin
      // Release held lines
      for (int i = held.size() - 1; i >= 0; i--) begin
        if (held[i].release_cycle <= cycle) held.delete(i);
      end
      mshr_in_granule <= 1'b0;
      evict_in_granule <= 1'b0;
      home_in_granule <= 1'b0;
      foreach (held[i]) begin
        if (block_valid && ((held[i].addr & block_mask) == block_base)) begin
          case (held[i].kind)
            1: mshr_in_granule <= 1'b1;
            2: home_in_granule <= 1'b1;
            default: evict_in_granule <= 1'b1;
          endcase
        end
      end

      recall_ready <= ($urandom_range(0, 99) < recall_ready_pct);
      walk_req_ready <= ($urandom_range(0, 99) < walk_ready_pct);
      host_pending <= pending_hold || ($urandom_range(0, 99) < pending_pct);

      // Finish the walk
      walk_done <= 1'b0;
      if (walk_running && walk_due <= cycle) begin
        walk_done <= 1'b1;
        walk_running = 0;
        flip_walk_done = 1;
      end

      // Return due GOs in random order, one per lane
      recall_go_valid <= '0;
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        automatic int due[$];
        automatic bit force_go = go_keep_last && cycle == go_release_at;
        foreach (outstanding[i]) begin
          if (outstanding[i].due <= cycle || force_go) due.push_back(i);
        end
        // Keep the flip's last GO until its release cycle, then send it
        if (go_keep_last && outstanding.size() == 1 && !force_go) due.delete();
        if (go_hold_all) due.delete();
        if (due.size() != 0 && (force_go || $urandom_range(0, 3) != 0)) begin
          automatic int pick;
          automatic h2d_rsp_t rsp;
          pick = due[$urandom_range(0, due.size() - 1)];
          rsp = '0;
          rsp.opcode = outstanding[pick].error ? H2dGoErr : H2dGo;
          rsp.state = StateE;
          rsp.cqid = outstanding[pick].cqid;
          recall_go_valid[lane] <= 1'b1;
          recall_go[lane] <= rsp;
          outstanding.delete(pick);
        end else if (lane == 0 && go_bogus_next) begin
          automatic h2d_rsp_t rsp;
          rsp = '0;
          rsp.opcode = H2dGo;
          rsp.cqid = {CqidRecall, CqidIndexWidth'(RecallSlots + 3)};
          recall_go_valid[lane] <= 1'b1;
          recall_go[lane] <= rsp;
          go_bogus_next = 0;
        end
      end
    end
  end

  // Check what the unit did in the cycle that ends at this edge
  // Recall GOs the engine takes in this cycle
  function automatic int unsigned gos_in_flight();
    int unsigned count = 0;
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      if (recall_go_valid[lane] && recall_go[lane].cqid[CqidWidth-1-:2] == CqidRecall &&
          recall_go[lane].cqid[CqidIndexWidth-1:0] < RecallSlots) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      // Bias write of a completed flip to device bias, seen by answers from
      // the cycle after it, as a flip end is
      if (flip_active && write_at_valid && !flip_written && cycle == write_at + 1) begin
        write_at_valid = 0;
        if (!flip_cancel && !flip_failed) begin
          flip_written = 1;
          model_device[flip_granule] = 1;
        end
      end

      // The fence ends once the home's stand-in is low, from the second cycle
      // after the write
      if (flip_written && !flip_end_valid) begin
        check(flip_status.busy && !flip_req_ready && !home_flip_ready,
              "engine takes a request during the fence");
        if (fence_due == 0 && cycle >= write_at + 2 && !host_pending) fence_due = cycle + 1;
      end

      // Flip end, first, so that answers of this cycle see it. A cancelled or
      // failed flip ends without waiting for its GOs, and its granule stays
      // blocked until the engine has taken the last of them.
      if (flip_end_valid) begin
        check(flip_active, "flip end without a running flip");
        check(flip_end_granule == granule_id_t'(flip_granule), $sformatf(
              "flip end granule %0d, running %0d", flip_end_granule, flip_granule));
        if (flip_cancel || flip_failed) begin
          if (drain_left == 0 && outstanding.size() + gos_in_flight() != 0) begin
            drain_left = outstanding.size() + gos_in_flight();
            drain_granule = flip_granule;
            drains++;
            if (flip_software) begin
              check(!report_owed, "second report owed");
              report_owed = 1;
              report_owed_granule = flip_granule;
            end
          end
        end else begin
          check(outstanding.size() + gos_in_flight() == drain_left, $sformatf(
                "flip ended with %0d recalls unanswered, %0d of them drain",
                outstanding.size() + gos_in_flight(), drain_left));
        end
        check(!held_in(flip_granule) || flip_cancel || flip_failed || flip_same,
              "flip ended while a miss or eviction held a line of the granule");
        if (flip_same) begin
          // A flip to the bias the granule has ends at once, done, without a
          // recall, a walk or a table write
          check(flip_recalls == 0 && !flip_walked, "flip to the bias held sent recalls or a walk");
          check(!flip_cancel && !flip_failed, "flip to the bias held was cancelled");
          check(cycle == flip_start + 5, $sformatf(
                "flip to the bias held ended %0d cycles after it was taken", cycle - flip_start));
          check(flip_software ? flip_status.done : !flip_status.done,
                "flip to the bias held reported done when software asked for it");
          check(!flip_status.cancelled, "flip to the bias held reported cancelled");
          check(model_device[flip_granule] == flip_to_device || granule_outside(flip_granule),
                "bias held changed");
          flips_same++;
        end else if (flip_cancel || flip_failed) begin
          check((flip_software && !(report_owed && report_owed_granule == flip_granule)) ?
                flip_status.cancelled : !flip_status.cancelled,
                "cancel report follows the flip's origin, after the drain");
          check(!flip_status.done, "cancelled flip reported done");
          flips_cancelled++;
        end else begin
          if (flip_to_device) begin
            check(longint'(flip_recalls) == granule_lines(), $sformatf(
                  "flip to device sent %0d recalls for %0d lines", flip_recalls, granule_lines()));
            check(flip_written && fence_due == cycle, $sformatf(
                  "flip to device ended in cycle %0d, bias written in %0d, fence due in %0d",
                  cycle, write_at, fence_due));
            fences++;
            if (cycle - write_at > fence_cycles_max) fence_cycles_max = int'(cycle - write_at);
          end else begin
            check(flip_walked && flip_walk_done, "flip to host ended before its walk");
          end
          check(flip_software ? flip_status.done : !flip_status.done,
                "done report follows the flip's origin");
          check(!flip_status.cancelled, "completed flip reported cancelled");
          model_device[flip_granule] = flip_to_device;
          flips_done++;
        end
        if (flip_status.done || flip_status.cancelled) begin
          check(flip_status.granule == granule_id_t'(flip_granule), "reported granule");
        end
        check(!flip_written || (!flip_cancel && !flip_failed && flip_to_device),
              "fence after a flip that wrote no device bias");
        flip_active = 0;
        flip_written = 0;
        write_at_valid = 0;
        fence_due = 0;
        recalled.delete();
      end else if (report_owed && flip_status.cancelled) begin
        // The report of a cancelled flip follows the GO that ends its drain
        check(drain_left == 0, $sformatf("cancel reported with %0d recalls draining", drain_left));
        check(flip_status.granule == granule_id_t'(report_owed_granule), "deferred report granule");
        check(!flip_status.done, "deferred report also done");
        report_owed = 0;
        reports_deferred++;
      end else begin
        check(!flip_status.done && !flip_status.cancelled, "report without a flip end");
      end

      // Pipeline answer of the read one cycle ago
      if (pipe_pending.valid) begin
        check(pipe_device == model_device[pipe_pending.granule], $sformatf(
              "pipeline copy of granule %0d reads %0b", pipe_pending.granule, pipe_device));
        check(pipe_blocked == ((flip_active && !flip_same && flip_run_from <= cycle &&
                                flip_granule == pipe_pending.granule) ||
                               (drain_left != 0 && drain_granule == pipe_pending.granule)),
              $sformatf("pipeline blocked flag of granule %0d is %0b", pipe_pending.granule,
                        pipe_blocked));
        if (drain_left != 0 && drain_granule == pipe_pending.granule && pipe_blocked &&
            !(flip_active && flip_granule == drain_granule)) begin
          drain_blocks_seen++;
        end
        if (flip_written && flip_granule == pipe_pending.granule && pipe_blocked) begin
          fence_blocks_seen++;
        end
      end
      pipe_pending.valid = pipe_read;
      pipe_pending.granule = pipe_granule;

      // The home leaves the cycle after a hold free for the engine's bias read
      if (hold_q) check(!lookup_valid, "home lookup in the cycle after the hold");
      if (lookup_hold) begin
        check(flip_active && cycle == flip_start + 1, $sformatf(
              "hold outside the first cycle of a flip (taken in %0d)", flip_start));
      end
      hold_q = lookup_hold;

      // Home answer of the lookup two cycles ago
      check(lookup_valid_out == home_pending[1].valid, "home answer in the second cycle");
      if (home_pending[1].valid) begin
        logic [1:0] expected_flip;
        expected_flip = 2'd0;
        if (flip_active && !flip_same && !flip_written && flip_run_from + 1 <= cycle &&
            flip_granule == home_pending[1].granule &&
            (flip_to_device || model_device[flip_granule])) begin
          expected_flip = flip_to_device ? 2'd2 : 2'd1;
        end
        check(lookup_device == model_device[home_pending[1].granule], $sformatf(
              "home copy of granule %0d reads %0b", home_pending[1].granule, lookup_device));
        check(lookup_flip == expected_flip, $sformatf(
              "home flip state of granule %0d is %0d, expected %0d", home_pending[1].granule,
              lookup_flip, expected_flip));
        // A caching lookup that shows a flip to device bias has cancelled it
        // in the cycle before its answer
        if (home_pending[1].caching && expected_flip == 2'd2 && !lookup_device) begin
          lookup_cancels++;
          if (!flip_cancel) begin
            flip_cancel = 1;
            flip_cancel_cycle = cycle - 1;
          end
        end
      end
      home_pending[1] = home_pending[0];
      home_pending[0].valid = lookup_valid;
      home_pending[0].granule = lookup_granule;
      home_pending[0].caching = lookup_caching;

      // Query answer two cycles after it was taken
      check(answer_valid == query_pending[1].valid, "query answer in the second cycle");
      if (query_pending[1].valid) begin
        check(answer_device == model_device[query_pending[1].granule], $sformatf(
              "query of granule %0d reads %0b", query_pending[1].granule, answer_device));
      end
      query_pending[1] = query_pending[0];
      query_pending[0].valid = query_valid && query_ready;
      query_pending[0].granule = query_granule;
      if (query_valid) begin
        check(query_ready == !(lookup_valid || (flip_active &&
                                                cycle == flip_start + 2)),
              "query taken in every cycle without a home lookup or a bias check");
      end

      // An idle engine takes every flip
      if (!flip_active) begin
        check(home_flip_ready, "idle engine refuses a home flip");
        check(flip_req_ready == !home_flip_valid, "idle engine takes software flips behind the home");
      end

      // Flips taken in this cycle
      if (home_flip_valid && home_flip_ready) begin
        home_taken++;
        if (!flip_active) begin
          flip_active = 1;
          flip_to_device = 0;
          flip_software = 0;
          flip_granule = home_flip_granule;
          flip_start = cycle;
          flip_run_from = cycle + 4;
          flip_same = model_device[home_flip_granule] == 0 || granule_outside(home_flip_granule);
          flip_cancel = 0;
          flip_failed = 0;
          flip_recalls = 0;
          flip_walked = 0;
          flip_walk_done = 0;
          flips_home++;
        end else begin
          check(home_flip_granule == granule_id_t'(flip_granule),
                "home flip of another granule taken while a flip runs");
          check(!flip_written, "home flip taken during the fence");
          if (flip_to_device && !flip_cancel) begin
            flip_cancel = 1;
            flip_cancel_cycle = cycle;
          end else begin
            home_merges++;
          end
        end
      end else if (flip_req_valid && flip_req_ready) begin
        check(!flip_active, "software flip taken while a flip runs");
        software_taken++;
        flip_active = 1;
        flip_to_device = flip_req.to_device;
        flip_software = 1;
        flip_granule = flip_req.granule;
        flip_start = cycle;
        flip_run_from = cycle + 4;
        flip_same = (model_device[flip_req.granule] == flip_req.to_device) ||
            granule_outside(flip_req.granule);
        flip_cancel = 0;
        flip_failed = 0;
        flip_recalls = 0;
        flip_walked = 0;
        flip_walk_done = 0;
      end

      // A home request of another granule preempts a flip to device bias over
      // the same cycles as a port cancel, while the home's intake is stalled
      if (home_flip_valid && home_stalled && !home_flip_ready && flip_active && flip_to_device &&
          !flip_same && cycle >= flip_run_from && !(u_bias.u_flip.state_q inside {6, 8}) &&
          !flip_cancel) begin
        check(home_flip_granule != granule_id_t'(flip_granule), "home request of the flip's granule refused");
        flip_cancel = 1;
        flip_cancel_cycle = cycle;
        preempts++;
      end

      // A caching read at the M2S port cancels a flip to device bias from its
      // setup until the cycle before its end
      if (m2s_cancel) begin
        port_cancels_seen++;
        if (flip_active && flip_to_device && !flip_same && cycle >= flip_run_from &&
            !(u_bias.u_flip.state_q inside {6, 8}) && !flip_cancel) begin
          flip_cancel = 1;
          flip_cancel_cycle = cycle;
        end
      end

      // Blocked lines of the running flip
      if (flip_active && flip_same) begin
        check(!block_valid, "granule blocked by a flip to the bias it has");
      end
      if (flip_active && !flip_same && flip_run_from + 1 <= cycle && !flip_end_valid) begin
        check(block_valid, "granule not blocked during its flip");
        check(block_base == granule_base(flip_granule) &&
              block_mask == ~line_addr_t'(granule_lines() - 1), $sformatf(
              "blocked range %0h mask %0h of granule %0d", block_base, block_mask, flip_granule));
      end

      // Recalls
      if (recall_valid && recall_ready) begin
        recall_t entry;
        check(flip_active && flip_to_device, "recall outside a flip to device");
        check(!(flip_cancel && flip_cancel_cycle < cycle), "recall sent after a cancel");
        check(recall.opcode == D2hRdOwnNoData, "recall opcode is RdOwnNoData");
        check(recall.cqid[CqidWidth-1-:2] == CqidRecall, "recall CQID class");
        check(in_granule(recall.addr, flip_granule), $sformatf(
              "recall of line %0h outside granule %0d", recall.addr, flip_granule));
        check(!recalled.exists(recall.addr), $sformatf("line %0h recalled twice", recall.addr));
        check(!held_in(flip_granule), "recall sent while a miss or eviction holds the granule");
        check(drain_left == 0, "recall sent while a cancelled flip's recalls drain");
        foreach (outstanding[i]) begin
          check(outstanding[i].cqid != recall.cqid, $sformatf(
                "CQID %0h reused while outstanding", recall.cqid));
        end
        recalled[recall.addr] = 1;
        flip_recalls++;
        entry.cqid = recall.cqid;
        entry.addr = recall.addr;
        entry.due = cycle + longint'($urandom_range(1, go_delay_max));
        entry.error = 0;
        if (go_error_next != 0) begin
          go_error_next--;
          if (go_error_next == 0) begin
            entry.error = 1;
            flip_failed = 1;
            expect_errors++;
          end
        end
        outstanding.push_back(entry);
      end

      // Walk requests
      if (walk_req_valid && walk_req_ready) begin
        check(flip_active && !flip_to_device, "walk outside a flip to host");
        check(!flip_walked, "second walk in one flip");
        check(walk_req.kind == OpWalkFlush, "flip walks flush");
        check(walk_req.blocked, "flip walk marked as a walk of its blocked granule");
        check(walk_req.base == granule_base(flip_granule) &&
              walk_req.last == granule_base(flip_granule) + line_addr_t'(granule_lines() - 1),
              $sformatf("walk range %0h to %0h", walk_req.base, walk_req.last));
        check(!held_in(flip_granule), "walk started while a miss or eviction holds the granule");
        flip_walked = 1;
        walk_running = 1;
        walk_due = cycle + longint'($urandom_range(5, 120));
        // A victim of the granule chosen by another miss leaves after the walk
        if (walk_victim) begin
          held_t entry;
          entry.addr = granule_base(flip_granule) + 3;
          entry.kind = 0;
          entry.release_cycle = walk_due + 80;
          held.push_back(entry);
          walk_victim = 0;
        end
      end

      // Errors
      if (err_valid) begin
        errors_seen++;
        if (errors_seen <= 5) begin
          progress($sformatf("error class %0d info %0h go %b", err.cls, err.info, recall_go_valid));
        end
        check(err.cls inside {ErrGoError, ErrProtocol}, $sformatf("error class %0d", err.cls));
      end

      // The last GO of a flip to device bias that has sent every recall
      if (gos_in_flight() != 0 && drain_left == 0 && outstanding.size() == 0 && flip_active &&
          flip_to_device && !flip_same && !flip_cancel && !flip_failed &&
          longint'(flip_recalls) == granule_lines()) begin
        write_at_valid = 1;
        write_at = cycle + 2;
      end

      // GOs of the drain taken in this cycle, and the owed report three cycles
      // after the last at most
      if (drain_left != 0) begin
        check(gos_in_flight() <= drain_left, "more drain GOs than recalls");
        drain_left -= gos_in_flight();
        report_due = cycle + 3;
      end else if (report_owed) begin
        check(cycle <= report_due, "cancel report missing after the drain");
      end
    end
  end

  // Stimulus helpers
  task automatic tick(int unsigned count = 1);
    repeat (count) @(negedge clk);
  endtask

  // Background reads on both copies, mostly of granules in play
  int unsigned hot_granules[$];

  function automatic int unsigned pick_granule();
    if (flip_active && $urandom_range(0, 1) == 0) return flip_granule;
    if (hot_granules.size() != 0 && $urandom_range(0, 3) != 0) begin
      return hot_granules[$urandom_range(0, hot_granules.size() - 1)];
    end
    return $urandom_range(0, Granules - 1);
  endfunction

  // Background lookups are caching only at caching_pct, so that most flips to
  // device bias complete. A directed lookup goes ahead of the background, and
  // no lookup is sent in the cycle after the engine's hold.
  bit background = 0;
  int unsigned caching_pct = 0;
  bit direct_lookup = 0;
  int unsigned direct_granule = 0;
  bit direct_caching = 0;
  bit lookup_at_valid = 0;
  longint unsigned lookup_at = 0;
  bit hold_seen = 0;
  int unsigned direct_pipe = 0;
  int unsigned direct_pipe_granule = 0;
  always @(negedge clk) begin
    if (rst_n && init_done && background) begin
      pipe_read <= ($urandom_range(0, 99) < background_pct);
      pipe_granule <= granule_id_t'(pick_granule());
      lookup_valid <= ($urandom_range(0, 99) < background_pct) && !hold_seen;
      lookup_granule <= granule_id_t'(pick_granule());
      lookup_caching <= ($urandom_range(0, 99) < caching_pct);
      query_valid <= ($urandom_range(0, 9) == 0);
      query_granule <= granule_id_t'(pick_granule());
    end else if (!background) begin
      pipe_read <= 1'b0;
      lookup_valid <= 1'b0;
      query_valid <= 1'b0;
    end
    if (rst_n && init_done && direct_pipe != 0) begin
      pipe_read <= 1'b1;
      pipe_granule <= granule_id_t'(direct_pipe_granule);
      direct_pipe--;
    end
    if (rst_n && init_done && !hold_seen &&
        (direct_lookup || (lookup_at_valid && cycle == lookup_at))) begin
      lookup_valid <= 1'b1;
      lookup_granule <= granule_id_t'(direct_granule);
      lookup_caching <= direct_caching;
      direct_lookup = 0;
      lookup_at_valid = 0;
    end
    hold_seen = lookup_hold;
    m2s_cancel <= rst_n && port_cancel_at_valid && cycle == port_cancel_at;
    if (port_cancel_at_valid && cycle == port_cancel_at) port_cancel_at_valid = 0;
  end

  // One home lookup at the next free negative edge
  task automatic home_lookup(int unsigned granule, bit caching);
    direct_granule = granule;
    direct_caching = caching;
    direct_lookup = 1;
    do tick(); while (direct_lookup);
  endtask

  // Run a flip to device bias up to its last GO, which is released four
  // cycles after the return
  task automatic flip_to_last_go(int unsigned granule);
    go_delay_max = 30;
    software_flip(granule, 1);
    while (!(u_bias.u_flip.state_q == 5 && u_bias.u_flip.recall_left_q == 0) && flip_active) begin
      tick();
    end
    go_keep_last = 1;
    while (outstanding.size() > 1) tick();
    go_release_at = cycle + 4;
  endtask

  // Request a software flip in this cycle of an idle engine, which takes it
  // at the cycle's end, with a caching read at the M2S port a given number
  // of cycles later, and wait for its end
  task automatic flip_at_once(int unsigned granule, bit to_device, int unsigned port_delay);
    automatic int unsigned taken = software_taken;
    wait_idle();
    tick();
    flip_req.granule = granule_id_t'(granule);
    flip_req.to_device = to_device;
    flip_req_valid = 1'b1;
    port_cancel_at = cycle + port_delay;
    port_cancel_at_valid = 1;
    tick();
    flip_req_valid = 1'b0;
    check(software_taken == taken + 1 && flip_start == cycle - 1, "request taken at once");
    wait_idle();
  endtask

  task automatic wait_idle();
    longint unsigned start = cycle;
    while ((flip_active || flip_req_valid || home_flip_valid) && cycle - start < FlipTimeout) tick();
    check(!flip_active && !flip_req_valid && !home_flip_valid, "flip engine hangs");
  endtask

  // Hold a request until the checker has seen it taken
  task automatic software_flip(int unsigned granule, bit to_device);
    longint unsigned start = cycle;
    int unsigned taken = software_taken;
    flip_req.granule = granule_id_t'(granule);
    flip_req.to_device = to_device;
    flip_req_valid = 1'b1;
    hot_granules.push_back(granule);
    do tick(); while (software_taken == taken && cycle - start < FlipTimeout);
    check(software_taken != taken, $sformatf("software flip of granule %0d not taken", granule));
    if (software_taken == taken) begin
      progress($sformatf("engine state %0d left %0d busy %h mshr %b evict %b held %0d out %0d",
                         u_bias.u_flip.state_q, u_bias.u_flip.recall_left_q,
                         u_bias.u_flip.slot_busy_q, mshr_in_granule, evict_in_granule, held.size(),
                         outstanding.size()));
    end
    flip_req_valid = 1'b0;
  endtask

  task automatic home_flip(int unsigned granule);
    longint unsigned start = cycle;
    int unsigned taken = home_taken;
    home_flip_granule = granule_id_t'(granule);
    home_flip_valid = 1'b1;
    hot_granules.push_back(granule);
    do tick(); while (home_taken == taken && cycle - start < FlipTimeout);
    check(home_taken != taken, $sformatf("home flip of granule %0d not taken", granule));
    home_flip_valid = 1'b0;
  endtask

  task automatic reset_unit();
    rst_n <= 1'b0;
    tick(3);
    for (int unsigned g = 0; g < Granules; g++) model_device[g] = 0;
    flip_active = 0;
    flip_written = 0;
    write_at_valid = 0;
    fence_due = 0;
    pending_hold = 0;
    walk_running = 0;
    drain_left = 0;
    report_owed = 0;
    go_hold_all = 0;
    recalled.delete();
    pipe_pending.valid = 0;
    home_pending[0].valid = 0;
    home_pending[1].valid = 0;
    query_pending[0].valid = 0;
    query_pending[1].valid = 0;
    rst_n <= 1'b1;
  endtask

  // Sweep every granule on both copies
  task automatic sweep_table();
    background = 0;
    tick(2);
    for (int unsigned g = 0; g < Granules; g++) begin
      pipe_read <= 1'b1;
      pipe_granule <= granule_id_t'(g);
      lookup_valid <= 1'b1;
      lookup_granule <= granule_id_t'((g + 7) % Granules);
      tick();
    end
    pipe_read <= 1'b0;
    lookup_valid <= 1'b0;
    tick(4);
  endtask

  task automatic wait_init();
    longint unsigned start = cycle;
    while (!init_done && cycle - start < 4 * Cfg.NumSets) tick();
    check(init_done, "reset clear ends");
    check(cycle - start <= Cfg.NumSets + 4, $sformatf(
          "reset clear took %0d cycles, the tag sequencer takes %0d", cycle - start, Cfg.NumSets));
  endtask

  initial begin
    cfg.dm_base = WindowBase;
    cfg.dm_size = 20'd1;
    cfg.granule = 3'd0;
    pipe_pending.valid = 0;
    home_pending[0].valid = 0;
    home_pending[1].valid = 0;
    query_pending[0].valid = 0;
    query_pending[1].valid = 0;
    for (int unsigned g = 0; g < Granules; g++) model_device[g] = 0;
    progress($sformatf("bias unit test: %0d granules, %0d sets, %0d response lanes", Granules,
                       Cfg.NumSets, RspLanes));
    tick(3);
    rst_n <= 1'b1;

    // Table reset and read of both copies
    progress("table reset and sweep of both copies");
    wait_init();
    sweep_table();

    // Flip to device while misses and evictions hold lines of the granule. The
    // home's stand-in reports host-bias accesses at random from here on, so
    // that fences last from two cycles to a few more.
    progress("flip to device behind misses and evictions");
    background = 1;
    pending_pct = 30;
    hold_lines(5, 3, 1, 20, 300);
    hold_lines(5, 2, 0, 50, 200);
    software_flip(5, 1);
    wait_idle();
    check(model_device[5] == 1, "granule 5 in device bias");

    // Flip back to host with held lines and a victim leaving after the walk
    progress("flip to host behind misses and evictions, victim after the walk");
    hold_lines(5, 2, 1, 20, 100);
    hold_lines(5, 2, 0, 20, 250);
    hold_lines(5, 1, 2, 20, 150);
    walk_victim = 1;
    software_flip(5, 0);
    wait_idle();
    check(model_device[5] == 0, "granule 5 back in host bias");

    // Cancel by a flip request of the home while recalls are out
    progress("cancel of a flip to device by a home request during its recalls");
    go_delay_max = 200;
    software_flip(9, 1);
    while (flip_recalls < 40 && flip_active) tick();
    home_flip(9);
    wait_idle();
    check(model_device[9] == 0, "cancelled granule stays in host bias");
    go_delay_max = 60;

    // Cancel by a home request while the flip still waits for a miss
    progress("cancel of a flip to device by a home request before its recalls");
    hold_lines(11, 1, 1, 300, 400);
    software_flip(11, 1);
    tick(20);
    home_flip(11);
    wait_idle();
    check(model_device[11] == 0 && flip_recalls == 0, "cancel before any recall");

    // A caching home lookup cancels a flip to device bias by itself, in every
    // phase, with no flip request of the home
    progress("caching lookup cancels a flip to device while it waits for a miss");
    begin
      automatic int unsigned cancels = lookup_cancels;
      hold_lines(13, 1, 1, 400, 500);
      software_flip(13, 1);
      tick(30);
      home_lookup(13, 1'b0);
      home_lookup(13, 1'b1);
      wait_idle();
      check(model_device[13] == 0 && flip_recalls == 0 && lookup_cancels == cancels + 1,
            "lookup cancel before any recall");
    end

    progress("caching lookup cancels a flip to device during its recalls");
    go_delay_max = 200;
    software_flip(14, 1);
    while (flip_recalls < 40 && flip_active) tick();
    home_lookup(14, 1'b1);
    wait_idle();
    check(model_device[14] == 0 && flip_recalls < granule_lines(), "lookup cancel during recalls");

    progress("caching lookup cancels a flip to device with every recall sent");
    go_delay_max = 400;
    recall_ready_pct = 100;
    software_flip(15, 1);
    while (!(u_bias.u_flip.state_q == 5 && u_bias.u_flip.recall_left_q == 0) && flip_active) tick();
    check(outstanding.size() != 0, "GOs outstanding after the last recall");
    home_lookup(15, 1'b1);
    wait_idle();
    check(model_device[15] == 0 && longint'(flip_recalls) == granule_lines(),
          "lookup cancel after the last recall");
    go_delay_max = 60;

    progress("caching lookup that meets a flip of another granule");
    software_flip(16, 1);
    tick(40);
    home_lookup(17, 1'b1);
    wait_idle();
    check(model_device[16] == 1, "flip of another granule completes");

    // The last GO arrives in cycle X and the engine ends in X + 2: a caching
    // lookup that the table sees up to X + 1 cancels the flip, a later one
    // finds device bias
    progress("caching lookups around the last GO of a flip to device");
    for (int d = -3; d <= 3; d++) begin
      automatic int unsigned granule = 60 + (d + 3);
      flip_to_last_go(granule);
      lookup_at = longint'(longint'(go_release_at) + d);
      direct_granule = granule;
      direct_caching = 1;
      lookup_at_valid = 1;
      wait_idle();
      go_keep_last = 0;
      check(!lookup_at_valid, "directed lookup sent");
      check(model_device[granule] == (d >= 1), $sformatf(
            "lookup %0d cycles from the last GO leaves granule %0d in %s bias", d, granule,
            model_device[granule] ? "device" : "host"));
    end
    recall_ready_pct = 70;
    go_delay_max = 60;

    // A caching read at the M2S port cancels the flip up to the cycle after
    // the last GO reaches the engine (X + 1); in the end cycle X + 2 it is
    // too late, and the read's lookup then finds device bias
    progress("caching reads at the M2S port around the last GO of a flip to device");
    recall_ready_pct = 100;
    for (int d = -3; d <= 3; d++) begin
      automatic int unsigned granule = 90 + (d + 3);
      flip_to_last_go(granule);
      port_cancel_at = longint'(longint'(go_release_at) + d);
      port_cancel_at_valid = 1;
      wait_idle();
      go_keep_last = 0;
      check(!port_cancel_at_valid, "port cancel driven");
      check(model_device[granule] == (d >= 2), $sformatf(
            "port read %0d cycles from the last GO leaves granule %0d in %s bias", d, granule,
            model_device[granule] ? "device" : "host"));
    end
    recall_ready_pct = 70;
    go_delay_max = 60;

    progress("caching read at the M2S port while the flip waits for a miss");
    hold_lines(97, 1, 1, 300, 400);
    software_flip(97, 1);
    tick(30);
    port_cancel_at = cycle + 1;
    port_cancel_at_valid = 1;
    wait_idle();
    check(model_device[97] == 0 && flip_recalls == 0, "port cancel before any recall");

    // The check computes the granule's lines, so a read at the port in the
    // setup cycle cancels the flip
    progress("caching read at the M2S port in the setup cycle");
    flip_at_once(98, 1'b1, 4);
    check(model_device[98] == 0, "port read in the setup cycle cancels");
    // One cycle earlier, in the last cycle of the check, it does not
    flip_at_once(99, 1'b1, 3);
    check(model_device[99] == 1, "port read in the check does not cancel");

    // Lookups from the software flip's start, through its bias check, setup
    // and drain: only those that see the flip running cancel it. The request
    // is set in cycle k of an idle engine and taken at its end, the check runs
    // in k + 1 to k + 3 (the home holds its lookups in k + 2), and setup is
    // in k + 4.
    progress("caching lookups through the bias check, setup and drain");
    for (int d = 0; d < 14; d++) begin
      automatic int unsigned granule = 70 + d;
      automatic int unsigned cancels = lookup_cancels;
      automatic int unsigned taken = software_taken;
      if (d == 1) continue;
      wait_idle();
      tick();
      flip_req.granule = granule_id_t'(granule);
      flip_req.to_device = 1'b1;
      flip_req_valid = 1'b1;
      lookup_at = longint'(cycle + 1 + d);
      direct_granule = granule;
      direct_caching = 1;
      lookup_at_valid = 1;
      tick();
      flip_req_valid = 1'b0;
      check(software_taken == taken + 1 && flip_start == cycle - 1, "request taken at once");
      wait_idle();
      check(!lookup_at_valid, "directed lookup sent");
      lookup_at_valid = 0;
      check(model_device[granule] == (d < 2), $sformatf(
            "lookup %0d cycles after the start leaves granule %0d in %s bias", d, granule,
            model_device[granule] ? "device" : "host"));
      check((lookup_cancels != cancels) == (d >= 2), "lookup cancels only a flip it sees running");
    end

    // A flip to the bias the granule has ends at once, reported done, with no
    // recall, walk or table write, and without waiting for held lines
    progress("flips to the bias the granule already has");
    hold_lines(18, 2, 1, 200, 300);
    hold_lines(18, 1, 0, 200, 300);
    software_flip(18, 0);
    wait_idle();
    check(model_device[18] == 0 && held_in(18), "flip to host of a host-bias granule ends at once");
    software_flip(18, 1);
    wait_idle();
    check(model_device[18] == 1, "granule 18 in device bias");
    software_flip(18, 1);
    wait_idle();
    check(model_device[18] == 1, "repeated flip to device bias ends at once");
    // A home flip request for the granule waits behind the check, then runs
    software_flip(18, 1);
    home_flip(18);
    wait_idle();
    check(model_device[18] == 0, "home flip after a flip to the bias held");
    check(flips_same >= 3, $sformatf("%0d flips to the bias held", flips_same));
    // A home flip of a granule that has host bias ends at once too, unreported,
    // without waiting for the misses that hold its lines
    begin
      automatic int unsigned same = flips_same;
      hold_lines(26, 2, 1, 300, 400);
      home_flip(26);
      wait_idle();
      check(flips_same == same + 1 && model_device[26] == 0 && held_in(26),
            "home flip of a host-bias granule ends at once");
    end

    // Host access forcing a flip to host
    progress("host access forces a flip to host");
    software_flip(12, 1);
    wait_idle();
    hold_lines(12, 2, 0, 10, 150);
    hold_lines(12, 1, 2, 10, 200);
    home_flip(12);
    tick(30);
    home_flip(12);
    wait_idle();
    check(model_device[12] == 0 && home_merges != 0, "host access flip ends in host bias");

    // Software flips of several granules in a row, with host flips between
    progress("software flips of several granules in a row");
    for (int unsigned i = 0; i < 12; i++) begin
      automatic int unsigned granule = 40 + 3 * $urandom_range(0, 5);
      progress($sformatf("flip %0d of granule %0d", i, granule));
      if ($urandom_range(0, 2) == 0) hold_lines(granule, 2, $urandom_range(0, 2), 5, 120);
      if (model_device[granule] && $urandom_range(0, 3) == 0) begin
        home_stalled = 1'($urandom_range(0, 1));
        home_flip(granule);
        home_stalled = 1'b0;
      end else begin
        software_flip(granule, !model_device[granule] || ($urandom_range(0, 3) == 0));
      end
    end
    wait_idle();

    // A flip to device bias whose bias write meets host-bias accesses in the
    // home keeps the granule blocked until the stand-in falls. Lookups find
    // device bias meanwhile, pipeline reads are answered blocked, and a home
    // request of the granule and a software request wait for the fence.
    progress("fence of a flip to device held by host-bias accesses");
    begin
      automatic int unsigned blocks = fence_blocks_seen;
      automatic int unsigned taken = home_taken;
      automatic int unsigned software;
      pending_hold = 1;
      software_flip(33, 1);
      software = software_taken;
      while (!flip_written && flip_active) tick();
      check(flip_written, "flip of granule 33 wrote device bias");
      tick(20);
      home_flip_granule = granule_id_t'(33);
      home_flip_valid = 1'b1;
      flip_req.granule = granule_id_t'(34);
      flip_req.to_device = 1'b1;
      flip_req_valid = 1'b1;
      direct_pipe_granule = 33;
      direct_pipe = 5;
      tick(150);
      check(flip_active && flip_written && flip_granule == 33 && home_taken == taken &&
            software_taken == software, "fence holds while host-bias accesses are pending");
      check(fence_blocks_seen >= blocks + 5, $sformatf(
            "granule 33 answered blocked %0d times in its fence", fence_blocks_seen - blocks));
      pending_hold = 0;
      while (home_taken == taken) tick();
      home_flip_valid = 1'b0;
      check(fences != 0 && !flip_written, "fence ended once the accesses were taken");
      while (software_taken == software) tick();
      flip_req_valid = 1'b0;
      wait_idle();
      check(model_device[33] == 0, "host access flips granule 33 back after the fence");
      check(model_device[34] == 1, "software flip of granule 34 waits for the fence");
    end

    // A home request of another granule waits while the home's intake moves,
    // and preempts a flip to device bias whose GOs the host holds once the
    // intake stalls. The engine is free at once, the other granule flips, and
    // the preempted granule stays blocked until its last GO.
    progress("home request preempts a flip to device with its GOs held");
    begin
      automatic int unsigned cancelled;
      automatic int unsigned blocks;
      automatic int unsigned preempted = preempts;
      software_flip(25, 1);
      wait_idle();
      check(model_device[25] == 1, "granule 25 in device bias");
      go_hold_all = 1;
      go_delay_max = 20;
      software_flip(24, 1);
      while (flip_recalls < RecallSlots && flip_active) tick();
      tick(20);
      cancelled = flips_cancelled;
      home_flip_granule = granule_id_t'(25);
      home_flip_valid = 1'b1;
      hot_granules.push_back(25);
      tick(300);
      check(flip_active && flip_granule == 24 && !u_bias.u_flip.cancel_q &&
            flips_cancelled == cancelled && preempts == preempted,
            "flip of granule 24 not preempted while the intake moves");
      home_stalled = 1'b1;
      home_flip(25);
      home_stalled = 1'b0;
      check(flips_cancelled == cancelled + 1 && preempts == preempted + 1, "flip of granule 24 preempted");
      check(report_owed && report_owed_granule == 24, "cancel report waits for the drain");
      check(model_device[24] == 0, "preempted granule stays in host bias");
      check(drain_granule == 24 && drain_left == outstanding.size() && drain_left == RecallSlots,
            $sformatf("%0d recalls drain, %0d outstanding", drain_left, outstanding.size()));
      wait_idle();
      check(model_device[25] == 0, "other granule flips to host while the recalls drain");
      blocks = drain_blocks_seen;
      direct_pipe_granule = 24;
      direct_pipe = 5;
      tick(8);
      check(drain_left != 0 && drain_blocks_seen > blocks, $sformatf(
            "draining granule answered blocked %0d times", drain_blocks_seen - blocks));
      // A software flip of the draining granule waits for the drain
      software_flip(24, 1);
      tick(200);
      check(flip_active && flip_recalls == 0 && drain_left != 0, "flip waits for the drain");
      go_hold_all = 0;
      wait_idle();
      check(drain_left == 0 && model_device[24] == 1 && longint'(flip_recalls) == granule_lines(),
            "flip of the drained granule completes");
      check(!report_owed && reports_deferred != 0, "cancel reported after the drain");
      go_delay_max = 60;
    end

    // A recall answered with GO-Err fails the flip
    progress("GO-Err on a recall");
    go_error_next = 17;
    software_flip(20, 1);
    wait_idle();
    check(model_device[20] == 0, "failed flip stays in host bias");

    // A GO for no recall is dropped and logged
    progress("GO for no recall");
    go_bogus_next = 1;
    expect_errors++;
    tick(10);

    // Largest granule
    progress("flip to device and back of a 2 MiB granule");
    cfg.granule = 3'd5;
    recall_ready_pct = 100;
    software_flip(1, 1);
    wait_idle();
    software_flip(1, 0);
    wait_idle();
    cfg.granule = 3'd0;
    recall_ready_pct = 70;

    // A window 4 MiB below 2^52: granules from 2^52 on end at once, and the
    // last one below it recalls and walks up to the last line
    progress("flips of granules at and past 2^52");
    cfg.dm_base = line_addr_t'((64'd1 << LineAddrWidth) - 64'd65536);
    cfg.dm_size = 20'd4;
    background = 1;
    begin
      automatic int unsigned same = flips_same;
      automatic int unsigned done = flips_done;
      // Ask for the other bias each time, so that only the window ends them
      software_flip(80, !model_device[80]);
      wait_idle();
      software_flip(64, !model_device[64]);
      wait_idle();
      software_flip(127, !model_device[127]);
      wait_idle();
      check(flips_same == same + 3 && flips_done == done, "flips past 2^52 end at once");
      software_flip(63, !model_device[63]);
      wait_idle();
      software_flip(63, !model_device[63]);
      wait_idle();
      check(flips_done == done + 2, "flips of the last granule below 2^52");
      cfg.granule = 3'd5;
      recall_ready_pct = 100;
      software_flip(2, !model_device[2]);
      wait_idle();
      software_flip(1, !model_device[1]);
      wait_idle();
      software_flip(1, !model_device[1]);
      wait_idle();
      check(flips_same == same + 4 && flips_done == done + 4,
            "2 MiB granule at 2^52 ends at once, the one below it flips");
      cfg.granule = 3'd0;
      recall_ready_pct = 70;
    end
    background = 0;
    cfg.dm_base = WindowBase;
    cfg.dm_size = 20'd1;
    tick(10);

    // Reset in the middle of a flip, then sweep both copies again
    progress("reset during a flip to device");
    software_flip(30, 1);
    software_flip(31, 1);
    while (flip_recalls < 100) tick();
    background = 0;
    reset_unit();
    wait_init();
    sweep_table();

    background = 1;
    software_flip(30, 1);
    wait_idle();
    background = 0;
    tick(10);

    check(errors_seen == expect_errors, $sformatf("%0d errors logged, %0d expected", errors_seen,
                                                  expect_errors));
    progress($sformatf("%0d flips done, %0d cancelled, %0d from the host, %0d merged", flips_done,
                       flips_cancelled, flips_home, home_merges));
    progress($sformatf("%0d flips to the bias held, %0d lookup cancels, %0d port cancels",
                       flips_same, lookup_cancels, port_cancels_seen));
    progress($sformatf("%0d preempts, %0d drains, %0d answers blocked by a drain, %0d reports after a drain",
                       preempts, drains, drain_blocks_seen, reports_deferred));
    progress($sformatf("%0d fences, the longest %0d cycles from the bias write to the end",
                       fences, fence_cycles_max));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "bias unit test failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(64'd10 * 64'd3000000);
    $display("FAIL watchdog: the test did not end");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "bias unit test hung");
  end

endmodule
