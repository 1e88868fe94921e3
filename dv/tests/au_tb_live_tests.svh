// Wait-bound tests, included in the harness

`ifndef AU_TB_SELFTEST
  // Walker limits, as instantiated in the design
  localparam int unsigned LiveHoldRetries = 4;
  localparam int unsigned LiveMaxSteps = 4;
  localparam int unsigned LiveRetryGap = 16;
  localparam int unsigned LiveStepTrip = 10;

  // Clean the whole cache while every port hammers one set with misses
  task automatic test_walk_busy_set();
    longint unsigned fill_base = 'h64_0000;
    longint unsigned hot_set = 3;
    longint unsigned hot_base = 'h68_0000 + hot_set;
    int hot_lines = 4 * int'(NumWays);
    int per_port = 160;
    int rtt = 100;
    int jitter = 20;
    longint unsigned host_max = longint'(rtt - jitter / 3 + jitter);
    longint unsigned before_hold = longint'(LiveHoldRetries * LiveMaxSteps *
                                            (LiveRetryGap + LiveStepTrip));
    longint unsigned bound = before_hold + 2 * (host_max + 50);
    bit [31:0] stats;
    longint unsigned longest;
    longint unsigned retries;
    host_knob("rtt", rtt);
    host_knob("jitter", jitter);

    note("dirty lines across the cache for the clean to write back");
    for (int k = 0; k < 64; k++) write_line(k % Ports, k % 16, fill_base + longint'(k) * 5);
    wait_quiet("writes");

    note($sformatf("every port hammers set %0d with %0d lines", hot_set, hot_lines));
    for (int i = 0; i < per_port; i++) begin
      for (int p = 0; p < Ports; p++) begin
        longint unsigned line_addr = hot_base + longint'(test_rng.below(hot_lines)) * NumSets;
        if (test_rng.percent(40)) begin
          write_line(p, int'(test_rng.below(16)), line_addr);
        end else begin
          read_line(p, int'(test_rng.below(16)), line_addr);
        end
      end
    end
    clocks(300);

    apb_write(reg_const("WALK_STATS"), reg_const("WALK_STATS_CLEAR"));
    maint_command("CLEAN", 1'b1, 0, 0);
    apb_read(reg_const("WALK_STATS"), stats);
    longest = stats & reg_const("WALK_STATS_LONGEST_WAIT_MASK");
    retries = (stats >> reg_const("WALK_STATS_BUSY_RETRIES_SHIFT")) &
        reg_const("WALK_STATS_BUSY_RETRIES_MASK");
    note($sformatf("WALK_STATS: %0d retries for a busy set", retries));
    note($sformatf("longest wait of a step: %0d cycles, bound %0d cycles", longest, bound));
    check(retries > 0, "no step met a reserved way");
    check(longest > 0, "no step wait was measured");
    check(longest <= bound, $sformatf("a step waited %0d cycles, more than the bound of %0d",
                                      longest, bound));
    wait_quiet("hammer");
  endtask

  // Snoop probe over the H2D request, D2H response and D2H data ports
  typedef struct {
    longint unsigned line;
    longint unsigned sent;
    longint unsigned response;
    longint unsigned data;
    longint unsigned finish;
  } live_snoop_t;

  bit live_snoop_on;
  live_snoop_t live_snoop_open[int unsigned];
  live_snoop_t live_snoop_ended[$];
  longint unsigned live_snoop_data;

  function automatic void live_snoop_start();
    live_snoop_open.delete();
    live_snoop_ended.delete();
    live_snoop_data = 0;
    live_snoop_on = 1'b1;
  endfunction

  // Time a snoop from its request to the later of its response and its data
  always @(negedge clk) begin
    if (rst_n && live_snoop_on) begin
      if (h2d_req_valid) begin
        automatic live_snoop_t entry = '{longint'(h2d_req.addr), cycle_count, 0, 0, 0};
        live_snoop_open[int'(h2d_req.uqid)] = entry;
      end
      if (d2h_data_valid && live_snoop_open.exists(int'(d2h_data.uqid))) begin
        automatic int unsigned uqid = int'(d2h_data.uqid);
        live_snoop_open[uqid].data = cycle_count;
        live_snoop_data++;
      end
      if (d2h_rsp_valid && live_snoop_open.exists(int'(d2h_rsp.uqid))) begin
        automatic int unsigned uqid = int'(d2h_rsp.uqid);
        live_snoop_open[uqid].response = cycle_count;
        if (!(d2h_rsp.opcode inside {RspSFwdM, RspIFwdM, RspVFwdV})) begin
          live_snoop_open[uqid].data = cycle_count;
        end
      end
      begin
        automatic int unsigned done[$];
        foreach (live_snoop_open[uqid]) begin
          if (live_snoop_open[uqid].response != 0 && live_snoop_open[uqid].data != 0) begin
            done.push_back(uqid);
          end
        end
        foreach (done[i]) begin
          automatic live_snoop_t entry = live_snoop_open[done[i]];
          entry.finish = cycle_count;
          live_snoop_ended.push_back(entry);
          live_snoop_open.delete(done[i]);
        end
      end
    end
  end

  // D2H data messages, GO-WritePulls and D2H data credits seen at the ports
  longint unsigned live_d2h_data_count;
  longint unsigned live_pull_count;
  longint unsigned live_data_credit_at;

  always @(negedge clk) begin
    if (rst_n) begin
      if (d2h_data_valid) live_d2h_data_count++;
      for (int lane = 0; lane < RspLanes; lane++) begin
        if (h2d_rsp_valid[lane] && h2d_rsp[lane].opcode == H2dGoWritePull) live_pull_count++;
      end
      if (d2h_data_credit && live_data_credit_at == 0) live_data_credit_at = cycle_count;
    end
  end

  // Snoops that meet the eviction buffer's snoop stage busy. SnpInv to a
  // group of DirtyEvicts are held at the host, ahead of the evictions. While
  // D2H data is starved, a clean of another group then pulls one more line
  // than the block holds D2H data credits, so the last pulled line stays in
  // the buffer's data port and the stage cannot read an entry. The snoops are
  // let go and queue for the stage until the window ends.
  task automatic test_snoop_evict_busy();
    longint unsigned first = 'hd8_0000;
    longint unsigned second = 'hd8_0100;
    int credits = int'(u_cxl.D2hDataCredits);
    int pulls = credits + 1;
    int lines = 4;
    longint unsigned window = 3000;
    longint unsigned per_snoop = 2 * SnoopLatencyTarget;
    longint unsigned hit_wait = 500;
    longint unsigned data_before;
    longint unsigned pulls_before;
    longint unsigned dirty_before;
    longint unsigned bogus_before;
    longint unsigned window_end;
    longint unsigned deadline;
    longint unsigned free_from;
    longint unsigned waited;
    int unsigned hits_before;
    int unsigned hits_done;
    live_snoop_t ended[$];
    bit clean_done;
    bit [511:0] values[];
    au_tb_axi_txn txn;
    void'($value$plusargs("busy_snoops=%d", lines));
    host_knob("rtt", 40);
    host_knob("jitter", 8);
    host_knob("snoop_delay", 0);

    note($sformatf("%0d dirty lines in a first group, %0d in a second", pulls, lines));
    values = new[lines];
    for (int k = 0; k < pulls; k++) write_line(0, k % 16, first + longint'(k));
    for (int k = 0; k < lines; k++) begin
      txn = write_bytes(0, 4 + k, second + longint'(k), '1);
      values[k] = apply_write('0, txn);
    end
    wait_quiet("dirty lines");

    // Evict the second group with a SnpInv held at the host ahead of each DirtyEvict
    note("second group evicted, a SnpInv held at the host ahead of each DirtyEvict");
    bogus_before = count_of("bogus_data");
    dirty_before = count_of("dirty_evict");
    u_cxl.set_starve("h2d_req", u_cxl.cycles(), 1_000_000);
    for (int k = 0; k < lines; k++) begin
      clear_response(second + longint'(k));
      au_host_inject_snoop(second + longint'(k), int'(SnpInv));
    end
    for (int k = 0; k < lines; k++) evict_by_set(second + longint'(k), 4 * k + 2);
    deadline = cycle_count + 20000;
    while ((count_of("dirty_evict") - dirty_before < longint'(lines) || !masters_idle() ||
            au_ref_outstanding() != 0) && cycle_count < deadline) begin
      @(posedge clk);
    end
    note($sformatf("%0d DirtyEvicts at the host, ports %s", count_of("dirty_evict") - dirty_before,
                   masters_idle() ? "idle" : "busy"));
    check(count_of("dirty_evict") - dirty_before == longint'(lines),
          "the second group's DirtyEvicts did not all reach the host");

    // Pull one more line than there are D2H data credits
    u_cxl.set_starve("d2h_data", u_cxl.cycles(), window);
    window_end = cycle_count + window;
    data_before = live_d2h_data_count;
    pulls_before = live_pull_count;
    deadline = cycle_count + window / 2;
    note($sformatf("D2H data starved for %0d cycles, first group cleaned", window));
    clean_done = 1'b0;
    fork
      begin
        maint_command("CLEAN", 1'b0, first, longint'(pulls));
        clean_done = 1'b1;
      end
    join_none
    while ((live_d2h_data_count - data_before < longint'(credits) ||
            live_pull_count - pulls_before < longint'(pulls)) && cycle_count < deadline) begin
      @(posedge clk);
    end
    clocks(20);
    note($sformatf("%0d GO-WritePulls, %0d data messages sent in the window",
                   live_pull_count - pulls_before, live_d2h_data_count - data_before));
    check(live_pull_count - pulls_before == longint'(pulls),
          "the first group's write-backs were not all pulled");
    check(live_d2h_data_count - data_before == longint'(credits),
          "the block sent a number of data messages other than its D2H data credits");

    // Let the snoops go while the stage cannot read
    note($sformatf("%0d SnpInv let go", lines));
    live_data_credit_at = 0;
    live_snoop_start();
    u_cxl.set_starve("h2d_req", 0, 0);
    clocks(100);
    note($sformatf("%0d snoops waiting, %0d answered", live_snoop_open.size(),
                   live_snoop_ended.size()));
    check(live_snoop_open.size() == lines && live_snoop_ended.size() == 0,
          "the snoops did not all wait for the stage");

    // Read hits on the snooped sets must not wait for D2H data
    hits_before = 0;
    for (int p = 0; p < Ports; p++) hits_before += reads_done[p];
    for (int k = 0; k < lines; k++) begin
      read_line(0, k, second + longint'(k) + longint'(2 * NumWays) * NumSets);
    end
    deadline = cycle_count + hit_wait;
    do begin
      @(posedge clk);
      hits_done = 0;
      for (int p = 0; p < Ports; p++) hits_done += reads_done[p];
      hits_done -= hits_before;
    end while (hits_done < lines && cycle_count < deadline);
    note($sformatf("%0d of %0d read hits on the snooped sets done, %0d cycles left in the window",
                   hits_done, lines, window_end > cycle_count ? window_end - cycle_count : 0));
    check(hits_done == lines && cycle_count < window_end, $sformatf(
          "read hits on the snooped sets not done within %0d cycles while D2H data was starved",
          hit_wait));

    // Wait for the answers
    while (live_snoop_ended.size() < lines && cycle_count < window_end + 2 * window) begin
      @(posedge clk);
    end
    live_snoop_on = 1'b0;
    wait_quiet("snoops and write-backs");
    while (!clean_done) @(posedge clk);

    // Time each snoop from the first D2H data credit after the window. The
    // snoop answered first waits only for that credit, and each later one
    // gets 48 cycles for every snoop answered before it.
    free_from = live_data_credit_at;
    ended = live_snoop_ended;
    waited = 0;
    foreach (ended[i]) begin
      if (ended[i].response >= free_from) waited++;
    end
    note($sformatf("%0d snoops answered with %0d data messages", ended.size(), live_snoop_data));
    note($sformatf("first D2H data credit after the window at cycle %0d, %0d responses after it",
                   free_from, waited));
    check(free_from != 0, "no D2H data credit came back after the window");
    check(ended.size() == lines, "a snoop was not answered");
    check(live_snoop_data == longint'(lines), "one data message for every snoop of a DirtyEvict");
    check(waited >= longint'(lines - 1), $sformatf(
          "only %0d responses waited for the eviction buffer's snoop stage", waited));
    foreach (ended[i]) begin
      longint unsigned after = ended[i].finish > free_from ? ended[i].finish - free_from : 0;
      longint unsigned bound = i == 0 ? per_snoop : longint'(i) * per_snoop;
      note($sformatf({"snoop of line %0h answered %0d of %0d: sent %0d, response %0d, data %0d,",
                      " %0d cycles after the credit, bound %0d"}, ended[i].line, i + 1, lines,
                     ended[i].sent, ended[i].response, ended[i].data, after, bound));
      check(after <= bound, $sformatf(
            "snoop answered %0d of %0d took %0d cycles after the credit, more than %0d", i + 1,
            lines, after, bound));
    end
    for (int k = 0; k < lines; k++) begin
      string what = $sformatf("SnpInv against a DirtyEvict behind the busy stage, line %0d", k);
      expect_response(second + longint'(k), RspIFwdM, what);
      expect_forwarded(second + longint'(k), values[k], {what, ", snoop data"});
      check(!snoop_fwd_poison.exists(second + longint'(k)) ||
            !snoop_fwd_poison[second + longint'(k)], {what, ": snoop data poisoned"});
    end
    expect_delta("bogus_data", bogus_before, longint'(lines));
  endtask

  // Cache-path memory probe over the master's ports
  bit live_mem_on;
  longint unsigned live_mem_first_b;
  longint unsigned live_mem_last_ar;
  longint unsigned live_mem_ar_count;

  always @(negedge clk) begin
    if (rst_n && live_mem_on) begin
      if (cache_bus.arvalid && cache_bus.arready) begin
        live_mem_last_ar = cycle_count;
        live_mem_ar_count++;
      end
      if (cache_bus.bvalid && cache_bus.bready && live_mem_first_b == 0) begin
        live_mem_first_b = cycle_count;
      end
    end
  end

  // Device-bias read misses allocated behind a read that waits for an
  // outstanding write of its line
  task automatic test_dm_read_behind_write();
    int granule = 6;
    int later = 8;
    int latency = 300;
    int margin = 100;
    longint unsigned writes;
    longint unsigned pushed;
    dm_window();
    dm_flip(granule, 1'b1);

    note("dirty device-bias line, then memory answers after a fixed latency");
    write_line(0, 0, dm_line(granule, 0), CacheWriteBack);
    wait_quiet("dirty line");
    u_cache_mem.min_latency = latency;
    u_cache_mem.max_latency = latency;

    note("a direct read writes the line back and waits for its B");
    writes = dm_count("cache_wr");
    live_mem_first_b = 0;
    live_mem_last_ar = 0;
    live_mem_ar_count = 0;
    read_line(0, 1, dm_line(granule, 0), CacheDirect);
    while (dm_count("cache_wr") == writes) @(posedge clk);
    live_mem_on = 1'b1;
    pushed = cycle_count;
    note($sformatf("%0d read misses of other device-bias lines", later));
    for (int i = 1; i <= later; i++) read_line(i % Ports, 1 + i, dm_line(granule, 16 + i));
    wait_quiet("reads");
    live_mem_on = 1'b0;

    note($sformatf("write B after %0d cycles, last read issued after %0d cycles, %0d reads",
                   live_mem_first_b - pushed, live_mem_last_ar - pushed, live_mem_ar_count));
    check(live_mem_first_b != 0, "no B of the write-back was seen");
    check(live_mem_ar_count >= longint'(later + 1), "a read miss did not reach memory");
    check(live_mem_last_ar <= live_mem_first_b + longint'(margin), $sformatf(
          "a read was issued %0d cycles after the write's B, more than %0d",
          live_mem_last_ar - live_mem_first_b, margin));
    u_cache_mem.min_latency = 4;
    u_cache_mem.max_latency = 60;
  endtask

  function automatic bit live_test_exists(string name);
    case (name)
      "walk_busy_set", "snoop_evict_busy", "dm_read_behind_write": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic live_run_test(string name);
    case (name)
      "walk_busy_set": test_walk_busy_set();
      "snoop_evict_busy": test_snoop_evict_busy();
      "dm_read_behind_write": test_dm_read_behind_write();
      default: ;
    endcase
  endtask
`else
  function automatic bit live_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic live_run_test(string name);
  endtask
`endif
