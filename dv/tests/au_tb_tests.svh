// Top-level test sequences, included in the harness

  string test_name;
  longint unsigned seed;
  longint unsigned watchdog_cycles;
  longint unsigned max_cycles;
  int unsigned soak_scale;
  int verbose;
  int expected_errors;
  bit test_done;
  bit feeding;
  au_tb_rng test_rng;
  au_tb_axi_gen gen;

  // Report progress with the cycle
  function automatic void note(string what);
    $display("[%0d] %s: %s", cycle_count, test_name, what);
  endfunction

  function automatic void check(bit condition, string what);
    if (!condition) au_ref_fail({test_name, ": ", what});
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit masters_idle();
    for (int p = 0; p < Ports; p++) begin
      if (!masters[p].idle()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit quiet();
    return masters_idle() && au_ref_outstanding() == 0 && host_busy() == 0;
  endfunction

  // Wait until every burst and host transaction has finished for a while
  task automatic wait_quiet(string what);
    int calm = 0;
    note({"waiting for ", what});
    while (calm < 32) begin
      @(posedge clk);
      calm = quiet() ? calm + 1 : 0;
    end
    note({what, " done"});
  endtask

  function automatic void set_backpressure(int unsigned valid_pct, int unsigned ready_pct);
    for (int p = 0; p < Ports; p++) begin
      masters[p].valid_pct = valid_pct;
      masters[p].ready_pct = ready_pct;
    end
  endfunction

  // Whole-line bursts
  function automatic void read_line(int port, int id, longint unsigned line_addr,
                                    bit [3:0] cache = CacheWriteBack);
    masters[port].push(gen.lines_burst(1'b0, 8'(id), line_addr, 1, cache));
  endfunction

  function automatic void write_line(int port, int id, longint unsigned line_addr,
                                     bit [3:0] cache = CacheWriteBack, bit full = 1'b1);
    au_tb_axi_txn txn = gen.lines_burst(1'b1, 8'(id), line_addr, 1, cache);
    if (!full) begin
      // Clear a random nonzero set of lanes in the first beat
      bit [63:0] keep = test_rng.next64() | 64'h1;
      txn.strb[0] &= keep;
      txn.strb[0][DataBytes-1] = 1'b0;
    end
    masters[port].push(txn);
  endfunction

  // Random mixed traffic on a set of ports
  task automatic random_traffic(int port_mask, int count, int unsigned write_pct);
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < Ports; p++) begin
        if (port_mask[p]) masters[p].push(gen.make(test_rng.percent(write_pct)));
      end
    end
  endtask

  function automatic longint unsigned count_of(string name);
    return host_count(name);
  endfunction

  // Expect a counter of the host model to move by an exact amount
  function automatic void expect_delta(string name, longint unsigned prior, longint unsigned delta);
`ifndef AU_TB_SELFTEST
    longint unsigned now = host_count(name);
    if (now - prior != delta) begin
      au_ref_fail($sformatf("%s: host counter %s moved by %0d, expected %0d", test_name, name,
                            now - prior, delta));
    end
`endif
  endfunction

  function automatic void expect_at_least(string name, longint unsigned prior,
                                          longint unsigned delta);
`ifndef AU_TB_SELFTEST
    longint unsigned now = host_count(name);
    if (now - prior < delta) begin
      au_ref_fail($sformatf("%s: host counter %s moved by %0d, expected at least %0d", test_name,
                            name, now - prior, delta));
    end
`endif
  endfunction

  // Requests of the block less those that random snoops of the second agent caused (a line
  // they took fetched again, or an upgrade of a line they left in S). Equal to count_of while
  // the agent is off.
  function automatic longint unsigned own_count(string name);
`ifndef AU_TB_SELFTEST
    return host_count(name) - host_count({"peer_", name});
`else
    return 0;
`endif
  endfunction

  function automatic void expect_own_delta(string name, longint unsigned prior,
                                           longint unsigned delta);
`ifndef AU_TB_SELFTEST
    longint unsigned now = own_count(name);
    if (now - prior != delta) begin
      au_ref_fail($sformatf("%s: host counter %s moved by %0d, expected %0d (%0d caused by the second agent so far)",
                            test_name, name, now - prior, delta,
                            host_count({"peer_", name})));
    end
`endif
  endfunction

  // What the random second agent did to one line, summed over lines (see au_host_line_count)
  function automatic longint lines_count(longint unsigned lines[$], string name);
    longint total = 0;
`ifndef AU_TB_SELFTEST
    foreach (lines[i]) total += au_host_line_count(lines[i], name);
`endif
    return total;
  endfunction

  // Evictions of a kind that random snoops took away from the given lines
  function automatic longint lost_evictions(longint unsigned lines[$], string kind);
    return lines_count(lines, kind == "dirty_evict" ? "dirty_lost" : "clean_lost");
  endfunction

  // Expect evictions of a kind to move by an amount, where an eviction of one of the lines that
  // a random snoop of the second agent took away counts as sent. lost_prior is lost_evictions
  // of the same lines when prior was read.
  function automatic void expect_evictions(string kind, longint unsigned prior, longint lost_prior,
                                           longint unsigned lines[$], longint unsigned delta,
                                           bit at_least = 1'b0, string lost_kind = "");
`ifndef AU_TB_SELFTEST
    longint lost = lost_evictions(lines, lost_kind == "" ? kind : lost_kind) - lost_prior;
    longint moved = longint'(host_count(kind) - prior) + lost;
    if (at_least ? moved < longint'(delta) : moved != longint'(delta)) begin
      au_ref_fail($sformatf("%s: host counter %s moved by %0d with %0d taken by the second agent, expected %s%0d",
                            test_name, kind, host_count(kind) - prior, lost,
                            at_least ? "at least " : "", delta));
    end
`endif
  endfunction

  // Image of a host-memory line once the harness has taken every write of the second agent to it.
  // The writes reach host memory in the channel model's clock process, which can run before the
  // harness takes the log in the same cycle.
  task automatic settled_image(longint unsigned line_addr, output bit [511:0] value);
`ifndef AU_TB_SELFTEST
    while (au_host_peer_log_pending(line_addr) != 0) @(posedge clk);
`endif
    value = image_line(line_addr);
  endtask

  // Keep the random second agent off a line whose state the test must find unchanged
  function automatic void peer_avoid(longint unsigned line_addr, bit avoid = 1'b1);
`ifndef AU_TB_SELFTEST
    au_host_peer_avoid(line_addr, int'(avoid));
`endif
  endfunction

  // Hold the core in reset with every peer model, then release it
  task automatic core_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    au_ref_core_reset(longint'(cycle_count));
    clocks(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Read back every written line with the direct policy, which writes it back
  task automatic drain_direct();
    int issued = 0;
    int lines = au_ref_line_count();
    set_backpressure(100, 100);
    for (int i = 0; i < lines; i++) begin
      if (au_ref_line_written(i)) begin
        read_line(issued % Ports, issued % 16, longint'(au_ref_line_addr(i)), CacheDirect);
        issued++;
      end
    end
    note($sformatf("draining %0d written lines", issued));
    wait_quiet("drain");
  endtask

  // Write back and drop every line, as software does before it reads host memory
  task automatic drain();
`ifdef AU_TB_SELFTEST
    drain_direct();
`else
    drain_maint();
`endif
  endtask

  // Stop the second agent before the image check. Its writes reach host memory in the channel
  // model's clock process, which can run after the harness has taken the write log in the same
  // cycle, so an image read in that cycle would hold a write the model has not seen yet.
  task automatic stop_peer();
`ifndef AU_TB_SELFTEST
    host_knob("peer", 0);
    wait_quiet("second agent");
    clocks(2);
`endif
  endtask

  // Compare the memory image with the model for every touched line
  function automatic void check_image();
    int lines = au_ref_line_count();
    int errors = 0;
    for (int i = 0; i < lines; i++) begin
      longint unsigned line_addr = longint'(au_ref_line_addr(i));
      errors += au_ref_check_image(longint'(line_addr), image_line(line_addr));
    end
    note($sformatf("memory image checked on %0d lines, %0d errors", lines, errors));
  endfunction

  function automatic void check_counts();
    for (int p = 0; p < Ports; p++) begin
      check(reads_done[p] == reads_accepted[p], $sformatf(
            "port %0d: %0d reads accepted, %0d answered", p, reads_accepted[p], reads_done[p]));
      check(writes_done[p] == writes_accepted[p], $sformatf(
            "port %0d: %0d writes accepted, %0d answered", p, writes_accepted[p], writes_done[p]));
    end
  endfunction

  task automatic finish_test();
    int ref_errors;
    int host_errors;
    dm_flush_host();
    wait_quiet("traffic");
`ifndef AU_TB_SELFTEST
    if (count_of("snoop") != 0) begin
      note($sformatf("%0d snoops: %0d met work in flight on their line, %0d came between a GO and its data",
                     count_of("snoop"), snoop_conflicts, snoops_between_go_and_data));
    end
`endif
    check_counts();
    drain();
    check_counts();
    stop_peer();
    check_image();
    host_errors = host_final();
    au_ref_summary();
    ref_errors = au_ref_errors() - expected_errors;
    test_done = 1'b1;
    if (ref_errors == 0 && host_errors == 0) begin
      $display("TEST %s PASSED (seed %0d, %0d cycles)", test_name, seed, cycle_count);
      $finish;
    end else begin
      $display("TEST %s FAILED (seed %0d): %0d scoreboard errors, %0d host errors", test_name,
               seed, ref_errors, host_errors);
      $fatal(1, "test failed");
    end
  endtask

  // Hang and run-time limits
  always @(posedge clk) begin
    if (!test_done && rst_n && (au_ref_outstanding() != 0 || !masters_idle()) &&
        cycle_count - last_progress > watchdog_cycles) begin
      $display("TEST %s FAILED (seed %0d): no response for %0d cycles, %0d bursts outstanding",
               test_name, seed, watchdog_cycles, au_ref_outstanding());
      au_ref_summary();
      $fatal(1, "watchdog");
    end
    if (!test_done && cycle_count > max_cycles) begin
      $display("TEST %s FAILED (seed %0d): cycle limit %0d reached", test_name, seed, max_cycles);
      $fatal(1, "cycle limit");
    end
    if (!rst_n) last_progress = cycle_count;
`ifndef AU_TB_SELFTEST
    // Every snoop answered in bounded time
    foreach (snoop_on_line[line]) begin
      if (!test_done && cycle_count - snoop_track[snoop_on_line[line]].sent > watchdog_cycles) begin
        $display("TEST %s FAILED (seed %0d): snoop of line %h unanswered for %0d cycles",
                 test_name, seed, line, watchdog_cycles);
        $fatal(1, "snoop watchdog");
      end
    end
`endif
  end

`ifndef AU_TB_SELFTEST
  `include "au_tb_regs_tests.svh"
  `include "au_tb_maint_tests.svh"
`endif

  // Directed hits and misses on one port
  task automatic test_directed_read_write();
    longint unsigned base = 'h4_0000;
    longint unsigned prior;
    longint unsigned requests;

    note("read miss, then read hit");
    prior = count_of("rd_shared");
    read_line(0, 1, base);
    wait_quiet("read miss");
    expect_delta("rd_shared", prior, 1);
    requests = own_count("d2h_req");
    read_line(0, 1, base);
    wait_quiet("read hit");
    expect_own_delta("d2h_req", requests, 0);

    note("partial write hit, then read");
    requests = own_count("d2h_req");
    write_line(0, 2, base, CacheWriteBack, 1'b0);
    wait_quiet("write hit");
    read_line(0, 3, base);
    wait_quiet("read after write");
    expect_own_delta("d2h_req", requests, 0);

    note("full-line write miss");
    prior = count_of("rd_own_no_data");
    write_line(0, 4, base + 1);
    wait_quiet("full write miss");
    expect_delta("rd_own_no_data", prior, 1);
    read_line(0, 4, base + 1);

    note("partial write miss");
    prior = count_of("rd_own");
    write_line(0, 5, base + 2, CacheWriteBack, 1'b0);
    wait_quiet("partial write miss");
    expect_delta("rd_own", prior, 1);
    read_line(0, 5, base + 2);

`ifndef AU_TB_SELFTEST
    note("read and write above the physical address range");
    requests = own_count("d2h_req");
    read_line(0, 6, longint'(1) << 46);
    write_line(0, 6, (longint'(1) << 46) + 1);
    read_line(0, 6, base);
    wait_quiet("DECERR bursts");
    expect_own_delta("d2h_req", requests, 0);
`endif

    note("narrow and wrapping bursts over the same lines");
    gen.base_line = base;
    gen.lines = 3;
    gen.max_len = 4;
    gen.streaming_pct = 0;
    gen.direct_pct = 0;
    gen.narrow_pct = 60;
    gen.wrap_pct = 30;
    random_traffic(1, 40, 30);
  endtask

  // Random traffic on one port or all ports
  task automatic test_random(int port_mask, int count, int unsigned lines);
    gen.base_line = 'h10_0000;
    gen.lines = lines;
    gen.id_count = 16;
    gen.max_len = 16;
    set_backpressure(70, 70);
    note($sformatf("%0d bursts per port over %0d lines", count * soak_scale, lines));
    random_traffic(port_mask, count * int'(soak_scale), 50);
  endtask

  // Second caching agent at a rate that makes its snoops meet misses, merges and evictions
  function automatic void peer_on(int rate = 60);
    host_knob("peer", 1);
    host_knob("peer_rate", rate);
    host_knob("snoop_any_pct", 20);
    host_knob("go_release_pct", 30);
    host_knob("grant_s_pct", 30);
    host_knob("snoop_delay", 4);
    note($sformatf("second caching agent on, %0d per mille of cycles", rate));
  endfunction

  `include "au_tb_snoop_tests.svh"

  // Random traffic drained by direct reads, before the maintenance drain of every test
  task automatic test_drain_direct();
    test_random((1 << Ports) - 1, 200, 96);
    wait_quiet("traffic");
    drain_direct();
    check_counts();
    stop_peer();
    check_image();
  endtask

  // Secondaries merging into one miss
  task automatic test_merge();
    longint unsigned line_addr = 'h20_0000;
    longint unsigned prior = count_of("d2h_req");
    host_knob("rtt", 400);
    note("one read miss and eight reads behind it");
    for (int i = 0; i <= 8; i++) read_line(0, i, line_addr);
    wait_quiet("merged reads");
    expect_delta("d2h_req", prior, 1);

    note("read miss with writes and reads merged");
    prior = count_of("d2h_req");
    read_line(0, 0, line_addr + 1);
    for (int i = 1; i <= 8; i++) begin
      if (i % 2 == 1) write_line(0, i, line_addr + 1, CacheWriteBack, 1'b0);
      else read_line(0, i, line_addr + 1);
    end
    wait_quiet("merged writes");
    expect_delta("d2h_req", prior, 1);

    note("more operations than one miss can merge");
    for (int i = 0; i < 24; i++) begin
      if (i % 3 == 2) write_line(i % Ports, i, line_addr + 2, CacheWriteBack, 1'b0);
      else read_line(i % Ports, i, line_addr + 2);
    end
  endtask

  // Write hit on an S line and in-place upgrade of a read miss
  task automatic test_upgrade();
    longint unsigned line_addr = 'h30_0000;
    longint unsigned prior;
    host_knob("grant_s_pct", 100);

    note("read miss granted S, then partial write");
    read_line(0, 1, line_addr);
    wait_quiet("read granted S");
    prior = count_of("rd_own");
    write_line(0, 2, line_addr, CacheWriteBack, 1'b0);
    wait_quiet("upgrade");
    expect_delta("rd_own", prior, 1);
    read_line(0, 3, line_addr);

    note("read miss granted S, then full write");
    read_line(0, 1, line_addr + 1);
    wait_quiet("read granted S");
    prior = count_of("rd_own_no_data");
    write_line(0, 2, line_addr + 1);
    wait_quiet("full-line upgrade");
    expect_delta("rd_own_no_data", prior, 1);
    read_line(0, 3, line_addr + 1);

    note("read miss with a merged write upgrades in place");
    host_knob("rtt", 300);
    prior = count_of("d2h_req");
    read_line(0, 1, line_addr + 2);
    // Give the read its miss first, because a port may order a read and a write either way
    repeat (16) @(posedge clk);
    write_line(0, 2, line_addr + 2, CacheWriteBack, 1'b0);
    read_line(0, 3, line_addr + 2);
    wait_quiet("in-place upgrade");
    expect_delta("d2h_req", prior, 2);
  endtask

  // Clean and dirty victims, and a dropped write-pull
  task automatic test_evictions();
    longint unsigned base = 'h40_0000;
    longint unsigned clean = count_of("clean_evict_no_data");
    longint unsigned dirty = count_of("dirty_evict");
    longint unsigned drop = count_of("go_pull_drop");
    longint unsigned clean_lines[$];
    longint unsigned dirty_lines[$];
    longint unsigned dropped_line[$] = '{base + 2};
    longint clean_lost;
    longint dirty_lost;
    longint dropped_lost;
    int extra = 4;
    for (int k = 0; k < NumWays + extra; k++) begin
      clean_lines.push_back(base + longint'(k) * NumSets);
      dirty_lines.push_back(base + 1 + longint'(k) * NumSets);
    end
    clean_lost = lost_evictions(clean_lines, "clean_evict_no_data");
    dirty_lost = lost_evictions(dirty_lines, "dirty_evict");

    // Lines one set apart are assumed to share a set (low line-address bits index the set)
    note("clean victims from reads of one set");
    for (int k = 0; k < NumWays + extra; k++) read_line(0, k % 16, clean_lines[k]);
    wait_quiet("clean victims");
    expect_evictions("clean_evict_no_data", clean, clean_lost, clean_lines, extra, 1'b1);

    note("dirty victims from writes of one set");
    for (int k = 0; k < NumWays + extra; k++) begin
      write_line(0, k % 16, dirty_lines[k], CacheWriteBack, 1'b0);
    end
    wait_quiet("dirty victims");
    expect_evictions("dirty_evict", dirty, dirty_lost, dirty_lines, extra, 1'b1);

    note("dirty victim answered with GO-WritePullDrop");
    dropped_lost = lost_evictions(dropped_line, "dirty_evict");
    write_line(0, 1, base + 2);
    wait_quiet("dirty line");
`ifndef AU_TB_SELFTEST
    au_host_inject_pull_drop(base + 2);
`endif
    au_ref_forget_line(longint'(base + 2));
    for (int k = 1; k <= NumWays; k++) read_line(0, k % 16, base + 2 + longint'(k) * NumSets);
    wait_quiet("dropped victim");
    // A random snoop that took the dirty line leaves no DirtyEvict to drop
    expect_evictions("go_pull_drop", drop, dropped_lost, dropped_line, 1, 1'b1, "dirty_evict");
    read_line(0, 3, base + 2);
  endtask

  // Streaming and device-memory-direct accesses
  task automatic test_stream_direct();
    longint unsigned base = 'h50_0000;
    longint unsigned prior;
    longint unsigned evicts;

    note("streaming read miss, twice");
    prior = count_of("rd_curr");
    read_line(0, 1, base, CacheStreaming);
    wait_quiet("streaming read");
    read_line(0, 1, base, CacheStreaming);
    wait_quiet("streaming read again");
    expect_delta("rd_curr", prior, 2);

    note("streaming full-line write miss");
    prior = count_of("itom_wr");
    write_line(0, 2, base + 1, CacheStreaming);
    wait_quiet("ItoMWr");
    expect_delta("itom_wr", prior, 1);

    note("streaming partial write miss");
    prior = count_of("rd_own");
    evicts = count_of("dirty_evict");
    write_line(0, 3, base + 2, CacheStreaming, 1'b0);
    wait_quiet("RdOwn and DirtyEvict");
    expect_delta("rd_own", prior, 1);
    expect_delta("dirty_evict", evicts, 1);

    note("direct read of a dirty cached line");
    write_line(0, 4, base + 3, CacheWriteBack, 1'b0);
    wait_quiet("dirty line");
    prior = count_of("rd_curr");
    evicts = count_of("dirty_evict");
    read_line(0, 4, base + 3, CacheDirect);
    wait_quiet("direct read");
    expect_delta("dirty_evict", evicts, 1);
    expect_delta("rd_curr", prior, 1);

    note("direct full and partial writes");
    write_line(0, 5, base + 4, CacheDirect);
    write_line(0, 6, base + 5, CacheDirect, 1'b0);
    wait_quiet("direct writes");
    read_line(0, 7, base + 4, CacheStreaming);
    read_line(0, 7, base + 5, CacheWriteBack);
  endtask

  // GOs that do not fit their read, with the data sent from three cycles before
  // to two cycles after the GO. A read gets SLVERR or its data, and the line
  // is never left installed.
  task automatic test_go_mismatch_data();
    localparam int Lines = 36;
    longint unsigned base = 'h61_0000;
    longint unsigned requests;
`ifndef AU_TB_SELFTEST
    int unsigned cls = reg_const("CLASS_PROTOCOL");
    bit [31:0] logged;
    error_log_start(cls);
`endif
    note($sformatf("%0d read misses answered with a GO that does not fit", Lines));
    for (int line = 0; line < Lines; line++) begin
`ifndef AU_TB_SELFTEST
      au_host_inject_go_mismatch(base + longint'(line), line % 6 - 2);
      au_ref_expect_error(longint'(base + longint'(line)), 1, 0);
`endif
      read_line(0, line % 16, base + longint'(line));
    end
    wait_quiet("reads with mismatched GOs");
`ifndef AU_TB_SELFTEST
    apb_read(reg_const("ERR_COUNT_BASE") + 4 * cls, logged);
    note($sformatf("%0d protocol errors logged", logged));
    check(logged >= Lines, $sformatf("%0d protocol errors logged for %0d mismatched GOs", logged,
                                     Lines));
`endif

    note("the same lines again, each a new miss");
`ifndef AU_TB_SELFTEST
    for (int line = 0; line < Lines; line++) au_ref_expect_error(longint'(base + longint'(line)), 0, 0);
`endif
    requests = count_of("d2h_req");
    for (int line = 0; line < Lines; line++) read_line(0, line % 16, base + longint'(line));
    wait_quiet("second reads");
    expect_delta("d2h_req", requests, Lines);
  endtask

  // GO-Err on a miss and on an upgrade with merged reads
  task automatic test_go_err();
    longint unsigned base = 'h60_0000;
    longint unsigned requests;

    note("GO-Err on a read miss");
`ifndef AU_TB_SELFTEST
    au_host_inject_go_err(base);
    au_ref_expect_error(longint'(base), 0, 1);
`endif
    read_line(0, 1, base);
    wait_quiet("failed read");
    read_line(0, 1, base);

    note("GO-Err on a write miss");
`ifndef AU_TB_SELFTEST
    au_host_inject_go_err(base + 1);
    au_ref_expect_error(longint'(base + 1), 1, 0);
`endif
    write_line(0, 2, base + 1, CacheWriteBack, 1'b0);
    wait_quiet("failed write");
`ifndef AU_TB_SELFTEST
    check(au_ref_error_count(longint'(base + 1)) == 1, "write miss with GO-Err did not get SLVERR");
    au_ref_expect_error(longint'(base + 1), 0, 0);
`endif
    read_line(0, 2, base + 1);

    note("GO-Err on an upgrade with merged reads");
    host_knob("grant_s_pct", 100);
    read_line(0, 3, base + 2);
    wait_quiet("line in S");
`ifndef AU_TB_SELFTEST
    au_host_inject_go_err(base + 2);
    au_ref_expect_error(longint'(base + 2), 1, 0);
`endif
    write_line(0, 4, base + 2, CacheWriteBack, 1'b0);
    read_line(0, 5, base + 2);
    read_line(0, 6, base + 2);
    wait_quiet("failed upgrade");
`ifndef AU_TB_SELFTEST
    check(au_ref_error_count(longint'(base + 2)) >= 1, "upgrade with GO-Err did not get SLVERR");
    au_ref_expect_error(longint'(base + 2), 0, 0);
`endif
    requests = count_of("d2h_req");
    read_line(0, 7, base + 2);
    wait_quiet("read of the S line");
    expect_delta("d2h_req", requests, 0);
  endtask

  // Poisoned fill data
  task automatic test_poison();
    longint unsigned base = 'h70_0000;
    note("poisoned fill of a read miss");
`ifndef AU_TB_SELFTEST
    au_host_inject_poison(base);
    au_ref_expect_error(longint'(base), 1, 1);
`endif
    read_line(0, 1, base);
    wait_quiet("poisoned read");
    read_line(0, 2, base + 1);
  endtask

  // Every MSHR busy, a hot line under eviction, nothing lost
  task automatic test_replay_pressure();
    longint unsigned hot = 'h80_0000;
    host_knob("rtt", 400);
    note($sformatf("%0d read misses with a hot line", 2 * NumMshrs));
    for (int i = 0; i < 2 * NumMshrs; i++) begin
      read_line(i % Ports, i % 32, hot + 1 + longint'(i) * 7);
      if (i % 8 == 0) write_line(i % Ports, 40 + i % 8, hot, CacheWriteBack, 1'b0);
      if (i % 8 == 4) read_line(i % Ports, 50, hot);
      if (i % 16 == 8) read_line(i % Ports, 51, hot + longint'(i / 16 + 1) * NumSets);
    end
  endtask

  // Core reset in mid-traffic, then an access presented from the release on
  task automatic test_core_reset();
    longint unsigned released;
    longint unsigned line_addr = 'h90_0000;
    test_random((1 << Ports) - 1, 200, 64);
    clocks(600);
    note("core reset in mid-traffic");
    core_reset(16);
    released = cycle_count;
    clear_stats();
    read_line(0, 1, line_addr);
    write_line(Ports - 1, 2, line_addr + 1, CacheWriteBack, 1'b0);
    while (reads_accepted[0] == 0) @(posedge clk);
    note($sformatf("first read accepted %0d cycles after the release", cycle_count - released));
    check(cycle_count - released <= longint'(NumSets) + 8,
          "first access after reset waited longer than the reset sequence");
    wait_quiet("first accesses");
    test_random((1 << Ports) - 1, 100, 64);
  endtask

  // One credit channel starved while hits keep flowing
  task automatic test_starve_credit();
    longint unsigned base = 'hc0_0000;
    longint unsigned window = 4000;
    longint unsigned start_cycle;
    longint unsigned warm_lines[$];
    longint taken;
    int hits_before;
    for (int i = 0; i < 16; i++) warm_lines.push_back(base + longint'(i));
    taken = lines_count(warm_lines, "peer_took");
    for (int i = 0; i < 16; i++) read_line(i % Ports, i, warm_lines[i]);
    wait_quiet("warm lines");
    start_cycle = cycle_count;
`ifndef AU_TB_SELFTEST
    u_cxl.set_starve("d2h_req", u_cxl.cycles(), window);
`endif
    note($sformatf("D2H request credits starved for %0d cycles", window));

    // Misses stall behind the starved channel, inside the MSHRs, while hits must complete
    for (int i = 0; i < (NumMshrs < 32 ? int'(NumMshrs / 2) : 16); i++) begin
      read_line(i % Ports, 16 + i, base + 'h100 + longint'(i));
    end
    clocks(50);
    hits_before = 0;
    for (int p = 0; p < Ports; p++) hits_before += reads_done[p];
    for (int i = 0; i < 16; i++) read_line(i % Ports, 32 + i, base + longint'(i));
    clocks(400);
    begin
      int hits_after = 0;
      for (int p = 0; p < Ports; p++) hits_after += reads_done[p];
      // A warm line that a random snoop took is read as a miss, which waits for a credit
      taken = lines_count(warm_lines, "peer_took") - taken;
      note($sformatf("%0d reads completed while the channel was starved, %0d warm lines taken by the second agent",
                     hits_after - hits_before, taken));
      check(hits_after - hits_before >= 16 - taken, "read hits waited behind a starved request channel");
    end
    check(cycle_count - start_cycle < window, "starvation window ended before the hits were checked");
  endtask

  // Scoreboard self-check: a corrupted memory line must be reported
  task automatic test_catch_corruption();
    longint unsigned line_addr = 'ha0_0000;
    bit [511:0] value;
    int prior;
    au_ref_init_line(longint'(line_addr), value);
    value[7:0] = ~value[7:0];
`ifdef AU_TB_SELFTEST
    mem_store[longint'(line_addr)] = value;
`else
    au_host_write_line(line_addr, value);
`endif
    prior = au_ref_errors();
    read_line(0, 1, line_addr);
    wait_quiet("read of the corrupted line");
    check(au_ref_errors() > prior, "corrupted line was not reported");
    expected_errors = au_ref_errors() - prior;
    // The image check would flag the same byte again
    au_ref_forget_line(longint'(line_addr));
    note($sformatf("scoreboard reported %0d expected errors", expected_errors));
  endtask

  // Random-address read-miss throughput
  task automatic test_perf_read_miss(int port_mask);
    longint unsigned start_cycle;
    longint unsigned start_done;
    longint unsigned done;
    // Warm up past the capacity of the cache, so that every fill in the window evicts a victim
    int warmup = int'(NumSets * NumWays) + 3000;
    int window = 6000;
    int target_milli = LargeBuild ? 900 : SmallBuild ? 450 : 0;
    int rate_milli;
    void'($value$plusargs("target_milli=%d", target_milli));
    host_knob("rtt", LargeBuild ? 180 : 112);
    set_backpressure(100, 100);
    note("random-address full-line read misses");
    feeding = 1'b1;
    fork
      begin
        while (feeding) begin
          for (int p = 0; p < Ports; p++) begin
            if (port_mask[p] && masters[p].ar_queue.size() < 8) begin
              longint unsigned line_addr = (test_rng.next64() >> 20) & 64'h3f_ffff_ffff;
              read_line(p, int'(test_rng.below(64)), line_addr);
            end
          end
          @(posedge clk);
        end
      end
    join_none
    clocks(warmup);
    start_cycle = cycle_count;
    start_done = 0;
    for (int p = 0; p < Ports; p++) start_done += reads_done[p];
    clocks(window);
    done = 0;
    for (int p = 0; p < Ports; p++) done += reads_done[p];
    feeding = 1'b0;
    rate_milli = int'((done - start_done) * 1000 / (cycle_count - start_cycle));
    note($sformatf("window of %0d cycles after %0d cycles of warm-up: %0d clean and %0d dirty evictions so far",
                   window, warmup, count_of("clean_evict_no_data"), count_of("dirty_evict")));
    note($sformatf("MEASURED read-miss throughput %0d.%03d lines per cycle (target %0d.%03d)",
                   rate_milli / 1000, rate_milli % 1000, target_milli / 1000, target_milli % 1000));
    check(rate_milli >= target_milli, "read-miss throughput below the target");
  endtask

  // Unloaded read-hit latency from AR to the first R beat
  task automatic test_perf_read_hit();
    longint unsigned line_addr = 'hb0_0000;
    longint unsigned requests;
    int unsigned worst = 0;
    int hits = 0;
    set_backpressure(100, 100);
    for (int i = 0; i < 8; i++) read_line(0, i, line_addr + longint'(i));
    wait_quiet("fills");
    requests = own_count("d2h_req");
    for (int i = 0; i < 8; i++) begin
      // A read of a line that a random snoop took is a miss and is not timed
      longint unsigned caused = host_count("peer_d2h_req");
      read_line(0, i, line_addr + longint'(i));
      wait_quiet("read hit");
      if (host_count("peer_d2h_req") == caused) begin
        hits++;
        if (last_read_latency[0] > worst) worst = last_read_latency[0];
      end
    end
    expect_own_delta("d2h_req", requests, 0);
    note($sformatf("MEASURED read-hit latency %0d cycles from AR to first R over %0d hits (target 12)",
                   worst, hits));
    check(hits > 0, "no read hit was timed");
    check(worst <= 12, "read-hit latency above 12 cycles");
  endtask

  initial begin
    rst_n = 1'b0;
    presetn = 1'b0;
    test_done = 1'b0;
    expected_errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed_read_write";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 20000;
    if (!$value$plusargs("soak=%d", soak_scale) || soak_scale == 0) soak_scale = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000 * soak_scale;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    au_ref_init(longint'(seed), DataBytes, verbose);
    clear_stats();
    test_rng = new(seed ^ 64'h5eed_0000_0000_0001);
    gen = new(test_rng, DataBytes);
    @(posedge clk);
    for (int p = 0; p < Ports; p++) masters[p] = new(port_vif[p], p, DataBytes, seed * 16 + p);
    clocks(8);
    @(negedge clk);
    rst_n = 1'b1;
    presetn = 1'b1;
    note($sformatf("start, seed %0d, %0d ports of %0d bytes", seed, Ports, DataBytes));

    case (test_name)
      "directed_read_write": test_directed_read_write();
      // Run the second caching agent at a light rate here, and harder in the snoop variants
      "random_one_port": begin
`ifndef AU_TB_SELFTEST
        peer_on(20);
`endif
        test_random(1, 400, 48);
      end
      "random_all_ports": begin
`ifndef AU_TB_SELFTEST
        peer_on(20);
`endif
        test_random((1 << Ports) - 1, 300, 96);
      end
      "drain_direct": test_drain_direct();
      "merge_secondaries": test_merge();
      "upgrade": test_upgrade();
      "evictions": test_evictions();
      "stream_direct": test_stream_direct();
      "go_err": test_go_err();
      "go_mismatch_data": test_go_mismatch_data();
      "poison_fill": test_poison();
      "replay_pressure": test_replay_pressure();
      "core_reset": test_core_reset();
      "catch_corruption": test_catch_corruption();
      "starve_credit": test_starve_credit();
      "perf_read_miss_all_ports": test_perf_read_miss((1 << Ports) - 1);
      "perf_read_miss_one_port": test_perf_read_miss(1);
      "perf_read_hit_latency": test_perf_read_hit();
`ifndef AU_TB_SELFTEST
      "random_snoop_one_port": begin
        peer_on();
        test_random(1, 400, 48);
      end
      "random_snoop_all_ports": begin
        peer_on();
        test_random((1 << Ports) - 1, 300, 96);
      end
      "snoop_states": test_snoop_states();
      "snoop_pending_miss": test_snoop_pending_miss();
      "snoop_dirty_evict": test_snoop_dirty_evict();
      "snoop_merged_writes": test_snoop_merged_writes();
      "snoop_upgrade": test_snoop_upgrade();
      "snoop_itomwr": test_snoop_itomwr();
      "snoop_bank_queue": test_snoop_bank_queue();
      "snoop_go_err": test_snoop_go_err();
      "snoop_poison": test_snoop_poison();
      "snoop_fill_wait": test_snoop_fill_wait();
      "snoop_cur_dirty": test_snoop_cur_dirty();
      "starve_d2h_req": test_starve_channel("d2h_req");
      "starve_d2h_rsp": test_starve_channel("d2h_rsp");
      "starve_d2h_data": test_starve_channel("d2h_data");
      "starve_h2d_rsp": test_starve_channel("h2d_rsp");
      "starve_h2d_data": test_starve_channel("h2d_data");
      "core_reset_snoop": test_core_reset_snoop();
      "perf_snoop_latency": test_perf_snoop_latency();
`endif
      default: begin
        bit found = 1'b0;
`ifndef AU_TB_SELFTEST
        run_regs_test(test_name, found);
        if (!found) run_maint_test(test_name, found);
`endif
        if (!found && dm_test_exists(test_name)) begin
          dm_run_test(test_name);
          found = 1'b1;
        end
        if (!found && pipe_test_exists(test_name)) begin
          pipe_run_test(test_name);
          found = 1'b1;
        end
        if (!found && live_test_exists(test_name)) begin
          live_run_test(test_name);
          found = 1'b1;
        end
`ifndef AU_TB_SELFTEST
        if (!found && cov_test_exists(test_name)) begin
          cov_run_test(test_name);
          found = 1'b1;
        end
        if (!found && cover_test_exists(test_name)) begin
          cover_run_test(test_name);
          found = 1'b1;
        end
`endif
        if (!found && corner_test_exists(test_name)) begin
          corner_run_test(test_name);
          found = 1'b1;
        end
        if (!found && dm_corner_test_exists(test_name)) begin
          dm_corner_run_test(test_name);
          found = 1'b1;
        end
        if (!found && load_test_exists(test_name)) begin
          load_run_test(test_name);
          found = 1'b1;
        end
        if (!found && flip_test_exists(test_name)) begin
          flip_run_test(test_name);
          found = 1'b1;
        end
        if (!found && flip_hang_test_exists(test_name)) begin
          flip_hang_run_test(test_name);
          found = 1'b1;
        end
        if (!found && dm_host_test_exists(test_name)) begin
          dm_host_run_test(test_name);
          found = 1'b1;
        end
        if (!found && walk_test_exists(test_name)) begin
          walk_run_test(test_name);
          found = 1'b1;
        end
        if (!found && maint_wait_test_exists(test_name)) begin
          maint_wait_run_test(test_name);
          found = 1'b1;
        end
        if (!found) begin
          $display("TEST %s FAILED: unknown test", test_name);
          $fatal(1, "unknown test");
        end
      end
    endcase
    finish_test();
  end
