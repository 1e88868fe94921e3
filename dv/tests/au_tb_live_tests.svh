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
  bit live_snoop_on;
  longint unsigned live_snoop_sent[int unsigned];
  bit live_snoop_rsp_seen[int unsigned];
  bit live_snoop_data_seen[int unsigned];
  bit live_snoop_with_data[int unsigned];
  longint unsigned live_snoop_free_from;
  longint unsigned live_snoop_worst;
  longint unsigned live_snoop_worst_after;
  longint unsigned live_snoop_answered;
  longint unsigned live_snoop_data;

  // Time a snoop from its request to the later of its response and its data
  function automatic void live_snoop_done(int unsigned uqid);
    longint unsigned sent = live_snoop_sent[uqid];
    longint unsigned from = sent > live_snoop_free_from ? sent : live_snoop_free_from;
    if (cycle_count - sent > live_snoop_worst) live_snoop_worst = cycle_count - sent;
    if (cycle_count > from && cycle_count - from > live_snoop_worst_after) begin
      live_snoop_worst_after = cycle_count - from;
    end
    live_snoop_answered++;
    live_snoop_sent.delete(uqid);
    live_snoop_rsp_seen.delete(uqid);
    live_snoop_data_seen.delete(uqid);
    live_snoop_with_data.delete(uqid);
  endfunction

  always @(negedge clk) begin
    if (rst_n && live_snoop_on) begin
      if (h2d_req_valid) begin
        automatic int unsigned uqid = int'(h2d_req.uqid);
        live_snoop_sent[uqid] = cycle_count;
        live_snoop_rsp_seen[uqid] = 1'b0;
        live_snoop_data_seen[uqid] = 1'b0;
        live_snoop_with_data[uqid] = 1'b0;
      end
      if (d2h_data_valid && live_snoop_sent.exists(int'(d2h_data.uqid))) begin
        automatic int unsigned uqid = int'(d2h_data.uqid);
        live_snoop_data_seen[uqid] = 1'b1;
        live_snoop_data++;
        if (live_snoop_rsp_seen[uqid]) live_snoop_done(uqid);
      end
      if (d2h_rsp_valid && live_snoop_sent.exists(int'(d2h_rsp.uqid))) begin
        automatic int unsigned uqid = int'(d2h_rsp.uqid);
        live_snoop_rsp_seen[uqid] = 1'b1;
        live_snoop_with_data[uqid] = d2h_rsp.opcode inside {RspSFwdM, RspIFwdM, RspVFwdV};
        if (!live_snoop_with_data[uqid] || live_snoop_data_seen[uqid]) live_snoop_done(uqid);
      end
    end
  end

  // Snoops that meet the eviction buffer's snoop stage busy. D2H data is
  // starved, and the write-back data of a first group of DirtyEvicts uses
  // up every D2H data credit, so the data of snoops to a second group, whose
  // GOs are far off, waits for the stage until the window ends.
  longint unsigned live_d2h_data_count;

  always @(negedge clk) begin
    if (rst_n && d2h_data_valid) live_d2h_data_count++;
  end

  task automatic test_snoop_evict_busy();
    longint unsigned first = 'hd8_0000;
    longint unsigned second = 'hd8_0100;
    int credits = int'(u_cxl.D2hDataCredits);
    int lines = 4;
    longint unsigned window = 4000;
    longint unsigned per_snoop = 2 * SnoopLatencyTarget;
    longint unsigned data_before;
    longint unsigned deadline;
    host_knob("rtt", 100);
    host_knob("snoop_delay", 0);

    note($sformatf("%0d dirty lines in a first group, %0d in a second", credits, lines));
    for (int k = 0; k < credits; k++) write_line(0, k % 16, first + longint'(k));
    for (int k = 0; k < lines; k++) write_line(0, 4 + k, second + longint'(k));
    wait_quiet("dirty lines");

    // Use up the data credits with the first group's write-back data
    u_cxl.set_starve("d2h_data", u_cxl.cycles(), window);
    live_snoop_free_from = cycle_count + window;
    data_before = live_d2h_data_count;
    deadline = cycle_count + window / 2;
    note($sformatf("D2H data starved for %0d cycles, first group evicted", window));
    for (int k = 0; k < credits; k++) evict_by_set(first + longint'(k), 4 * k);
    while (live_d2h_data_count - data_before < longint'(credits) && cycle_count < deadline) begin
      @(posedge clk);
    end
    note($sformatf("%0d data messages sent in the window", live_d2h_data_count - data_before));
    check(live_d2h_data_count - data_before >= longint'(credits),
          "the first group did not use up the D2H data credits");

    note("second group evicted with its GOs far off, then snooped");
    host_knob("rtt", 3000);
    for (int k = 0; k < lines; k++) evict_by_set(second + longint'(k), 4 * k + 2);
    clocks(60);
    live_snoop_sent.delete();
    live_snoop_rsp_seen.delete();
    live_snoop_data_seen.delete();
    live_snoop_with_data.delete();
    live_snoop_worst = 0;
    live_snoop_worst_after = 0;
    live_snoop_answered = 0;
    live_snoop_data = 0;
    live_snoop_on = 1'b1;
    for (int k = 0; k < lines; k++) begin
      clear_response(second + longint'(k));
      au_host_inject_snoop(second + longint'(k), int'(SnpInv));
    end
    clocks(int'(window));
    host_knob("rtt", 100);
    wait_quiet("snoops and write-backs");
    live_snoop_on = 1'b0;

    note($sformatf("%0d snoops answered with %0d data messages, the longest after %0d cycles",
                   live_snoop_answered, live_snoop_data, live_snoop_worst));
    note($sformatf("longest wait after the starved window: %0d cycles, bound %0d cycles",
                   live_snoop_worst_after, longint'(lines) * per_snoop));
    check(live_snoop_answered == longint'(lines), "one response for every snoop");
    check(live_snoop_data == longint'(lines), "one data message for every snoop of a DirtyEvict");
    check(live_snoop_worst_after > 0, "no snoop waited for the starved channel");
    check(live_snoop_worst_after <= longint'(lines) * per_snoop, $sformatf(
          "a snoop took %0d cycles after the window, more than %0d", live_snoop_worst_after,
          longint'(lines) * per_snoop));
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
