// Flips to host bias while the host side is stalled, included in the harness after the flip tests

`ifndef AU_TB_SELFTEST
  // A host read of a device-bias granule is answered once its flip to host bias has walked the
  // granule, and the specification gives no number for that. A walk issues a step every second
  // cycle and one more for each valid line, so these tests allow 20 cycles a step, ten times
  // that, and 2,000 cycles for the write-backs and for a maintenance step that holds the walker.
  localparam longint unsigned WalkStepCycles = 20;
  localparam longint unsigned WalkReadSlack = 2000;

  // Credits the host grants on the D2H request channel before it stops taking requests
  localparam int unsigned WalkRequestCredits = 8;

  // Host read under test and the D2H requests sent while it is open
  bit walk_probe_on;
  longint unsigned walk_probe_line;
  int walk_probe_tag;
  longint unsigned walk_read_sent;
  longint unsigned walk_read_done;
  longint unsigned walk_probe_first;
  longint unsigned walk_probe_last;
  longint unsigned walk_requests;
  longint unsigned walk_granule_requests;
  longint unsigned walk_writes_at_answer;

  always @(posedge clk) begin
    if (rst_n && walk_probe_on) begin
      if (m2s_req_valid && longint'(m2s_req.addr) == walk_probe_line && walk_read_sent == 0) begin
        walk_read_sent = cycle_count;
        walk_probe_tag = int'(m2s_req.tag);
      end
      if (s2m_drs_valid && walk_read_sent != 0 && walk_read_done == 0 &&
            int'(s2m_drs.tag) == walk_probe_tag) begin
        walk_read_done = cycle_count;
        walk_writes_at_answer = dm_count("cache_wr");
      end
      if (walk_read_sent != 0 && walk_read_done == 0) begin
        for (int lane = 0; lane < ReqLanes; lane++) begin
          if (d2h_req_valid[lane]) begin
            automatic longint unsigned line = longint'(d2h_req[lane].addr);
            walk_requests++;
            if (line >= walk_probe_first && line <= walk_probe_last) walk_granule_requests++;
          end
        end
      end
    end
  end

  // Steps of a flip's walk of a granule: sets when it has at least as many lines as sets
  function automatic longint unsigned walk_steps(longint unsigned granule_lines);
    return granule_lines >= NumSets ? NumSets : granule_lines;
  endfunction

  function automatic longint unsigned walk_read_bound(longint unsigned granule_lines);
    return WalkStepCycles * walk_steps(granule_lines) + WalkReadSlack;
  endfunction

  // Program the test window with a granule of 1,024 << shift lines
  task automatic walk_window(int shift);
    longint unsigned base = DmBase << 6;
    dm_reg_write(dm_reg("AU_BIAS_GRANULE_OFFSET"), 32'(shift));
    dm_reg_write(dm_reg("AU_DM_INTERLEAVE_OFFSET"), 32'(DmInterleaveShift - 8));
    dm_reg_write(dm_reg("AU_DM_BASE_LO_OFFSET"), 32'(base) & 32'hffe0_0000);
    dm_reg_write(dm_reg("AU_DM_BASE_HI_OFFSET"), 32'(base >> 32));
    dm_reg_write(dm_reg("AU_DM_SIZE_OFFSET"), 32'((DmLines << 6) >> 21));
    au_dm_config(DmBase, DmLines, DmInterleaveShift, 16 + shift);
    note($sformatf(
         "device-memory window at line %h, %0d granules of %0d lines",
         DmBase,
         DmLines >> (10 + shift),
         64'd1024 << shift
         ));
  endtask

  // Send a caching read of one line and wait until it crosses the M2S port
  task automatic walk_send_read(longint unsigned line, longint unsigned first,
                                longint unsigned granule_lines);
    longint unsigned start = cycle_count;
    walk_probe_line = line;
    walk_probe_first = first;
    walk_probe_last = first + granule_lines - 1;
    walk_read_sent = 0;
    walk_read_done = 0;
    walk_requests = 0;
    walk_granule_requests = 0;
    walk_probe_on = 1'b1;
    au_dm_cpu_read(longint'(line), DmSnpData);
    while (walk_read_sent == 0 && cycle_count - start < 1000) @(posedge clk);
    if (walk_read_sent == 0) dm_abort($sformatf("MemRd of line %h not sent", line));
    note($sformatf("MemRd SnpData of line %h crossed the M2S port", line));
  endtask

  // Wait for the read's DRS up to a bound, and check that it came with no host message and
  // after the granule's dirty lines were written to memory
  task automatic walk_expect_answer(longint unsigned bound, longint unsigned writes_before,
                                    int dirty_lines);
    while (walk_read_done == 0 && cycle_count - walk_read_sent <= bound) @(posedge clk);
    if (walk_read_done == 0) begin
      check(1'b0, $sformatf("no S2M DRS for MemRd of line %h within %0d cycles of the read",
                            walk_probe_line, bound));
      return;
    end
    note($sformatf(
         "DRS %0d cycles after the read, bound %0d, %0d D2H requests meanwhile",
         walk_read_done - walk_read_sent,
         bound,
         walk_requests
         ));
    check(walk_granule_requests == 0, $sformatf(
          "%0d D2H requests to lines of the flipped granule while its read was open",
          walk_granule_requests
          ));
    check(walk_writes_at_answer - writes_before >= longint'(dirty_lines), $sformatf(
          "%0d cache-path writes before the DRS, expected the %0d dirty lines of the granule",
          walk_writes_at_answer - writes_before,
          dirty_lines
          ));
  endtask

  // Wait for a DRS that came late, so that the rest of the test can run
  task automatic walk_late_answer(string after);
    longint unsigned start = cycle_count;
    while (walk_read_done == 0 && cycle_count - start < watchdog_cycles) @(posedge clk);
    if (walk_read_done == 0) dm_abort($sformatf("no DRS for line %h %s", walk_probe_line, after));
    if (walk_read_done > start) note($sformatf("DRS %0d cycles %s", walk_read_done - start, after));
  endtask

  // The flip to host bias ended, unreported, and left no flip running
  task automatic walk_expect_flip_end(int granule);
    bit [31:0] flip;
    bit [31:0] irq_status;
    bit [31:0] busy_mask = (32'h1 << dm_reg("AU_FLIP_STATUS_BUSY_SHIFT")) |
                           (32'h1 << dm_reg("AU_FLIP_STATUS_PENDING_SHIFT"));
    bit [31:0] report_mask = (32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_DONE_SHIFT")) |
                             (32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_CANCELLED_SHIFT"));
    dm_expect_bias(granule, 1'b0);
    dm_reg_read(dm_reg("AU_FLIP_STATUS_OFFSET"), flip);
    check((flip & busy_mask) == 0, $sformatf(
          "FLIP_STATUS reads %h after the read was answered", flip));
    dm_reg_read(dm_reg("AU_IRQ_STATUS_OFFSET"), irq_status);
    check((irq_status & report_mask) == 0, $sformatf(
          "IRQ_STATUS reads %h: the flip asked for by the host read was reported", irq_status));
  endtask

  // A flip that walks by sets meets host-memory misses in every set, which wait for a D2H
  // request channel that the host no longer drains. The host's read of the granule must be
  // answered after the walk, with no host message.
  task automatic test_walk_sets_host_read();
    int shift = 0;
    longint unsigned granule_lines;
    int granule = 2;
    int dirty_lines = 32;
    int misses = int'(NumMshrs) / 2;
    longint unsigned first;
    longint unsigned stride;
    longint unsigned host_base = 'h90_0000;
    longint unsigned target;
    longint unsigned bound;
    longint unsigned writes_before;
    longint unsigned watchdog_before = watchdog_cycles;
    int unsigned done_before = 0;
    int unsigned done_after = 0;
    u_cxl.set_credit_cap("d2h_req", WalkRequestCredits);

    // Send fewer misses with +walk_misses, to try the checks that follow the read on a design
    // that holds it behind the misses
    void'($value$plusargs("walk_misses=%d", misses));

    // Pick a granule at least as large as the cache has sets
    while ((64'd1024 << shift) < NumSets) shift++;
    granule_lines = 64'd1024 << shift;
    first = DmBase + longint'(granule) * granule_lines;
    stride = granule_lines / longint'(dirty_lines);
    target = first + 3 * stride;
    bound = walk_read_bound(granule_lines);
    walk_window(shift);
    dm_flip(granule, 1'b1);
    set_backpressure(100, 100);

    note($sformatf(
         "%0d dirty lines in granule %0d, one every %0d lines", dirty_lines, granule, stride));
    for (int k = 0; k < dirty_lines; k++) begin
      write_line(k % Ports, k % 16, first + longint'(k) * stride, CacheWriteBack, k % 2 == 0);
    end
    wait_quiet("dirty device-bias lines");
    writes_before = dm_count("cache_wr");

    // Stall the misses behind the request channel
    watchdog_cycles = bound + 20000;
    u_cxl.set_starve("d2h_req", u_cxl.cycles(), 64'd1 << 40);
    note($sformatf(
         "the host takes no D2H request with %0d credits granted, %0d read misses follow",
         WalkRequestCredits,
         misses
         ));
    for (int p = 0; p < Ports; p++) done_before += reads_done[p];
    for (int k = 0; k < misses; k++) read_line(k % Ports, k % 16, host_base + longint'(k) * 37);
    clocks(2000);
    for (int p = 0; p < Ports; p++) done_after += reads_done[p];
    check(done_after == done_before, $sformatf(
          "%0d read misses answered while D2H requests were held", done_after - done_before));

    // Read the granule, which must flip without the host
    note($sformatf("walk of %0d steps, bound %0d cycles", walk_steps(granule_lines), bound));
    walk_send_read(target, first, granule_lines);
    walk_expect_answer(bound, writes_before, dirty_lines);

    // Let the host take the requests again
    u_cxl.set_starve("d2h_req", 0, 0);
    u_cxl.set_credit_cap("d2h_req", 0);
    note("D2H requests released");
    walk_late_answer("after the release");
    walk_probe_on = 1'b0;
    wait_quiet("read misses after the release");
    walk_expect_flip_end(granule);
    watchdog_cycles = watchdog_before;
  endtask

  // Issue a clean of a range without waiting for its end
  task automatic walk_maint_issue(longint unsigned base, longint unsigned lines);
    apb_write(reg_const("IRQ_STATUS"), reg_const("IRQ_MAINT_DONE"));
    apb_write(reg_const("MAINT_BASE_LO"), 32'(base << 6));
    apb_write(reg_const("MAINT_BASE_HI"), 32'(base >> 26));
    apb_write(reg_const("MAINT_LINES_LO"), lines[31:0]);
    apb_write(reg_const("MAINT_LINES_HI"), 32'(lines >> 32));
    maint_issued = cycle_count;
    apb_write(reg_const("MAINT_CMD"), reg_const("MAINT_OP_CLEAN") | reg_const("MAINT_CMD_START"));
    note($sformatf("clean of %0d lines from %h issued", lines, base));
  endtask

  function automatic bit walk_maint_busy(bit [31:0] status);
    return (status & (reg_const("MAINT_STATUS_PENDING") | reg_const("MAINT_STATUS_BUSY"))) != 0;
  endfunction

  // A clean of dirty host-memory lines waits for the host, either because the host takes no
  // D2H request (hold_go 0) or because it holds the GOs of the DirtyEvicts for 60,000 cycles
  // (hold_go 1). A host read of a device-bias granule must still be answered.
  task automatic test_walk_shared_host_read(bit hold_go);
    int granule = 3;
    int dirty_lines = 32;
    longint unsigned host_base = 'ha0_0000;
    int host_lines = 300;
    longint unsigned hold_cycles = 60000;
    longint unsigned first = dm_line(granule, 0);
    longint unsigned stride = DmGranuleLines / longint'(dirty_lines);
    longint unsigned target = first + 5 * stride;
    longint unsigned bound = walk_read_bound(DmGranuleLines);
    longint unsigned writes_before;
    longint unsigned evicts_before;
    longint unsigned watchdog_before = watchdog_cycles;
    longint unsigned start;
    bit [31:0] status;
    bit [31:0] irq_status;
    longint unsigned range[$];
    longint lost;
    int errors;
    int held = 0;
    if (!hold_go) u_cxl.set_credit_cap("d2h_req", WalkRequestCredits);

    // Clean fewer lines with +walk_lines, to try the checks that follow the read on a design
    // that holds it behind the clean
    void'($value$plusargs("walk_lines=%d", host_lines));
    dm_window();
    dm_flip(granule, 1'b1);
    set_backpressure(100, 100);

    note($sformatf(
         "%0d dirty lines in granule %0d and %0d dirty host-memory lines",
         dirty_lines,
         granule,
         host_lines
         ));
    for (int k = 0; k < dirty_lines; k++) begin
      write_line(k % Ports, k % 16, first + longint'(k) * stride, CacheWriteBack, k % 2 == 0);
    end
    for (int k = 0; k < host_lines; k++) range.push_back(host_base + longint'(k));
    lost = lost_evictions(range, "dirty_evict");
    for (int k = 0; k < host_lines; k++) write_line(k % Ports, k % 16, host_base + longint'(k));
    wait_quiet("dirty lines");
    writes_before = dm_count("cache_wr");
    evicts_before = count_of("dirty_evict");

    // Stall the host side of the write-backs and clean the host-memory range
    watchdog_cycles = hold_cycles + 20000;
    if (hold_go) begin
      for (int k = 0; k < host_lines; k++) begin
        au_host_hold(host_base + longint'(k), int'(D2hDirtyEvict));
      end
      note($sformatf("the host holds every DirtyEvict for %0d cycles", hold_cycles));
    end else begin
      u_cxl.set_starve("d2h_req", u_cxl.cycles(), 64'd1 << 40);
      note($sformatf("the host takes no D2H request with %0d credits granted", WalkRequestCredits));
    end
    walk_maint_issue(host_base, longint'(host_lines));
    start = maint_issued;
    clocks(3000);
    apb_read(reg_const("MAINT_STATUS"), status);
    check(walk_maint_busy(status), $sformatf(
          "MAINT_STATUS reads %h with the write-backs held, expected the clean running", status));

    // Read the granule while the clean waits for the host
    note($sformatf("walk of %0d steps, bound %0d cycles", walk_steps(DmGranuleLines), bound));
    walk_send_read(target, first, DmGranuleLines);
    walk_expect_answer(bound, writes_before, dirty_lines);
    apb_read(reg_const("MAINT_STATUS"), status);
    check(walk_maint_busy(status), $sformatf(
          "MAINT_STATUS reads %h at the answer, expected the clean still waiting for the host",
          status));

    // Release the host side
    if (hold_go) begin
      while (cycle_count - start < hold_cycles) @(posedge clk);
      for (int k = 0; k < host_lines; k++) held += au_host_parked(host_base + longint'(k));
      note($sformatf("%0d DirtyEvicts held at the host, released", held));
      check(held > 0, "no DirtyEvict of the clean was held at the host");
      for (int k = 0; k < host_lines; k++) au_host_release(host_base + longint'(k));
    end else begin
      u_cxl.set_starve("d2h_req", 0, 0);
      u_cxl.set_credit_cap("d2h_req", 0);
      note("D2H requests released");
    end
    walk_late_answer("after the release");
    walk_probe_on = 1'b0;

    // The clean ends and every dirty line of its range is in host memory
    do begin
      apb_read(reg_const("MAINT_STATUS"), status);
    end while (walk_maint_busy(status) && cycle_count - start < MaintTimeout);
    check(!walk_maint_busy(status), $sformatf("clean did not end within %0d cycles", MaintTimeout));
    apb_read(reg_const("IRQ_STATUS"), irq_status);
    check((irq_status & reg_const("IRQ_MAINT_DONE")) != 0,
          "MAINT_DONE not set at the end of the clean");
    apb_write(reg_const("IRQ_STATUS"), reg_const("IRQ_MAINT_DONE"));
    note($sformatf("clean ended %0d cycles after it was issued", cycle_count - start));
    wait_quiet("write-backs");
    expect_evictions("dirty_evict", evicts_before, lost, range, longint'(host_lines));
    host_image_errors(host_base, host_lines, errors);
    check(errors == 0, $sformatf("%0d cleaned lines differ in host memory", errors));

    // A line that a random SnpData of the second agent left clean in S stays in the cache
    for (int k = 0; k < host_lines; k++) begin
      if (au_host_device_holds(host_base + longint'(k)) != 0 &&
          au_host_line_count(host_base + longint'(k), "peer_shared_held") == 0) begin
        au_ref_fail($sformatf(
                    "%s: line %h still held by the device after the clean",
                    test_name,
                    host_base + longint'(k)
                    ));
      end
    end
    walk_expect_flip_end(granule);
    watchdog_cycles = watchdog_before;
  endtask

  function automatic bit walk_test_exists(string name);
    case (name)
      "walk_sets_host_read", "walk_shared_host_read_starved", "walk_shared_host_read_go_held":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic walk_run_test(string name);
    case (name)
      "walk_sets_host_read": test_walk_sets_host_read();
      "walk_shared_host_read_starved": test_walk_shared_host_read(1'b0);
      "walk_shared_host_read_go_held": test_walk_shared_host_read(1'b1);
      default: ;
    endcase
  endtask
`else
  function automatic bit walk_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic walk_run_test(string name);
  endtask
`endif
