// Design cover point test sequences

  // More unexpected H2D messages in a burst than the host agent's error queue
  // holds, followed by GOs for a free recall slot, which the flip engine logs
  // while the queue still empties. The controller model sends only what the
  // host model asks for, so the sequence drives the H2D response and data
  // inputs itself while the block is quiet. It spends credits the controller
  // holds and takes back exactly the credits the block returns for them, by
  // holding the credit returns low until the burst is over.
  task automatic test_cover_err_queue_burst();
    localparam int Burst = 4;
    localparam int Recalls = 2;
    localparam int Hold = 48;
    int unsigned cls = reg_const("CLASS_PROTOCOL");
    int unsigned sent = Burst * (RspLanes + 1);
    int unsigned rsp_credits;
    int unsigned data_credits;
    bit [31:0] logged;
    h2d_rsp_t [RspLanes-1:0] stray_rsp;
    h2d_rsp_t [RspLanes-1:0] stray_recall;
    h2d_data_t stray_data;
    longint unsigned requests = count_of("d2h_req");

    // Build GOs and data for an MSHR number past the last, and a GO for a recall slot that is free
    for (int lane = 0; lane < RspLanes; lane++) begin
      stray_rsp[lane] = '0;
      stray_rsp[lane].opcode = H2dGo;
      stray_rsp[lane].state = StateE;
      stray_rsp[lane].cqid = cqid_t'({CqidMshr, CqidIndexWidth'(Cfg.NumMshrs)});
    end
    stray_recall = stray_rsp;
    stray_recall[0].state = StateI;
    stray_recall[0].cqid = cqid_t'({CqidRecall, CqidIndexWidth'(0)});
    stray_data = '0;
    stray_data.cqid = cqid_t'({CqidMshr, CqidIndexWidth'(Cfg.NumMshrs)});

    error_log_start(cls);
    read_line(0, 1, 'h7e_0040);
    wait_quiet("one read before the burst");
    rsp_credits = u_cxl.h2d_rsp_credits;
    data_credits = u_cxl.h2d_data_credits;
    note($sformatf("controller holds %0d response and %0d data credits", rsp_credits,
                   data_credits));
    check(rsp_credits >= RspLanes * Burst + Recalls && data_credits >= Burst,
          "the controller holds too few H2D credits for the burst");

    // Send the burst on every response lane and the data channel at once
    note($sformatf("%0d cycles of unexpected GOs on %0d lanes and data, then %0d recall GOs",
                   Burst, RspLanes, Recalls));
    @(negedge clk);
    force h2d_rsp_credit = '0;
    force h2d_data_credit = 1'b0;
    force h2d_rsp = stray_rsp;
    force h2d_data = stray_data;
    force h2d_rsp_valid = '1;
    force h2d_data_valid = 1'b1;
    repeat (Burst) @(negedge clk);
    force h2d_data_valid = 1'b0;
    force h2d_rsp = stray_recall;
    force h2d_rsp_valid = RspLanes'(1);
    repeat (Recalls) @(negedge clk);
    force h2d_rsp_valid = '0;

    // Take back the returned credits, then hand the channels to the controller again
    repeat (Hold) @(negedge clk);
    release h2d_rsp_valid;
    release h2d_data_valid;
    release h2d_rsp;
    release h2d_data;
    release h2d_rsp_credit;
    release h2d_data_credit;
    clocks(16);
    check(u_cxl.h2d_rsp_credits == rsp_credits && u_cxl.h2d_data_credits == data_credits,
          $sformatf("controller credits after the burst: %0d response, %0d data",
                    u_cxl.h2d_rsp_credits, u_cxl.h2d_data_credits));

    // The flip engine logs every recall GO, and the host agent what its queue took
    apb_read(reg_const("ERR_COUNT_BASE") + 4 * cls, logged);
    note($sformatf("%0d protocol errors logged for %0d unexpected messages and %0d recall GOs",
                   logged, sent, Recalls));
    check(logged >= 4 + Recalls, "fewer protocol errors logged than the error queue holds");
    check(logged < sent + Recalls, "every unexpected message was logged, none dropped");
    expect_irq("protocol errors logged");

    // Use the response and data channels again
    note("read misses after the burst");
    for (int line = 0; line < 48; line++) read_line(0, line % 16, 'h7e_0100 + longint'(line));
    wait_quiet("read misses after the burst");
    expect_delta("d2h_req", requests, 49);
  endtask

  // A replayed operation meets the block of its granule in S1 while the flip
  // ends before its S3 decision. Each trial holds a host-bias line of the
  // granule with a read miss (RdCurr), parks a device-memory-direct read of the
  // line in the replay queue behind it, and starts a software flip to device
  // bias. A caching host read of another line of the granule cancels the
  // flip, and a cancelled flip ends a few cycles after the cancel. The host
  // read starts one cycle later in each trial, so the end of the flip sweeps
  // across the cycles where the miss may free the line and the parked read
  // leave the queue. The CPU holds the line modified, so that the host
  // answers the RdCurr from its cache after a random delay. A read of the
  // line through the home would release the line and wake the parked read
  // before the miss ends. The cover point is met only where the miss's delay
  // exceeds the host read's offset by about 30 cycles, so the delay is kept
  // short and the offsets stop below it.
  task automatic test_cover_granule_wake_in_flight();
    localparam int Granule = 6;
    localparam int Delay = 96;
    localparam int Span = 64;
    localparam int Trials = 600;
    localparam int Lines = int'(DmGranuleLines / 2);
    dm_window();
    max_cycles = cycle_count + longint'(Trials) * 4 * Delay + 200000;
    note($sformatf("%0d trials, host reads from 0 to %0d cycles after the flip start", Trials,
                   Span - 1));
    for (int trial = 0; trial < Trials; trial++) begin
      cover_trial(Granule + trial / Lines, trial % Lines, trial % Span, Delay);
    end
  endtask

  // One trial on line INDEX of the granule's first half, with a host read of
  // the matching line of its second half READ_AT cycles after the flip start
  // and a host delay of up to DELAY cycles for the miss. Each host line is
  // read once, because a read the CPU cache answers never reaches the block.
  task automatic cover_trial(int granule, int index, int read_at, int delay);
    longint unsigned line_addr = dm_line(granule, index);
    longint unsigned host_line = dm_line(granule, int'(DmGranuleLines / 2) + index);
    bit cancelled;

    // Let the CPU own the line, miss it, then park a direct read of it in the replay queue
    au_dm_cpu_store(longint'(line_addr), -1);
    dm_wait_host("CPU store of the trial");
    void'(au_dm_knob("home_delay", delay));
    read_line(0, 1, line_addr);
    clocks(12);
    read_line(0, 2, line_addr, CacheDirect);
    clocks(12);

    // Start the flip and cancel it with a caching host read
    dm_flip_start(granule, 1'b1);
    clocks(read_at);
    au_dm_cpu_read(longint'(host_line), DmSnpData);
    dm_flip_wait(granule, cancelled);
    check(cancelled, $sformatf("granule %0d line %0d: the host read did not cancel the flip",
                               granule, index));
    if (!cancelled) dm_flip(granule, 1'b0);

    // Answer the parked read quickly, since only the delay of the miss decides the trial
    void'(au_dm_knob("home_delay", 16));
    dm_wait_host("host read of the trial");
    wait_quiet($sformatf("trial on line %0d of granule %0d", index, granule));
  endtask

  function automatic bit cover_test_exists(string name);
    case (name)
      "cover_err_queue_burst", "cover_granule_wake_in_flight": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic cover_run_test(string name);
    case (name)
      "cover_err_queue_burst": test_cover_err_queue_burst();
      "cover_granule_wake_in_flight": test_cover_granule_wake_in_flight();
      default: ;
    endcase
  endtask
