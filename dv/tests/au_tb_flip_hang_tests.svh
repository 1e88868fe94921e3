// Flip tests with the home's read trackers exhausted, included in the harness after the flip tests

`ifndef AU_TB_SELFTEST
  // Fail when no M2S, S2M, D2H request or H2D response message and no cache-path write moves for
  // this long while reads are open. The walks write back every eighth line of the device-bias
  // granules, so a run that makes progress moves far more often.
  localparam longint unsigned ExhaustStallBound = 4000;

  // Every read of the test is answered within a base bound plus one flip for each caching read
  // of a device-bias granule. Each such read asks for its own flip to host bias, and a flip that
  // finds host bias ends at once, so the bound is loose. A walk takes at least two cycles a step,
  // and a step is a line or, when the granule has more lines than the cache has sets, a set.
  localparam longint unsigned ExhaustBaseBound = 8000;
  localparam longint unsigned ExhaustWalkSteps = DmGranuleLines < NumSets ? DmGranuleLines : NumSets;
  localparam longint unsigned ExhaustFlipBound = 3 * ExhaustWalkSteps + 1000;

  // Reads of the test, by line
  int exhaust_snoop[longint unsigned];
  bit exhaust_running[longint unsigned];
  longint unsigned exhaust_event;
  longint unsigned exhaust_memory_writes;
  bit exhaust_on;

  function automatic string exhaust_snoop_name(int snoop);
    case (snoop)
      DmSnpData: return "SnpData";
      DmSnpInv: return "SnpInv";
      DmSnpCur: return "SnpCur";
      default: return "no snoop";
    endcase
  endfunction

  // Note the last cycle in which the block or the host moved
  always @(posedge clk) begin
    if (exhaust_on && dm_count("cache_wr") != exhaust_memory_writes) begin
      exhaust_memory_writes = dm_count("cache_wr");
      exhaust_event = cycle_count;
    end
    if (m2s_req_valid || m2s_rwd_valid || s2m_ndr_valid || s2m_drs_valid) exhaust_event = cycle_count;
    for (int lane = 0; lane < ReqLanes; lane++) if (d2h_req_valid[lane]) exhaust_event = cycle_count;
    for (int lane = 0; lane < RspLanes; lane++) if (h2d_rsp_valid[lane]) exhaust_event = cycle_count;
  end

  // Send one read of a device-bias line, and wait until it has crossed the port
  task automatic exhaust_read(longint unsigned line, int snoop);
    longint unsigned start = cycle_count;
    check(au_dm_cpu_state(longint'(line)) == 0, $sformatf("the CPU caches line %h already", line));
    exhaust_snoop[line] = snoop;
    exhaust_running[line] = 1'b0;
    flip_access_sent[line] = 0;
    au_dm_cpu_read(longint'(line), snoop);
    while (flip_access_sent[line] == 0 && cycle_count - start < 1000) @(posedge clk);
    if (flip_access_sent[line] == 0) dm_abort($sformatf("read of line %h not sent", line));

    // Count late recalls from the first caching read. Every recall slot is then busy with a held
    // GO, and the caching reads of the flipping granule cancel the flip at the port before the
    // host releases those GOs. The stall variant moves the reference to the stall.
    if (flip_cancel_cycle == 0 && snoop != DmSnpCur) flip_cancel_cycle = flip_access_sent[line];
  endtask

  // Send a read of a line of the flipping granule ahead of its recall's GO, which the host then
  // keeps until the read is answered
  task automatic exhaust_read_held(longint unsigned line, int snoop);
    longint unsigned start = cycle_count;
    exhaust_snoop[line] = snoop;
    exhaust_running[line] = 1'b1;
    flip_access_sent[line] = 0;
    while (au_dm_cpu_read_before_go(longint'(line), snoop) == 0) begin
      if (cycle_count - start > 2000) begin
        dm_abort($sformatf("the recall of line %h does not wait for its GO at the host", line));
      end
      @(posedge clk);
    end
  endtask

  function automatic bit exhaust_open(longint unsigned line);
    return !flip_access_done.exists(line);
  endfunction

  function automatic int exhaust_open_count(bit running);
    int count = 0;
    foreach (exhaust_snoop[line]) begin
      if (exhaust_running[line] == running && exhaust_open(line)) count++;
    end
    return count;
  endfunction

  // Name every read and recall still open, then stop
  task automatic exhaust_abort(string what);
    bit [31:0] flip;
    bit [31:0] irq_status;
    int shown = 0;
    note($sformatf("%0d reads of the flipping granule and %0d reads of device-bias granules open",
                   exhaust_open_count(1'b1), exhaust_open_count(1'b0)));
    foreach (exhaust_snoop[line]) begin
      if (exhaust_running[line] && exhaust_open(line)) begin
        note($sformatf("open: MemRd %s of line %h of the flipping granule, %s",
                       exhaust_snoop_name(exhaust_snoop[line]), line,
                       flip_access_sent[line] == 0 ? "not sent" : $sformatf(
                       "sent in cycle %0d", flip_access_sent[line])));
      end
    end
    foreach (exhaust_snoop[line]) begin
      if (!exhaust_running[line] && exhaust_open(line) && shown < 8) begin
        note($sformatf("open: MemRd %s of line %h of granule %0d, sent in cycle %0d",
                       exhaust_snoop_name(exhaust_snoop[line]), line, au_dm_granule(longint'(line)),
                       flip_access_sent[line]));
        shown++;
      end
    end
    foreach (flip_recall_line[cqid]) begin
      note($sformatf("open: recall of line %h (CQID %h) without its GO", flip_recall_line[cqid],
                     cqid));
    end
    note($sformatf("%0d recalls sent, %0d of them later than %0d cycles after the first caching read of the granule in cycle %0d",
                   flip_recalls, flip_recalls_late, FlipCancelSlack, flip_cancel_cycle));
    note($sformatf("host holds %0d of %0d M2S request credits, last message in cycle %0d",
                   u_m2s.req_credits, Cfg.M2sReqCredits, exhaust_event));
    dm_reg_read(dm_reg("AU_FLIP_STATUS_OFFSET"), flip);
    dm_reg_read(dm_reg("AU_IRQ_STATUS_OFFSET"), irq_status);
    note($sformatf("FLIP_STATUS %h, IRQ_STATUS %h", flip, irq_status));
    dm_abort(what);
  endtask

  // Wait for every read, failing on a hang
  task automatic exhaust_wait(longint unsigned bound);
    longint unsigned start = cycle_count;
    while (exhaust_open_count(1'b1) + exhaust_open_count(1'b0) != 0) begin
      @(posedge clk);
      if ((cycle_count - start) % 20000 == 0) begin
        note($sformatf("%0d reads of the flipping granule and %0d of device-bias granules open",
                       exhaust_open_count(1'b1), exhaust_open_count(1'b0)));
      end
      if (cycle_count - exhaust_event > ExhaustStallBound) begin
        exhaust_abort($sformatf("hang: nothing moved for %0d cycles with reads open",
                                ExhaustStallBound));
      end
      if (cycle_count - start > bound) begin
        exhaust_abort($sformatf("reads not answered within %0d cycles", bound));
      end
    end
    note($sformatf("every read answered %0d cycles after the last was sent", cycle_count - start));
  endtask

  // Check that each read of the flipping granule waited at most for the flips to host bias of
  // the caching reads ahead of it. The specification gives no number, so the test takes the
  // answer of the last of those reads, which follows the end of its own flip to host bias, as the
  // end of the flips, and allows a read FlipReadBound cycles after it or after its own send.
  function automatic void exhaust_check_running();
    longint worst = 0;
    longint unsigned worst_line = 0;
    foreach (exhaust_snoop[line]) begin
      automatic longint unsigned ahead = 0;
      automatic longint unsigned from;
      if (!exhaust_running[line]) continue;
      foreach (exhaust_snoop[other]) begin
        if (!exhaust_running[other] && exhaust_snoop[other] != DmSnpCur &&
            flip_access_sent[other] < flip_access_sent[line] && flip_access_done[other] > ahead) begin
          ahead = flip_access_done[other];
        end
      end
      from = ahead > flip_access_sent[line] ? ahead : flip_access_sent[line];
      note($sformatf("MemRd %s of line %h: sent in cycle %0d, reads ahead answered by cycle %0d, answered in cycle %0d",
                     exhaust_snoop_name(exhaust_snoop[line]), line, flip_access_sent[line], ahead,
                     flip_access_done[line]));
      check(flip_access_done[line] <= from + FlipReadBound, $sformatf(
            "MemRd %s of line %h of the flipping granule answered %0d cycles after the reads ahead of it and its send, bound %0d",
            exhaust_snoop_name(exhaust_snoop[line]), line, flip_access_done[line] - from,
            FlipReadBound));
      if (worst_line == 0 || longint'(flip_access_done[line]) - longint'(from) > worst) begin
        worst = longint'(flip_access_done[line]) - longint'(from);
        worst_line = line;
      end
    end
    note($sformatf("reads of the flipping granule answered at most %0d cycles after the reads ahead of them and their send (line %h)",
                   worst, worst_line));
  endfunction

  // An M2S message that waits this long for a home tracker stalls the home's intake, and only
  // then may a read waiting for the engine cancel a flip to device bias of another granule
  localparam longint unsigned ExhaustStallCycles = 256;

  // Fill the read trackers with caching reads of device-bias granules during a flip to device bias
  // of another granule, then send reads of that granule ahead of recall GOs that the host holds.
  // With stall_only the reads of the flipping granule are SnpCur reads, which cancel nothing, so
  // only the stalled intake can cancel the flip.
  task automatic test_flip_tracker_exhaust(int device_count, bit snoop_cur, int held_first,
                                           int held_lines, bit wait_all_recalls,
                                           bit stall_only = 1'b0);
    int running = 2;
    int device[$];
    longint unsigned held_reads[$];
    int held_snoops[$];
    int sent = 0;
    int waiting;
    int reserve = int'(Cfg.HomeTrackers) / 4;
    int share = int'(Cfg.HomeTrackers) - reserve;
    int most = share + (reserve - 1);
    int cap;
    int limit = 0;
    longint unsigned calm = 0;
    longint unsigned start;
    longint unsigned bound;
    int caching = 0;
    bit [31:0] flip;
    bit [31:0] irq_status;
    bit [31:0] report_mask = (32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_DONE_SHIFT")) |
                             (32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_CANCELLED_SHIFT"));
    bit [31:0] busy_mask = (32'h1 << dm_reg("AU_FLIP_STATUS_BUSY_SHIFT")) |
                           (32'h1 << dm_reg("AU_FLIP_STATUS_PENDING_SHIFT"));
    bit cancelled;
    dm_window();
    flip_monitor_start();
    set_backpressure(100, 100);
    flip_phase = "read trackers exhausted";
    exhaust_on = 1'b1;

    // Pick the reads of the flipping granule, ahead of the GOs the host holds
    for (int k = 0; k < 4; k++) begin
      held_reads.push_back(dm_line(running, held_first + 10 + 10 * k));
      if (stall_only) held_snoops.push_back(DmSnpCur);
      else held_snoops.push_back(k % 2 == 0 ? DmSnpData : DmSnpInv);
    end
    if (snoop_cur) begin
      held_reads.push_back(dm_line(running, held_first + 55));
      held_snoops.push_back(DmSnpCur);
    end
    cap = int'(Cfg.HomeTrackers) - 1 + int'(Cfg.M2sReqCredits) - held_reads.size();

    // Send fewer reads with +exhaust_reads, which leaves trackers free, to try the checks that
    // follow the reads on a design that hangs with the full count
    if ($value$plusargs("exhaust_reads=%d", limit) && limit > 0 && limit < cap) cap = limit;
    else limit = 0;

    // Flip the device-bias granules, and cache lines of them dirty and clean
    for (int g = 0; g < device_count; g++) begin
      device.push_back(5 + g);
      dm_flip(device[g], 1'b1);
    end
    note("accelerator writes every eighth line and reads the lines between them");
    foreach (device[g]) begin
      for (int k = 0; k < int'(DmGranuleLines); k += 4) begin
        if (k % 8 == 0) write_line(k / 4 % Ports, k / 4 % 16, dm_line(device[g], k), CacheWriteBack, k % 16 == 0);
        else read_line(k / 4 % Ports, k / 4 % 16, dm_line(device[g], k));
      end
    end
    wait_quiet("device-bias lines");

    // Give the CPU clean and dirty copies in the held range of the flipping granule
    au_dm_cpu_store(longint'(dm_line(running, held_first + 3)), -1);
    au_dm_cpu_store(longint'(dm_line(running, held_first + 33)), -1);
    au_dm_cpu_read(longint'(dm_line(running, held_first + 5)), DmSnpData);
    au_dm_cpu_read(longint'(dm_line(running, held_first + 45)), DmSnpInv);
    dm_wait_host("CPU copies of the flipping granule");

    // Start the flip and let the host hold the GOs of a range of its recalls
    flip_watch(running);
    flip_bound = 64'd1 << 40;
    flip_hold(dm_line(running, held_first), held_lines);
    dm_flip_start(running, 1'b1);
    if (wait_all_recalls) flip_wait_recalls(DmGranuleLines, held_lines);
    else flip_wait_recalls(longint'(held_first + held_lines), held_lines);
    flip_expect_busy();
    note($sformatf("%0d recalls sent, the host holds %0d GOs", flip_recalls,
                   flip_recall_line.size()));

    // Fill the read class and the request buffer, leaving one credit for each later read
    note($sformatf("caching reads of %0d device-bias granules: share %0d, at most %0d trackers and %0d buffered",
                   device_count, share, most, Cfg.M2sReqCredits));
    while (exhaust_open_count(1'b0) < cap) begin
      if (u_m2s.req_credits > held_reads.size()) begin
        int granule = device[sent % device_count];
        int index = 4 * (sent / device_count);
        int snoop = sent % 3 == 2 ? DmSnpInv : DmSnpData;
        if (snoop_cur && sent % 4 == 3) snoop = DmSnpCur;
        exhaust_read(dm_line(granule, index), snoop);
        if (snoop != DmSnpCur) caching++;
        sent++;
        calm = 0;
      end else begin
        @(posedge clk);
        calm++;
        if (calm > 300) break;
      end
    end
    waiting = exhaust_open_count(1'b0) - (int'(Cfg.M2sReqCredits) - int'(u_m2s.req_credits));
    note($sformatf("%0d reads sent, %0d answered, %0d in trackers, host holds %0d M2S credits",
                   sent, sent - exhaust_open_count(1'b0), waiting, u_m2s.req_credits));
    if (limit == 0) begin
      check(u_m2s.req_credits == held_reads.size(), $sformatf(
            "the host holds %0d M2S request credits after %0d reads, expected %0d",
            u_m2s.req_credits, sent, held_reads.size()));
    end
    check(waiting < int'(Cfg.HomeTrackers), $sformatf(
          "%0d reads hold trackers, but a class never holds all %0d", waiting, Cfg.HomeTrackers));

    // The buffer has held reads since the last one was sent at the latest, so the intake has
    // stalled ExhaustStallCycles later, and recalls may go on until then
    if (stall_only) begin
      flip_cancel_cycle = cycle_count + ExhaustStallCycles;
      note($sformatf("the intake stalls by cycle %0d", flip_cancel_cycle));
    end

    // Send the reads of the flipping granule, then let the host answer the other recalls
    note($sformatf("%0d reads of the flipping granule ahead of held GOs", held_reads.size()));
    foreach (held_reads[i]) exhaust_read_held(held_reads[i], held_snoops[i]);
    start = cycle_count;
    while (flip_first_sent() == 0 || exhaust_sent_count() < held_reads.size()) begin
      if (cycle_count - start > 1000) exhaust_abort("reads of the flipping granule not sent");
      @(posedge clk);
    end
    flip_hold(0, 0);
    bound = ExhaustBaseBound + ExhaustFlipBound * longint'(caching);
    note($sformatf("every read must be answered within %0d cycles, %0d for each of %0d caching reads",
                   bound, ExhaustFlipBound, caching));
    exhaust_wait(bound);
    exhaust_check_running();

    // The reads fill the read class and wait, so the intake stalls and the waiting flip request
    // cancels the flip. The caching reads of the flipping granule cancel it at the port too.
    dm_flip_wait(running, cancelled);
    note($sformatf("flip %s, %0d recalls, %0d after the cancel, last GO in cycle %0d, report in cycle %0d",
                   cancelled ? "cancelled" : "done", flip_recalls, flip_recalls_late,
                   flip_go_cycle, flip_report));
    check(cancelled, "the caching reads sent before the last recall GO did not cancel the flip");
    check(flip_recall_line.size() == 0, $sformatf("flip reported with %0d recall GOs open",
                                                  flip_recall_line.size()));
    check(flip_report > flip_go_cycle && flip_report <= flip_go_cycle + FlipCancelReportBound,
          $sformatf("flip reported in cycle %0d, last recall GO in cycle %0d, expected 1 to %0d cycles after it",
                    flip_report, flip_go_cycle, FlipCancelReportBound));
    check(flip_recalls_late == 0, $sformatf(
          "%0d recalls sent more than %0d cycles after the first caching read in cycle %0d",
          flip_recalls_late, FlipCancelSlack, flip_cancel_cycle));
    au_dm_bias_set(running, BiasHost);
    dm_expect_bias(running, 1'b0);

    // The reads flipped every device-bias granule back, and such flips are not reported
    foreach (device[g]) dm_expect_bias(device[g], 1'b0);
    start = cycle_count;
    do begin
      clocks(20);
      dm_reg_read(dm_reg("AU_FLIP_STATUS_OFFSET"), flip);
    end while ((flip & busy_mask) != 0 && cycle_count - start < dm_flip_timeout);
    check((flip & busy_mask) == 0, $sformatf("FLIP_STATUS reads %h after every read was answered", flip));
    dm_reg_read(dm_reg("AU_IRQ_STATUS_OFFSET"), irq_status);
    check((irq_status & report_mask) == 0, $sformatf(
          "IRQ_STATUS reads %h: a flip asked for by a host read was reported", irq_status));
    check(!irq, "the interrupt is raised with no status bit left");
    flip_monitor_on = 1'b0;
    exhaust_on = 1'b0;
  endtask

  // Caching reads of a device-bias granule keep arriving during a flip to device bias of another
  // granule, but fewer than half the read class's trackers are in use, so the home's intake never
  // stalls. The reads wait for the engine without cancelling the flip, which must complete, and
  // are answered once it has ended and their granule is back in host bias.
  task automatic test_flip_trackers_free();
    int running = 3;
    int device = 6;
    int reserve = int'(Cfg.HomeTrackers) / 4;
    int most_open = (int'(Cfg.HomeTrackers) - reserve) / 2;
    int gap = 1536 / most_open;
    int sent = 0;
    int most = 0;
    int least_credits = int'(Cfg.M2sReqCredits);
    longint unsigned last_send = 0;
    longint unsigned start;
    bit cancelled;
    dm_window();
    flip_monitor_start();
    set_backpressure(100, 100);
    flip_phase = "caching reads of another granule with trackers free";
    exhaust_on = 1'b1;
    dm_flip(device, 1'b1);

    // Slow GOs keep the flip running for thousands of cycles
    flip_watch(running);
    void'(au_dm_knob("home_delay", 200));
    dm_flip_start(running, 1'b1);
    flip_wait_recalls(64, 64);
    flip_expect_busy();

    // Spread the reads over the flip, up to half the read class
    note($sformatf("caching reads of granule %0d every %0d cycles, at most %0d open", device, gap,
                   most_open));
    flip_bound = 64'd1 << 40;
    start = cycle_count;
    while (flip_report == 0 && cycle_count - start < dm_flip_timeout) begin
      if (cycle_count - last_send >= gap && exhaust_open_count(1'b0) < most_open) begin
        exhaust_read(dm_line(device, 4 * sent), sent % 2 == 0 ? DmSnpData : DmSnpInv);
        sent++;
        last_send = cycle_count;
      end else begin
        @(posedge clk);
      end
      if (exhaust_open_count(1'b0) > most) most = exhaust_open_count(1'b0);
      if (int'(u_m2s.req_credits) < least_credits) least_credits = int'(u_m2s.req_credits);
    end
    note($sformatf("%0d reads sent during the flip, at most %0d open, host held at least %0d M2S request credits",
                   sent, most, least_credits));
    check(sent >= 8, $sformatf("only %0d reads sent while the flip ran", sent));
    check(least_credits > 0, "the host ran out of M2S request credits");

    // The flip completes, and the reads follow it
    dm_flip_wait(running, cancelled);
    note($sformatf("flip %s, %0d recalls, report in cycle %0d", cancelled ? "cancelled" : "done",
                   flip_recalls, flip_report));
    check(!cancelled, "reads of another granule cancelled the flip while trackers were free");
    check(flip_recalls == DmGranuleLines, $sformatf("%0d recalls, expected %0d", flip_recalls,
                                                    DmGranuleLines));
    void'(au_dm_knob("home_delay", 16));
    exhaust_wait(FlipBackBound);
    foreach (exhaust_snoop[line]) begin
      check(flip_access_done[line] > flip_report && flip_access_done[line] <= flip_report + FlipBackBound,
            $sformatf("read of line %h answered in cycle %0d, report in cycle %0d", line,
                      flip_access_done[line], flip_report));
    end
    dm_expect_bias(running, 1'b1);
    dm_expect_bias(device, 1'b0);
    flip_monitor_on = 1'b0;
    exhaust_on = 1'b0;
  endtask

  function automatic int exhaust_sent_count();
    int count = 0;
    foreach (exhaust_snoop[line]) begin
      if (exhaust_running[line] && flip_access_sent[line] != 0) count++;
    end
    return count;
  endfunction

  function automatic bit flip_hang_test_exists(string name);
    case (name)
      "flip_tracker_exhaust", "flip_tracker_exhaust_snpcur", "flip_tracker_exhaust_granules",
          "flip_tracker_exhaust_stall", "flip_trackers_free":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic flip_hang_run_test(string name);
    case (name)
      "flip_tracker_exhaust": test_flip_tracker_exhaust(1, 1'b0, 0, 64, 1'b0);
      "flip_tracker_exhaust_snpcur": test_flip_tracker_exhaust(1, 1'b1, 960, 64, 1'b1);
      "flip_tracker_exhaust_granules": test_flip_tracker_exhaust(3, 1'b0, 480, 64, 1'b0);
      "flip_tracker_exhaust_stall": test_flip_tracker_exhaust(1, 1'b0, 0, 64, 1'b0, 1'b1);
      "flip_trackers_free": test_flip_trackers_free();
      default: ;
    endcase
  endtask
`else
  function automatic bit flip_hang_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic flip_hang_run_test(string name);
  endtask
`endif
