// Maintenance step waits under eviction load, included in the harness after the wait-bound tests

`ifndef AU_TB_SELFTEST
  // Host answer latency of these tests, with no spread
  localparam int unsigned WaitRtt = 60;

  // Bursts port 0 keeps outstanding, and the share of full-line writes
  localparam int unsigned WaitDepth = 64;
  localparam int unsigned WaitFullPct = 90;

  // Traffic on port 0 over a pool of lines, kept at most WaitDepth bursts deep
  bit wait_traffic_on;
  bit wait_traffic_running;
  longint unsigned wait_pushed;
  longint unsigned wait_done_base;
  longint unsigned wait_pool[$];

  function automatic longint unsigned wait_outstanding();
    return wait_pushed - (longint'(reads_done[0]) + longint'(writes_done[0]) - wait_done_base);
  endfunction

  // Send one burst on port 0 and count it against the depth
  function automatic void wait_push(bit write, longint unsigned line_addr);
    int id = int'(test_rng.below(16));
    if (write) begin
      write_line(0, id, line_addr, CacheWriteBack, test_rng.percent(WaitFullPct));
    end else begin
      read_line(0, id, line_addr);
    end
    wait_pushed++;
  endfunction

  // Draw a line from a range, or from the pool when the range is empty
  task automatic wait_traffic(longint unsigned base, longint unsigned lines,
                              int unsigned write_pct);
    wait_traffic_running = 1'b1;
    while (wait_traffic_on) begin
      if (wait_outstanding() < WaitDepth) begin
        longint unsigned line_addr = lines != 0 ? base + longint'(test_rng.below(int'(lines))) :
            wait_pool[test_rng.below(wait_pool.size())];
        wait_push(test_rng.percent(write_pct), line_addr);
      end
      @(posedge clk);
    end
    wait_traffic_running = 1'b0;
  endtask

  task automatic wait_traffic_start(longint unsigned base, longint unsigned lines,
                                    int unsigned write_pct);
    wait_pushed = 0;
    wait_done_base = longint'(reads_done[0]) + longint'(writes_done[0]);
    wait_traffic_on = 1'b1;
    fork
      wait_traffic(base, lines, write_pct);
    join_none
    @(posedge clk);
  endtask

  task automatic wait_traffic_stop();
    wait_traffic_on = 1'b0;
    while (wait_traffic_running) @(posedge clk);
    note($sformatf("port 0 traffic stopped after %0d bursts", wait_pushed));
  endtask

  // Bound of a step's wait: the busy-set hold, then one round trip and 50 cycles for the
  // fills and one for a free eviction entry
  function automatic longint unsigned wait_bound();
    longint unsigned before_hold = longint'(LiveHoldRetries * LiveMaxSteps *
                                            (LiveRetryGap + LiveStepTrip));
    return before_hold + 2 * (longint'(WaitRtt) + 50);
  endfunction

  // Read WALK_STATS after the measured command and check the longest wait against the bound
  task automatic wait_check_stats();
    bit [31:0] stats;
    longint unsigned longest;
    longint unsigned retries;
    longint unsigned bound = wait_bound();
    apb_read(reg_const("WALK_STATS"), stats);
    longest = stats & reg_const("WALK_STATS_LONGEST_WAIT_MASK");
    retries = (stats >> reg_const("WALK_STATS_BUSY_RETRIES_SHIFT")) &
        reg_const("WALK_STATS_BUSY_RETRIES_MASK");
    note($sformatf("WALK_STATS: LONGEST_WAIT %0d, BUSY_RETRIES %0d, bound %0d cycles", longest,
                   retries, bound));
    check(longest > 0, "no step wait was measured");
    check(longest <= bound, $sformatf("a step waited %0d cycles, more than the bound of %0d",
                                      longest, bound));
  endtask

  // Dirty lines that no burst touched during the clean must have been written back and given up
  task automatic wait_given_up(longint unsigned lines[$]);
    int held = 0;
    clocks(2);
    foreach (lines[i]) held += au_host_device_holds(lines[i]) != 0 ? 1 : 0;
    note($sformatf("%0d of %0d dirty lines of the clean still held by the device", held,
                   lines.size()));
    check(held == 0, "a dirty line of the range was not written back by the clean");
  endtask

  function automatic void wait_host();
    host_knob("rtt", WaitRtt);
    host_knob("jitter", 0);
    note($sformatf("the host answers every request after %0d cycles", WaitRtt));
  endfunction

  // A clean of dirty lines, one per set, while port 0 streams write misses over eight times
  // the cache, so that nearly every miss evicts a dirty victim. The dirty lines of the clean
  // must take eviction entries from under the stream.
  task automatic test_maint_evict_wait();
    longint unsigned dirty_base = 'h1f0_0000;
    longint unsigned dirty_lines = NumSets / 2;
    longint unsigned stream_base = 'h210_0000;
    longint unsigned stream_lines = 8 * longint'(NumSets) * NumWays;
    longint unsigned warm = longint'(NumSets) * NumWays;
    longint unsigned rewrites[$];
    longint unsigned start;
    int unsigned accepted;
    int unsigned ahead;
    wait_host();

    note($sformatf("%0d dirty lines from %h, one per set", dirty_lines, dirty_base));
    for (longint unsigned k = 0; k < dirty_lines; k++) begin
      write_line(0, int'(k % 16), dirty_base + k);
    end
    wait_quiet("dirty lines");

    // Stream write misses until the cache has been filled once over
    note($sformatf("port 0 streams write-back writes over %0d lines from %h, %0d deep",
                   stream_lines, stream_base, WaitDepth));
    wait_traffic_start(stream_base, stream_lines, 100);
    start = cycle_count;
    while (wait_pushed < warm + WaitDepth && cycle_count - start < 200_000) @(posedge clk);
    check(wait_pushed >= warm + WaitDepth, "the stream stalled before the cache was full");
    note($sformatf("%0d stream writes sent, %0d DirtyEvicts so far", wait_pushed,
                   count_of("dirty_evict")));

    // Clean the range once, then dirty every fourth line again
    maint_command("CLEAN", 1'b0, dirty_base, dirty_lines);
    for (longint unsigned k = 0; k < dirty_lines; k += 4) rewrites.push_back(dirty_base + k);
    note($sformatf("%0d lines of the range written again", rewrites.size()));
    foreach (rewrites[i]) wait_push(1'b1, rewrites[i]);
    accepted = writes_accepted[0];
    ahead = masters[0].aw_queue.size();
    start = cycle_count;
    while (writes_accepted[0] - accepted < ahead && cycle_count - start < 20_000) @(posedge clk);
    foreach (rewrites[i]) begin
      while (au_ref_line_busy(longint'(rewrites[i])) != 0 && cycle_count - start < 20_000) begin
        @(posedge clk);
      end
    end
    check(cycle_count - start < 20_000, "the writes of the range did not complete");

    // Measure the second clean while the stream goes on
    apb_write(reg_const("WALK_STATS"), reg_const("WALK_STATS_CLEAR"));
    maint_command("CLEAN", 1'b0, dirty_base, dirty_lines);
    wait_check_stats();
    wait_given_up(rewrites);
    wait_traffic_stop();
    wait_quiet("stream");
  endtask

  // A clean of NumSets - 1 dirty lines by line steps while port 0 reads and writes
  // 4 x NumWays lines of each of four sets, among them the line of the range in that set
  task automatic test_maint_evict_wait_hot();
    longint unsigned base = 'h1e0_0000;
    longint unsigned lines = NumSets - 1;
    int hot_lines = 4 * int'(NumWays);
    longint unsigned hot_sets[4];
    longint unsigned cleaned[$];
    wait_host();
    for (int s = 0; s < 4; s++) hot_sets[s] = 3 + longint'(s) * (NumSets / 4);

    note($sformatf("%0d dirty lines from %h", lines, base));
    for (longint unsigned k = 0; k < lines; k++) write_line(0, int'(k % 16), base + k);
    wait_quiet("dirty lines");

    // Keep the lines of the range outside the hot sets for the check after the clean
    for (longint unsigned k = 0; k < lines; k++) begin
      bit hot = 1'b0;
      foreach (hot_sets[s]) hot |= (base + k) % NumSets == hot_sets[s];
      if (!hot) cleaned.push_back(base + k);
    end

    // Hammer the hot sets, the range's own line among them
    wait_pool.delete();
    for (int s = 0; s < 4; s++) begin
      for (int j = 0; j < hot_lines; j++) begin
        wait_pool.push_back(base + hot_sets[s] + longint'(j) * NumSets);
      end
    end
    note($sformatf("port 0 reads and writes %0d lines in each of sets %0d, %0d, %0d and %0d",
                   hot_lines, hot_sets[0], hot_sets[1], hot_sets[2], hot_sets[3]));
    wait_traffic_start(0, 0, 50);
    clocks(2000);

    // Measure the clean while the hot sets are hammered
    apb_write(reg_const("WALK_STATS"), reg_const("WALK_STATS_CLEAR"));
    maint_command("CLEAN", 1'b0, base, lines);
    wait_check_stats();
    wait_given_up(cleaned);
    wait_traffic_stop();
    wait_quiet("hot sets");
  endtask

  function automatic bit maint_wait_test_exists(string name);
    case (name)
      "maint_evict_wait", "maint_evict_wait_hot": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic maint_wait_run_test(string name);
    case (name)
      "maint_evict_wait": test_maint_evict_wait();
      "maint_evict_wait_hot": test_maint_evict_wait_hot();
      default: ;
    endcase
  endtask
`else
  function automatic bit maint_wait_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic maint_wait_run_test(string name);
  endtask
`endif
