// Device-memory test sequences, included in the harness after the main tests

  // Window of the device-memory tests: 2 MiB at 4 GiB, granules of 64 KiB, 4 KiB interleave
  localparam longint unsigned DmBase = 64'h400_0000;
  localparam int DmGranuleShift = 16;
  localparam int DmInterleaveShift = 12;
  localparam longint unsigned DmGranuleLines = 64'd1 << (DmGranuleShift - 6);
  localparam longint unsigned DmLines = 64'd1 << (21 - 6);

  // A flip not reported within this many cycles fails the test
  longint unsigned dm_flip_timeout = 40000;

  // Cycles from the B of a write to a host-bias line to its DirtyEvict
  localparam longint unsigned DmEvictBound = 4000;

  // Stop the test at the first missed event rather than at the cycle limit
  task automatic dm_abort(string what);
    $display("TEST %s FAILED (seed %0d): %s", test_name, seed, what);
    au_dm_report_open();
    au_ref_summary();
    $fatal(1, "device-memory check");
  endtask

  // Fail at the first error of the device-memory model, whose request is left unanswered, or
  // when the host side of device memory stops moving
  always @(posedge clk) begin
    if (!test_done && au_dm_errors() != 0) begin
      dm_abort("the device-memory model reported an error");
    end
    if (!test_done && rst_n && au_dm_stalled(longint'(cycle_count)) > longint'(watchdog_cycles)) begin
      dm_abort($sformatf("host accesses to device memory made no progress for %0d cycles",
                         watchdog_cycles));
    end
  end

  function automatic longint unsigned dm_line(int granule, int index);
    return DmBase + longint'(granule) * DmGranuleLines + longint'(index);
  endfunction

  function automatic longint unsigned dm_count(string name);
    return au_dm_count(name);
  endfunction

  function automatic void dm_expect_delta(string name, longint unsigned prior, longint unsigned delta);
    longint unsigned now = au_dm_count(name);
    check(now - prior == delta, $sformatf("device-memory counter %s moved by %0d, expected %0d",
                                          name, now - prior, delta));
  endfunction

  // Register accesses through the APB master of the register tests
  task automatic dm_reg_write(bit [31:0] offset, bit [31:0] value);
`ifdef AU_TB_SELFTEST
    au_ref_fail({test_name, ": the self-test builds have no register block"});
`else
    apb_write(int'(offset), value);
`endif
  endtask

  task automatic dm_reg_read(bit [31:0] offset, output bit [31:0] value);
`ifdef AU_TB_SELFTEST
    au_ref_fail({test_name, ": the self-test builds have no register block"});
    value = '0;
`else
    apb_read(int'(offset), value);
`endif
  endtask

  function automatic bit [31:0] dm_reg(string name);
    return 32'(au_dm_reg_const(name));
  endfunction

  // Program the device-memory window and tell the host models
  task automatic dm_window();
`ifndef AU_TB_SELFTEST
    longint unsigned base = DmBase << 6;
    dm_reg_write(dm_reg("AU_BIAS_GRANULE_OFFSET"), 32'(DmGranuleShift - 16));
    dm_reg_write(dm_reg("AU_DM_INTERLEAVE_OFFSET"), 32'(DmInterleaveShift - 8));
    dm_reg_write(dm_reg("AU_DM_BASE_LO_OFFSET"), 32'(base) & 32'hffe0_0000);
    dm_reg_write(dm_reg("AU_DM_BASE_HI_OFFSET"), 32'(base >> 32));
    dm_reg_write(dm_reg("AU_DM_SIZE_OFFSET"), 32'((DmLines << 6) >> 21));
`endif
    au_dm_config(DmBase, DmLines, DmInterleaveShift, DmGranuleShift);
    note($sformatf("device-memory window at line %h, %0d granules of %0d lines", DmBase,
                   DmLines / DmGranuleLines, DmGranuleLines));
  endtask

  bit dm_flip_to_device[int];

  // Start a software flip of one granule
  task automatic dm_flip_start(int granule, bit to_device);
    bit [31:0] request = 32'(granule) << dm_reg("AU_FLIP_REQ_GRANULE_SHIFT");
    request |= 32'(to_device) << dm_reg("AU_FLIP_REQ_TO_DEVICE_SHIFT");
    request |= 32'h1 << dm_reg("AU_FLIP_REQ_START_SHIFT");
    dm_flip_to_device[granule] = to_device;
`ifndef AU_TB_SELFTEST
    walk_start(dm_line(granule, 0), DmGranuleLines);
`endif
    au_dm_bias_set(granule, to_device ? BiasToDevice : BiasToHost);
    note($sformatf("software flip of granule %0d to %s bias", granule, to_device ? "device" : "host"));
    dm_reg_write(dm_reg("AU_FLIP_REQ_OFFSET"), request);
  endtask

  // Wait until the flip of a granule is reported; returns whether it was cancelled
  task automatic dm_flip_wait(int granule, output bit cancelled);
    bit [31:0] done_bit = 32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_DONE_SHIFT");
    bit [31:0] cancel_bit = 32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_CANCELLED_SHIFT");
    bit [31:0] status;
    bit [31:0] flip;
    longint unsigned start = cycle_count;
    cancelled = 1'b0;
    do begin
      clocks(20);
      dm_reg_read(dm_reg("AU_IRQ_STATUS_OFFSET"), status);
    end while ((status & (done_bit | cancel_bit)) == 0 && cycle_count - start < dm_flip_timeout);
    if ((status & (done_bit | cancel_bit)) == 0) begin
      dm_abort($sformatf("flip of granule %0d not reported within %0d cycles", granule,
                         dm_flip_timeout));
    end
    dm_reg_read(dm_reg("AU_FLIP_STATUS_OFFSET"), flip);
    dm_reg_write(dm_reg("AU_IRQ_STATUS_OFFSET"), status & (done_bit | cancel_bit));
    cancelled = flip[dm_reg("AU_FLIP_STATUS_LAST_CANCELLED_SHIFT")];
    check((status & cancel_bit) != 0 == cancelled, "FLIP_STATUS and IRQ_STATUS disagree on the cancel");
    check(32'(granule) == (flip >> dm_reg("AU_FLIP_STATUS_LAST_GRANULE_SHIFT")) &
                             dm_reg("AU_FLIP_STATUS_LAST_GRANULE_MASK"),
          $sformatf("flip reported for granule %0d, expected %0d",
                    (flip >> dm_reg("AU_FLIP_STATUS_LAST_GRANULE_SHIFT")) & 32'hffff, granule));
    check(au_dm_recalls_open(granule) == 0, $sformatf(
          "flip of granule %0d reported while %0d of its recalls wait for their GO", granule,
          au_dm_recalls_open(granule)));

    // A caching read of another granule that waits for its flip to host bias waits for the
    // engine, and cancels a flip to device bias too
    if (cancelled) begin
      check(dm_flip_to_device[granule], "a flip to host bias was reported cancelled");
      check(au_dm_cancel_seen(granule) != 0 || au_dm_cancel_other(granule) != 0,
            "a flip was cancelled without a caching host read of its granule or one waiting for a flip to host bias");
      if (au_dm_cancel_seen(granule) == 0) begin
        note($sformatf("flip of granule %0d cancelled by a read waiting for a flip to host bias",
                       granule));
      end
    end
    if (dm_flip_to_device[granule] && !cancelled && au_dm_cancel_seen(granule) == 0) begin
      check(au_dm_cpu_copies(granule) == 0, $sformatf(
            "the CPU still caches %0d lines of granule %0d after its flip to device bias",
            au_dm_cpu_copies(granule), granule));
    end
    // A caching host read that reached the block too late to cancel a flip to
    // device bias flips the granule back once this flip has ended, so either bias
    // may be seen until that read is answered
    if (!dm_flip_to_device[granule] || cancelled) au_dm_bias_set(granule, BiasHost);
    else if (au_dm_cancel_seen(granule) != 0) au_dm_bias_set(granule, BiasToHost);
    else au_dm_bias_set(granule, BiasDevice);
`ifndef AU_TB_SELFTEST
    walk_active = 1'b0;
`endif
    note($sformatf("flip of granule %0d %s after %0d cycles", granule,
                   cancelled ? "cancelled" : "done", cycle_count - start));
  endtask

  task automatic dm_flip(int granule, bit to_device);
    bit cancelled;
    dm_flip_start(granule, to_device);
    dm_flip_wait(granule, cancelled);
    check(!cancelled, $sformatf("flip of granule %0d was cancelled", granule));
  endtask

  // Flip while the CPU may cancel it, and request a cancelled flip again
  task automatic dm_flip_retry(int granule, bit to_device);
    bit cancelled = 1'b1;
    for (int attempt = 0; attempt < 4 && cancelled; attempt++) begin
      dm_flip_start(granule, to_device);
      dm_flip_wait(granule, cancelled);
    end
  endtask

  // Wait until the host side has no access of the CPU or the block open
  task automatic dm_wait_host(string what);
    longint unsigned start = cycle_count;
    while (au_dm_outstanding() != 0 && cycle_count - start < watchdog_cycles) @(posedge clk);
    check(au_dm_outstanding() == 0, {what, ": host accesses to device memory did not finish"});
  endtask

  // Wait until both memory slaves have answered every burst for a while
  task automatic dm_wait_memory(string what);
    longint unsigned start = cycle_count;
    int calm = 0;
    while (calm < 32 && cycle_count - start < watchdog_cycles) begin
      @(posedge clk);
      calm = au_dm_mem_busy() == 0 ? calm + 1 : 0;
    end
    if (calm < 32) dm_abort({what, ": memory bursts did not finish"});
  endtask

  // Flush the CPU caches before the end-of-test drain
  task automatic dm_flush_host();
    void'(au_dm_knob("cpu_rate", 0));
    au_dm_cpu_flush();
    wait_quiet("CPU cache flush");
  endtask

  // Random accelerator traffic over host memory and a range of the window
  task automatic dm_mixed_traffic(int port_mask, int count, longint unsigned dm_first,
                                  int unsigned dm_lines, int unsigned dm_pct);
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < Ports; p++) begin
        if (port_mask[p]) begin
          if (test_rng.percent(dm_pct)) begin
            gen.base_line = dm_first;
            gen.lines = dm_lines;
          end else begin
            gen.base_line = 'h10_0000;
            gen.lines = 96;
          end
          masters[p].push(gen.make(test_rng.percent(50)));
        end
      end
    end
  endtask

  // CPU traffic of every kind on the window, without the accelerator
  task automatic test_dm_host_traffic();
    dm_window();
    void'(au_dm_knob("cpu_base", longint'(DmBase)));
    void'(au_dm_knob("cpu_lines", 96));
    void'(au_dm_knob("cpu_rate", 300));
    gen.id_count = 16;
    gen.max_len = 8;
    set_backpressure(70, 70);
    note("CPU reads of every snoop type, MemInv, full and partial writes on the window");
    random_traffic((1 << Ports) - 1, 60, 50);
    clocks(30000);
    note($sformatf("%0d M2S requests, %0d with data, %0d CPU cache hits", dm_count("m2s_req"),
                   dm_count("m2s_rwd"), dm_count("cpu_hit")));
    check(dm_count("m2s_req") > 100 && dm_count("m2s_rwd") > 50, "too few M2S requests were sent");
  endtask

  // Random mixed traffic with software flips both ways and host accesses that force flips
  task automatic test_dm_random_mixed();
    dm_window();
    gen.id_count = 16;
    gen.max_len = 8;
    set_backpressure(80, 80);
    dm_flip(0, 1'b1);
    dm_flip(1, 1'b1);
    void'(au_dm_knob("cpu_base", longint'(dm_line(0, 0))));
    void'(au_dm_knob("cpu_lines", 4 * DmGranuleLines));
    void'(au_dm_knob("cpu_rate", 60));
    void'(au_dm_knob("cpu_rd_data", 5));
    void'(au_dm_knob("cpu_rd_inv", 3));
    note("accelerator and CPU traffic over host memory and four granules");
    for (int round = 0; round < 8 * int'(soak_scale); round++) begin
      // Each granule alternates between the two biases
      int flip_granule[8] = '{2, 0, 3, 1, 0, 2, 1, 3};
      bit flip_device[8] = '{1, 0, 1, 0, 1, 0, 1, 0};
      for (int g = 0; g < 4; g++) dm_mixed_traffic((1 << Ports) - 1, 12, dm_line(g, 0), 24, 60);
      clocks(1500);
      dm_flip_retry(flip_granule[round % 8], flip_device[round % 8]);
    end
  endtask

  // A flip in each direction while accelerator writes into the granule are in flight
  task automatic test_dm_flip_writes_in_flight();
    int granule = 1;
    dm_window();
    dm_flip(granule, 1'b1);
    gen.id_count = 16;
    gen.max_len = 4;
    gen.streaming_pct = 10;
    gen.direct_pct = 5;
    set_backpressure(100, 90);
    for (int direction = 0; direction < 2; direction++) begin
      bit to_device = direction != 0;
      int written = 0;
      int unsigned accepted = writes_accepted[0];
      gen.base_line = dm_line(granule, 0);
      gen.lines = 32;
      for (int i = 0; i < 24; i++) begin
        for (int p = 0; p < Ports; p++) masters[p].push(gen.make(1'b1));
      end
      while (writes_accepted[0] < accepted + 4) @(posedge clk);
      for (int p = 0; p < Ports; p++) written += writes_accepted[p] - writes_done[p];
      note($sformatf("flip to %s bias with %0d writes in flight", to_device ? "device" : "host",
                     written));
      check(written > 0, "no write was in flight when the flip started");
      written = 0;
      dm_flip(granule, to_device);
      for (int p = 0; p < Ports; p++) written += writes_accepted[p] - writes_done[p];
      note($sformatf("%0d writes still open when the flip ended", written));
      wait_quiet("writes around the flip");
    end
  endtask

  // A caching host read cancels a flip to device bias (design review cases 13 and 14)
  task automatic test_dm_flip_cancel(bit fill_trackers);
    int granule = 2;
    bit cancelled;
    longint unsigned prior;
    longint unsigned started;
    longint unsigned target = dm_line(granule, 5);
    dm_window();
    if (fill_trackers) begin
      // One dirty CPU line, so that its recall needs a write-back through M2S
      au_dm_cpu_store(longint'(dm_line(granule, 700)), -1);
      dm_wait_host("CPU store");
    end
    void'(au_dm_knob("home_delay", 400));
    prior = dm_count("recall");
    dm_flip_start(granule, 1'b1);
    started = cycle_count;
    while (dm_count("recall") == prior && cycle_count - started < dm_flip_timeout) @(posedge clk);
    if (dm_count("recall") == prior) begin
      dm_abort($sformatf("no recall of granule %0d within %0d cycles", granule, dm_flip_timeout));
    end
    note("recalls under way, caching host reads arrive");
    if (fill_trackers) begin
      for (int i = 0; i < 2 * int'(Cfg.M2sReqCredits); i++) begin
        au_dm_cpu_read(longint'(dm_line(granule, 100 + i)), DmSnpData);
      end
    end else begin
      au_dm_cpu_read(longint'(target), DmSnpData);
    end
    dm_wait_host("caching reads during the flip");
    check(au_dm_cancel_seen(granule) != 0, "no caching read reached the block during the flip");
    dm_flip_wait(granule, cancelled);
    check(cancelled, "a caching host read did not cancel the flip to device bias");
    au_dm_bias_set(granule, BiasHost);
    void'(au_dm_knob("home_delay", 16));

    note("the granule stays in host bias");
    prior = count_of("rd_curr");
    read_line(0, 1, target, CacheWriteBack);
    wait_quiet("read of the granule");
    expect_delta("rd_curr", prior, 1);
  endtask

  // Accelerator partial write to a host-bias line, then a host read of it (design review case 12)
  task automatic test_dm_host_bias_partial_write();
    longint unsigned target = dm_line(3, 9);
    longint unsigned own = count_of("rd_own");
    longint unsigned evicts = count_of("dirty_evict");
    longint unsigned answered;
    dm_window();
    set_backpressure(100, 100);
    write_line(0, 1, target, CacheWriteBack, 1'b0);
    while (writes_done[0] == 0) @(posedge clk);
    note("write answered, host reads the line at once");
    answered = cycle_count;
    au_dm_cpu_read(longint'(target), DmSnpData);
    au_dm_cpu_read(longint'(target + 1), DmSnpCur);

    // The host holds its read until the eviction, so a line kept in the cache hangs it
    while (count_of("dirty_evict") == evicts && cycle_count - answered < DmEvictBound) begin
      @(posedge clk);
    end
    if (count_of("dirty_evict") == evicts) begin
      dm_abort($sformatf("no DirtyEvict of host-bias line %h within %0d cycles of its B", target,
                         DmEvictBound));
    end
    wait_quiet("host read after the partial write");
    expect_delta("rd_own", own, 1);
    expect_delta("dirty_evict", evicts, 1);
  endtask

  // Device write-back of a line, then a host read of it through the other master
  task automatic test_dm_writeback_host_read();
    int granule = 4;
    longint unsigned writes;
    dm_window();
    dm_flip(granule, 1'b1);
`ifndef AU_TB_SELFTEST
    u_cache_mem.min_latency = 150;
    u_cache_mem.max_latency = 300;
`endif
    for (int i = 0; i < 8; i++) write_line(i % Ports, i, dm_line(granule, i), CacheWriteBack);
    wait_quiet("dirty device-bias lines");
    writes = dm_count("cache_wr");

    note("direct read writes a line back, a non-caching host read follows");
    read_line(0, 9, dm_line(granule, 0), CacheDirect);
    while (dm_count("cache_wr") == writes) @(posedge clk);
    au_dm_cpu_read(longint'(dm_line(granule, 0)), DmSnpCur);
    wait_quiet("write-back and host read");

    note("a caching host read flips the granule and reads the written-back lines");
    au_dm_cpu_read(longint'(dm_line(granule, 1)), DmSnpData);
    for (int i = 2; i < 8; i++) au_dm_cpu_read(longint'(dm_line(granule, i)), DmSnpCur);
    wait_quiet("flip to host bias");
    check(dm_count("cache_wr") - writes >= 8, "the flip did not write back every dirty line");
`ifndef AU_TB_SELFTEST
    u_cache_mem.min_latency = 4;
    u_cache_mem.max_latency = 60;
`endif
  endtask

  // A host read of a dirty device-bias granule completes while D2H requests are starved
  task automatic test_dm_flip_d2h_starved();
    int granule = 5;
    longint unsigned window = 12000;
    longint unsigned start;
    dm_window();
    dm_flip(granule, 1'b1);
    for (int i = 0; i < 16; i++) write_line(i % Ports, i, dm_line(granule, 3 * i), CacheWriteBack, i % 2 == 0);
    wait_quiet("dirty device-bias lines");
`ifndef AU_TB_SELFTEST
    u_cxl.set_starve("d2h_req", u_cxl.cycles(), window);
`endif
    start = cycle_count;
    note($sformatf("D2H requests starved for %0d cycles, caching host read of the granule", window));
    au_dm_cpu_read(longint'(dm_line(granule, 3)), DmSnpInv);
    dm_wait_host("host read during the starvation");
    note($sformatf("host read done after %0d cycles", cycle_count - start));
    check(cycle_count - start < window, "the host read waited for the starved D2H request channel");
  endtask

  // Memory errors on a fill, on a host read and on a write
  task automatic test_dm_mem_error();
    int granule = 6;
    longint unsigned fill = dm_line(granule, 1);
    longint unsigned host_read = dm_line(3, 2);
    longint unsigned victim = dm_line(granule, 3);
    longint unsigned decerr = dm_line(granule, 4);
    dm_window();
    dm_flip(granule, 1'b1);

    note("SLVERR on a fill");
    au_dm_inject_mem_error(longint'(fill), MasterCache, 0, 2);
    au_ref_expect_error(longint'(fill), 1, 1);
    read_line(0, 1, fill, CacheWriteBack);
    wait_quiet("failed fill");

    note("poison in RUSER on a fill");
    au_dm_image_set_poison(longint'(dm_line(granule, 2)));
    au_ref_expect_error(longint'(dm_line(granule, 2)), 1, 1);
    read_line(0, 6, dm_line(granule, 2), CacheWriteBack);
    wait_quiet("poisoned fill");

    note("SLVERR on a host read");
    au_dm_inject_mem_error(longint'(host_read), MasterHost, 0, 2);
    begin
      longint unsigned poisoned = dm_count("drs_poison");
      au_dm_cpu_read(longint'(host_read), DmSnpCur);
      dm_wait_host("failed host read");
      dm_expect_delta("drs_poison", poisoned, 1);
    end

    note("SLVERR and DECERR on write-backs");
    write_line(0, 2, victim, CacheWriteBack);
    write_line(0, 3, decerr, CacheWriteBack);
    wait_quiet("dirty lines");
    au_dm_inject_mem_error(longint'(victim), MasterCache, 1, 2);
    au_dm_inject_mem_error(longint'(decerr), MasterCache, 1, 3);
    read_line(0, 4, victim, CacheDirect);
    read_line(0, 5, decerr, CacheDirect);
    wait_quiet("failed write-backs");
    check(dm_count("mem_err") >= 4, "not every injected memory error was used");
`ifndef AU_TB_SELFTEST
    begin
      bit [31:0] logged;
      dm_reg_read(dm_reg("AU_ERR_COUNT_OFFSET(AU_ERR_CLASS_MEMORY)"), logged);
      note($sformatf("%0d memory errors logged", logged & 32'hffff));
      check((logged & 32'hffff) >= 2, "the failed memory writes were not logged");
    end
`endif
  endtask

  // A host request outside the window
  task automatic test_dm_outside_window();
    longint unsigned outside = DmBase + DmLines + 5;
    longint unsigned reads = dm_count("host_rd") + dm_count("cache_rd");
    longint unsigned writes = dm_count("host_wr") + dm_count("cache_wr");
    dm_window();
    note("MemRd and MemWr below and above the window");
    au_dm_cpu_read(longint'(outside), DmSnpCur);
    au_dm_cpu_read(longint'(DmBase - 1), DmSnpData);
    au_dm_cpu_write(longint'(outside + 1), -1);
    au_dm_cpu_write(longint'(DmBase - 2), 64'hff);
    dm_wait_host("requests outside the window");
    check(dm_count("host_rd") + dm_count("cache_rd") == reads, "a request outside the window reached memory");
    check(dm_count("host_wr") + dm_count("cache_wr") == writes, "a write outside the window reached memory");
`ifndef AU_TB_SELFTEST
    begin
      bit [31:0] logged;
      dm_reg_read(dm_reg("AU_ERR_COUNT_OFFSET(AU_ERR_CLASS_PROTOCOL)"), logged);
      note($sformatf("%0d protocol errors logged", logged & 32'hffff));
      check((logged & 32'hffff) >= 4, "the requests outside the window were not logged");
    end
`endif
  endtask

  // Core reset in the middle of a flip, and an M2S request in the first cycle after it
  task automatic test_dm_core_reset_flip();
    int granule = 7;
    longint unsigned prior;
    longint unsigned released;
    longint unsigned first_credit;
    dm_window();
    void'(au_dm_knob("home_delay", 300));
    prior = dm_count("recall");
    dm_flip_start(granule, 1'b1);
    released = cycle_count;
    while (dm_count("recall") < prior + 4 && cycle_count - released < dm_flip_timeout) begin
      @(posedge clk);
    end
    if (dm_count("recall") < prior + 4) begin
      dm_abort($sformatf("fewer than 4 recalls of granule %0d within %0d cycles", granule,
                         dm_flip_timeout));
    end
    note("core reset during the flip to device bias");
    core_reset(16);
    released = cycle_count;
    clear_stats();
    void'(au_dm_knob("home_delay", 16));
    au_dm_cpu_read(longint'(dm_line(granule, 8)), DmSnpCur);
    first_credit = 0;
    while (au_dm_outstanding() != 0 && cycle_count - released < 20000) begin
      @(posedge clk);
`ifndef AU_TB_SELFTEST
      if (first_credit == 0 && m2s_req_credit) first_credit = cycle_count;
`endif
    end
    note($sformatf("first M2S credit %0d cycles after the release", first_credit - released));
    check(au_dm_outstanding() == 0, "the M2S request after reset was not answered");
`ifndef AU_TB_SELFTEST
    check(first_credit != 0, "no M2S credit came after the reset");
`endif
    check(first_credit - released >= longint'(NumSets), "an M2S credit came before the reset sequence ended");
    dm_window();
    begin
      longint unsigned reads = count_of("rd_curr");
      read_line(0, 1, dm_line(granule, 9), CacheWriteBack);
      wait_quiet("read after reset");
      expect_delta("rd_curr", reads, 1);
    end
  endtask

  // M2S write-back starved during a flip to device bias (design review case 2)
  task automatic test_dm_flip_rwd_starved();
    int granule = 3;
    longint unsigned dirty = dm_line(granule, 17);
    longint unsigned window = 6000;
    longint unsigned start;
    longint unsigned recalls;
    bit cancelled;
    dm_window();
    au_dm_cpu_store(longint'(dirty), -1);
    dm_wait_host("CPU store");
    recalls = dm_count("recall");
    u_m2s.set_starve("m2s_rwd", cycle_count, window);
    start = cycle_count;
    note($sformatf("M2S request-with-data starved for %0d cycles during a flip to device bias", window));
    dm_flip_start(granule, 1'b1);
    dm_flip_wait(granule, cancelled);
    check(!cancelled, "the flip was cancelled");
    check(cycle_count - start >= window, "the flip ended before the host's write-back was answered");
    au_dm_bias_set(granule, BiasDevice);
    dm_expect_delta("recall", recalls, DmGranuleLines);

    note("accelerator reads the recalled line from device memory");
    read_line(0, 1, dirty, CacheWriteBack);
    read_line(0, 2, dirty + 1, CacheWriteBack);
  endtask

`ifndef AU_TB_SELFTEST
  // Ask the bias of a granule through BIAS_QUERY
  task automatic dm_bias_query(int granule, output bit device);
    bit [31:0] value;
    longint unsigned start = cycle_count;
    bit [31:0] valid_bit = 32'h1 << dm_reg("AU_BIAS_QUERY_VALID_SHIFT");
    dm_reg_write(dm_reg("AU_BIAS_QUERY_OFFSET"), 32'(granule));
    do begin
      dm_reg_read(dm_reg("AU_BIAS_QUERY_OFFSET"), value);
    end while ((value & valid_bit) == 0 && cycle_count - start < 2000);
    if ((value & valid_bit) == 0) begin
      dm_abort($sformatf("bias query of granule %0d not answered", granule));
    end
    device = value[dm_reg("AU_BIAS_QUERY_DEVICE_SHIFT")];
  endtask

  task automatic dm_expect_bias(int granule, bit device);
    bit seen;
    dm_bias_query(granule, seen);
    check(seen == device, $sformatf("granule %0d is in %s bias, expected %s bias", granule,
                                    seen ? "device" : "host", device ? "device" : "host"));
  endtask

  // Accelerator reads and writes of a device-bias granule, every policy
  task automatic test_dm_device_rw();
    int granule = 8;
    longint unsigned requests;
    longint unsigned prior;
    dm_window();
    dm_flip(granule, 1'b1);
    dm_expect_bias(granule, 1'b1);
    set_backpressure(90, 90);
    requests = dm_count("dev_req");

    note("write-back full and partial write misses and read misses");
    prior = dm_count("cache_rd");
    for (int i = 0; i < 16; i++) begin
      write_line(i % Ports, i, dm_line(granule, i), CacheWriteBack, i % 2 == 0);
    end
    for (int i = 16; i < 24; i++) read_line(i % Ports, i % 16, dm_line(granule, i), CacheWriteBack);
    wait_quiet("write-back misses");
    check(dm_count("cache_rd") - prior >= 8, "read misses were not filled from device memory");

    note("the lines hit");
    prior = dm_count("cache_rd");
    for (int i = 0; i < 24; i++) read_line(i % Ports, i % 16, dm_line(granule, i), CacheWriteBack);
    for (int i = 16; i < 20; i++) write_line(i % Ports, i, dm_line(granule, i), CacheWriteBack, 1'b0);
    wait_quiet("hits");
    dm_expect_delta("cache_rd", prior, 0);

    note("streaming reads do not allocate");
    prior = dm_count("cache_rd");
    for (int i = 32; i < 36; i++) read_line(i % Ports, i, dm_line(granule, i), CacheStreaming);
    wait_quiet("streaming reads");
    for (int i = 32; i < 36; i++) read_line(i % Ports, i, dm_line(granule, i), CacheStreaming);
    wait_quiet("streaming reads again");
    dm_expect_delta("cache_rd", prior, 8);

    note("streaming and direct writes, direct reads of dirty lines");
    prior = dm_count("cache_wr");
    for (int i = 40; i < 48; i++) begin
      write_line(i % Ports, i, dm_line(granule, i), i < 44 ? CacheStreaming : CacheDirect, i % 2 == 0);
    end
    wait_quiet("streaming and direct writes");
    check(dm_count("cache_wr") - prior >= 8, "a streaming or direct write did not reach memory");
    prior = dm_count("cache_wr");
    for (int i = 0; i < 4; i++) read_line(i % Ports, i, dm_line(granule, 2 * i), CacheDirect);
    for (int i = 4; i < 8; i++) write_line(i % Ports, i, dm_line(granule, 2 * i), CacheDirect, 1'b0);
    wait_quiet("direct accesses of dirty lines");
    check(dm_count("cache_wr") - prior >= 8, "a dirty line was not written back before a direct access");

    dm_expect_delta("dev_req", requests, 0);
    dm_expect_bias(granule, 1'b1);
  endtask

  // Accelerator accesses to a host-bias granule are never allocated
  task automatic test_dm_host_bias_no_alloc();
    int granule = 9;
    longint unsigned shared = count_of("rd_shared");
    longint unsigned no_data = count_of("rd_own_no_data");
    longint unsigned curr;
    longint unsigned own;
    longint unsigned itom;
    longint unsigned evicts;
    longint unsigned cache = dm_count("cache_rd") + dm_count("cache_wr");
    bit [3:0] policy[3] = '{CacheWriteBack, CacheStreaming, CacheDirect};
    dm_window();
    dm_expect_bias(granule, 1'b0);
    set_backpressure(100, 100);

    note("read misses with every policy, each twice");
    curr = count_of("rd_curr");
    for (int i = 0; i < 6; i++) read_line(i % Ports, i, dm_line(granule, i), policy[i / 2]);
    wait_quiet("reads");
    for (int i = 0; i < 6; i++) read_line(i % Ports, i, dm_line(granule, i), policy[i / 2]);
    wait_quiet("reads again");
    expect_delta("rd_curr", curr, 12);

    note("full-line writes with every policy");
    itom = count_of("itom_wr");
    for (int i = 8; i < 14; i++) write_line(i % Ports, i, dm_line(granule, i), policy[(i - 8) / 2]);
    wait_quiet("full-line writes");
    expect_delta("itom_wr", itom, 6);

    note("partial writes with every policy");
    own = count_of("rd_own");
    evicts = count_of("dirty_evict");
    for (int i = 16; i < 22; i++) begin
      write_line(i % Ports, i, dm_line(granule, i), policy[(i - 16) / 2], 1'b0);
    end
    wait_quiet("partial writes");
    expect_delta("rd_own", own, 6);
    expect_delta("dirty_evict", evicts, 6);

    note("the written lines are read from the host again");
    curr = count_of("rd_curr");
    for (int i = 8; i < 14; i++) read_line(i % Ports, i, dm_line(granule, i), CacheWriteBack);
    for (int i = 16; i < 22; i++) read_line(i % Ports, i, dm_line(granule, i), CacheWriteBack);
    wait_quiet("reads of the written lines");
    expect_delta("rd_curr", curr, 12);

    expect_delta("rd_shared", shared, 0);
    expect_delta("rd_own_no_data", no_data, 0);
    check(dm_count("cache_rd") + dm_count("cache_wr") == cache,
          "the cache-path master carried an access to a host-bias granule");
    dm_expect_bias(granule, 1'b0);
  endtask

  // Host SnpCur reads and writes of device-bias lines that the device holds dirty
  task automatic test_dm_host_dirty_line();
    int granule = 10;
    longint unsigned requests;
    longint unsigned prior;
    dm_window();
    dm_flip(granule, 1'b1);
    set_backpressure(100, 100);
    for (int i = 0; i < 12; i++) begin
      write_line(i % Ports, i, dm_line(granule, i), CacheWriteBack, i % 3 != 0);
    end
    wait_quiet("dirty device-bias lines");
    requests = dm_count("dev_req");

    note("SnpCur and MemSnpNone reads take the dirty data");
    for (int i = 0; i < 4; i++) begin
      au_dm_cpu_read(longint'(dm_line(granule, i)), i % 2 == 0 ? DmSnpCur : DmSnpNone);
    end
    dm_wait_host("non-caching host reads");
    dm_expect_bias(granule, 1'b1);

    note("full and partial host writes merge with the dirty lines");
    for (int i = 4; i < 8; i++) begin
      longint partial = longint'(test_rng.next64() | 64'h1) & 64'h7fff_ffff_ffff_ffff;
      au_dm_cpu_write(longint'(dm_line(granule, i)), i % 2 == 0 ? -1 : partial);
    end
    dm_wait_host("host writes");
    dm_expect_bias(granule, 1'b1);

    note("the accelerator refetches the written lines");
    prior = dm_count("cache_rd");
    for (int i = 4; i < 8; i++) read_line(i % Ports, i, dm_line(granule, i), CacheWriteBack);
    wait_quiet("reads after the host writes");
    dm_expect_delta("cache_rd", prior, 4);

    note("host reads again after the accelerator writes once more");
    for (int i = 0; i < 4; i++) write_line(i % Ports, i, dm_line(granule, i), CacheWriteBack, 1'b0);
    wait_quiet("writes");
    for (int i = 0; i < 8; i++) au_dm_cpu_read(longint'(dm_line(granule, i)), DmSnpCur);
    dm_wait_host("second host reads");
    dm_expect_delta("dev_req", requests, 0);
    dm_expect_bias(granule, 1'b1);
  endtask

  // A flip to device bias whose recalls meet CPU copies in M and S
  task automatic test_dm_flip_recall_dirty();
    int granule = 11;
    longint unsigned writes;
    longint unsigned requests;
    longint unsigned prior;
    dm_window();
    for (int i = 0; i < 8; i++) begin
      longint partial = longint'(test_rng.next64() | 64'h1);
      au_dm_cpu_store(longint'(dm_line(granule, 3 * i)), i % 2 == 0 ? -1 : partial);
    end
    for (int i = 0; i < 4; i++) au_dm_cpu_read(longint'(dm_line(granule, 3 * i + 1)), DmSnpData);
    dm_wait_host("CPU stores and reads");
    check(au_dm_cpu_copies(granule) == 12,
          $sformatf("the CPU holds %0d lines, expected 12", au_dm_cpu_copies(granule)));

    note("flip to device bias recalls the CPU copies");
    writes = dm_count("m2s_rwd");
    prior = dm_count("recall");
    dm_flip(granule, 1'b1);
    dm_expect_delta("recall", prior, DmGranuleLines);
    dm_expect_delta("m2s_rwd", writes, 8);
    dm_expect_bias(granule, 1'b1);

    note("the accelerator reads the recalled lines from device memory");
    requests = dm_count("dev_req");
    prior = dm_count("cache_rd");
    for (int i = 0; i < 12; i++) begin
      read_line(i % Ports, i, dm_line(granule, i < 8 ? 3 * i : 3 * (i - 8) + 1), CacheWriteBack);
    end
    wait_quiet("reads of the recalled lines");
    dm_expect_delta("cache_rd", prior, 12);
    dm_expect_delta("dev_req", requests, 0);
  endtask

  // Clean, invalidate and clean-and-invalidate by range over device-bias lines
  task automatic test_dm_maint_device();
    int granule = 12;
    longint unsigned base = dm_line(granule, 0);
    int lines = 24;
    longint unsigned d2h;
    longint unsigned prior;
    string ops[3] = '{"INVALIDATE", "CLEAN_INVALIDATE", "CLEAN"};
    dm_window();
    dm_flip(granule, 1'b1);
    set_backpressure(100, 100);

    note("dirty and clean device-bias lines, one line outside the range");
    for (int k = 0; k < 16; k++) write_line(k % Ports, k, base + longint'(k), CacheWriteBack, k % 2 == 0);
    for (int k = 16; k < lines + 1; k++) read_line(k % Ports, k % 16, base + longint'(k));
    write_line(0, 15, base + longint'(lines + 1), CacheWriteBack);
    wait_quiet("lines in the cache");
    d2h = count_of("d2h_req");

    prior = dm_count("cache_wr");
    maint_command("CLEAN", 1'b0, base, longint'(lines));
    wait_quiet("clean");
    dm_wait_memory("clean");
    dm_expect_delta("cache_wr", prior, 16);
    check(image_errors(base, lines) == 0, "cleaned lines reached device memory");
    prior = dm_count("cache_rd");
    for (int k = 0; k < lines + 2; k++) read_line(k % Ports, k % 16, base + longint'(k));
    wait_quiet("reads after the clean");
    dm_expect_delta("cache_rd", prior, 0);

    for (int round = 0; round < 3; round++) begin
      note($sformatf("dirty lines again, then %s", ops[round]));
      for (int k = 0; k < 8; k++) begin
        write_line(k % Ports, k, base + longint'(3 * k), CacheWriteBack, k % 2 != 0);
      end
      wait_quiet("writes");
      prior = dm_count("cache_wr");
      maint_command(ops[round], 1'b0, base, longint'(lines));
      wait_quiet(ops[round]);
      dm_wait_memory(ops[round]);
      dm_expect_delta("cache_wr", prior, 8);
      check(image_errors(base, lines) == 0, {ops[round], " wrote the lines to device memory"});
      prior = dm_count("cache_rd");
      for (int k = 0; k < lines; k++) read_line(k % Ports, k % 16, base + longint'(k));
      wait_quiet("reads of the range");
      dm_expect_delta("cache_rd", prior, ops[round] == "CLEAN" ? 0 : lines);
    end
    expect_delta("d2h_req", d2h, 0);
  endtask
`endif

  function automatic bit dm_test_exists(string name);
    case (name)
      "dm_host_traffic", "dm_random_mixed", "dm_flip_writes_in_flight", "dm_flip_cancel",
          "dm_flip_cancel_trackers", "dm_host_bias_partial_write", "dm_writeback_host_read",
          "dm_flip_d2h_starved", "dm_mem_error", "dm_outside_window", "dm_core_reset_flip",
          "dm_flip_rwd_starved":
      return 1'b1;
`ifndef AU_TB_SELFTEST
      "dm_device_rw", "dm_host_bias_no_alloc", "dm_host_dirty_line", "dm_flip_recall_dirty",
          "dm_maint_device":
      return 1'b1;
`endif
      default: return 1'b0;
    endcase
  endfunction

  task automatic dm_run_test(string name);
    case (name)
      "dm_host_traffic": test_dm_host_traffic();
      "dm_random_mixed": test_dm_random_mixed();
      "dm_flip_writes_in_flight": test_dm_flip_writes_in_flight();
      "dm_flip_cancel": test_dm_flip_cancel(1'b0);
      "dm_flip_cancel_trackers": test_dm_flip_cancel(1'b1);
      "dm_host_bias_partial_write": test_dm_host_bias_partial_write();
      "dm_writeback_host_read": test_dm_writeback_host_read();
      "dm_flip_d2h_starved": test_dm_flip_d2h_starved();
      "dm_mem_error": test_dm_mem_error();
      "dm_outside_window": test_dm_outside_window();
      "dm_core_reset_flip": test_dm_core_reset_flip();
      "dm_flip_rwd_starved": test_dm_flip_rwd_starved();
`ifndef AU_TB_SELFTEST
      "dm_device_rw": test_dm_device_rw();
      "dm_host_bias_no_alloc": test_dm_host_bias_no_alloc();
      "dm_host_dirty_line": test_dm_host_dirty_line();
      "dm_flip_recall_dirty": test_dm_flip_recall_dirty();
      "dm_maint_device": test_dm_maint_device();
`endif
      default: ;
    endcase
  endtask
