// Device-memory corner tests, included in the harness after the corner tests

`ifndef AU_TB_SELFTEST
  // Wait until a message counter has not moved for a while
  task automatic wait_counter_still(int index, int unsigned calm_cycles, int unsigned limit);
    longint unsigned start = cycle_count;
    longint unsigned last = mem_msgs[index];
    longint unsigned moved = cycle_count;
    while (cycle_count - moved < calm_cycles && cycle_count - start < limit) begin
      @(posedge clk);
      if (mem_msgs[index] != last) begin
        last  = mem_msgs[index];
        moved = cycle_count;
      end
    end
  endtask

  // One S2M channel starved while the host sends more requests that need it than the home has
  // trackers, then requests of the other kind that must still be answered
  task automatic test_dm_starve_s2m_trackers(string channel);
    int host_granule = 18;
    int device_granule = 19;
    longint unsigned host_lines = 'h15_4000;
    bit ndr = channel == "s2m_ndr";
    int credits = ndr ? int'(u_m2s.S2mNdrCredits) : int'(u_m2s.S2mDrsCredits);
    int buffer = ndr ? int'(Cfg.M2sRwdCredits) : int'(Cfg.M2sReqCredits);
    int blocked = credits + int'(Cfg.HomeTrackers) + buffer + 8;
    int others = ndr ? 2 * int'(Cfg.M2sReqCredits) : 2 * int'(Cfg.M2sRwdCredits);
    int starved_index = ndr ? 2 : 3;
    int other_index = ndr ? 3 : 2;
    string blocked_kind = ndr ? "writes" : "reads";
    string other_kind = ndr ? "reads" : "writes";
    longint unsigned start_msgs[4];
    longint unsigned others_before;
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned snoops_before;
    longint unsigned cache_before;
    longint unsigned start_cycle;
    longint unsigned others_sent;
    dm_window();
    dm_flip(device_granule, 1'b1);
    set_backpressure(100, 100);
    host_knob("snoop_delay", 0);
    for (int k = 0; k < 24; k++) read_line(k % Ports, k % 16, host_lines + longint'(k));
    wait_quiet("warm host lines");

    // Send the requests that need the starved channel until the block takes no more
    start_cycle = cycle_count;
    u_m2s.set_starve(channel, cycle_count, 1_000_000);
    for (int c = 0; c < 4; c++) start_msgs[c] = mem_msgs[c];
    note($sformatf("%s starved, %0d host %s arrive (%0d credits, %0d home trackers, %0d M2S buffer)",
                   channel, blocked, blocked_kind, credits, Cfg.HomeTrackers, buffer));
    for (int k = 0; k < blocked; k++) begin
      longint unsigned line_addr = dm_line(k % 2 == 0 ? host_granule : device_granule, 128 + k);
      if (ndr) au_dm_cpu_write(longint'(line_addr), k % 4 == 1 ? 64'h00ff_00ff_00ff_00ff : -1);
      else au_dm_cpu_read(longint'(line_addr), k % 4 == 3 ? DmSnpNone : DmSnpCur);
    end
    wait_counter_still(ndr ? 1 : 0, 300, 4000);
    note($sformatf("the block took %0d of the %0d %s and sent %0d of its %0d %s credits",
                   mem_msgs[ndr ? 1 : 0] - start_msgs[ndr ? 1 : 0], blocked, blocked_kind,
                   mem_msgs[starved_index] - start_msgs[starved_index], credits, channel));

    // Send requests of the other kind beside accelerator traffic and snoops
    note($sformatf("%0d host %s arrive while the %s wait", others, other_kind, blocked_kind));
    others_before = mem_msgs[other_index];
    reads_before = reads_total();
    writes_before = writes_total();
    snoops_before = count_of("snoop_rsp");
    cache_before = dm_count("cache_rd");
    for (int k = 0; k < others; k++) begin
      longint unsigned line_addr = dm_line(k % 2 == 0 ? host_granule : device_granule, 640 + k);
      if (ndr) au_dm_cpu_read(longint'(line_addr), k % 4 == 3 ? DmSnpNone : DmSnpCur);
      else au_dm_cpu_write(longint'(line_addr), k % 4 == 1 ? 64'h00ff_00ff_00ff_00ff : -1);
    end
    corner_background(host_lines, device_granule, 32);
    for (int k = 0; k < 16; k++) au_host_peer_snoop(host_lines + longint'(k), int'(SnpData));
    clocks(3000);

    others_sent = mem_msgs[other_index] - others_before;
    note($sformatf("while starved: %0d of %0d host %s sent on M2S and %0d answered, %0d accelerator reads, %0d writes, %0d snoops, %0d cache-path reads",
                   mem_msgs[ndr ? 0 : 1] - start_msgs[ndr ? 0 : 1], others, other_kind,
                   others_sent, reads_total() - reads_before,
                   writes_total() - writes_before, count_of("snoop_rsp") - snoops_before,
                   dm_count("cache_rd") - cache_before));
    check(reads_total() - reads_before >= 3 * 32, "accelerator reads stopped");
    check(writes_total() - writes_before >= 32, "accelerator writes stopped");
    check(count_of("snoop_rsp") - snoops_before >= 16, "snoops stopped");
    check(dm_count("cache_rd") - cache_before >= 32, "device-bias fills stopped");
    check(mem_msgs[starved_index] - start_msgs[starved_index] <= longint'(credits),
          $sformatf("more %s messages than credits", channel));
    check(others_sent == longint'(others),
          $sformatf("host %s stopped behind the %s waiting for %s credits", other_kind,
                    blocked_kind, channel));

    u_m2s.set_starve(channel, 0, 0);
    note($sformatf("%s released after %0d cycles", channel, cycle_count - start_cycle));
    dm_wait_host("host accesses after the starvation");
    check(mem_msgs[starved_index] - start_msgs[starved_index] == longint'(blocked),
          $sformatf("%s count differs from the host %s", channel, blocked_kind));
    check(mem_msgs[other_index] - start_msgs[other_index] == longint'(others),
          $sformatf("answers to the host %s differ from their count", other_kind));
  endtask

  // Hold the Bs of a flip's write-backs and read every line at the report
  task automatic test_dm_flip_trailing_writeback();
    int granule = 20;
    // Leave eviction entries free, since a write-back holds its entry until the B
    int lines = Cfg.NumEvicts / 2 < 16 ? int'(Cfg.NumEvicts) / 2 : 16;
    int unsigned hold = 6000;
    longint unsigned writes;
    longint unsigned b_before;
    longint unsigned reported;
    longint unsigned drs_before;
    longint unsigned held;
    bit cancelled;
    dm_window();
    dm_flip(granule, 1'b1);
    set_backpressure(100, 100);
    for (int k = 0; k < lines; k++) begin
      write_line(k % Ports, k, dm_line(granule, 7 * k), CacheWriteBack, k % 2 == 0);
    end
    wait_quiet("dirty device-bias lines");

    // Hold every B of the cache-path memory from the flip start on
    void'($value$plusargs("b_hold_cycles=%d", hold));
    writes = dm_count("cache_wr");
    b_before = u_cache_mem.b_count;
    apb_write(reg_const("IRQ_STATUS"), 32'hffff_ffff);
    apb_write(reg_const("IRQ_ENABLE"), 32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_DONE_SHIFT"));
    u_cache_mem.hold_b(hold);
    note($sformatf("cache-path B held until cycle %0d, flip to host bias", u_cache_mem.b_hold_until));
    dm_flip_start(granule, 1'b0);
    wait_flip_irq(granule);

    // Read every written-back line in the cycle of the report. A write-back taken by the
    // master may not have reached the slave yet, so the Bs still due are counted per line.
    reported = cycle_count;
    held = longint'(lines) - (u_cache_mem.b_count - b_before);
    drs_before = dm_count("s2m_drs");
    au_dm_bias_set(granule, BiasHost);
    for (int k = 0; k < lines; k++) begin
      au_dm_cpu_read(longint'(dm_line(granule, 7 * k)), k % 4 == 0 ? DmSnpData :
                     k % 4 == 1 ? DmSnpInv : k % 4 == 2 ? DmSnpCur : DmSnpNone);
    end
    note($sformatf("flip reported with %0d of %0d write-backs waiting for their B, %0d cycles before the hold ends, host reads sent",
                   held, lines,
                   reported < u_cache_mem.b_hold_until ? u_cache_mem.b_hold_until - reported : 0));
    check(held == 0 && reported >= u_cache_mem.b_hold_until,
          "the flip was reported before the B of every write-back");

    dm_wait_host("host reads after the report");
    note($sformatf("%0d host reads answered %0d cycles after the report", dm_count("s2m_drs") -
                   drs_before, cycle_count - reported));
    dm_expect_delta("s2m_drs", drs_before, longint'(lines));
    dm_expect_delta("cache_wr", writes, longint'(lines));
    dm_flip_wait(granule, cancelled);
    check(!cancelled, "the flip to host bias was reported cancelled");
    apb_write(reg_const("IRQ_ENABLE"), 32'h0);
  endtask

  // MemInv with every snoop type to device-bias and host-bias granules
  task automatic test_dm_meminv_snoop_types();
    int quiet_granule = 21;
    int data_granule = 22;
    int inv_granule = 23;
    int host_granule = 24;
    int snoop_types[4] = '{DmSnpNone, DmSnpData, DmSnpCur, DmSnpInv};
    longint unsigned ndr;
    longint unsigned drs;
    longint unsigned cache_rd;
    longint unsigned cache_wr;
    longint unsigned host_rd;
    longint unsigned host_wr;
    longint unsigned d2h;
    longint unsigned curr;
    longint unsigned sent;
    dm_window();
    dm_flip(quiet_granule, 1'b1);
    dm_flip(data_granule, 1'b1);
    dm_flip(inv_granule, 1'b1);
    set_backpressure(100, 100);

    // Make dirty, clean and uncached lines in the device-bias granules
    for (int k = 0; k < 8; k++) begin
      write_line(k % Ports, k, dm_line(quiet_granule, k), CacheWriteBack, k % 2 == 0);
    end
    for (int k = 8; k < 12; k++) read_line(k % Ports, k, dm_line(quiet_granule, k));
    for (int k = 0; k < 4; k++) begin
      write_line(k % Ports, k, dm_line(data_granule, k), CacheWriteBack, k % 2 != 0);
      write_line(k % Ports, 4 + k, dm_line(inv_granule, k), CacheWriteBack, k % 2 != 0);
    end
    wait_quiet("dirty and clean device-bias lines");

    note("MemInv with no snoop and with SnpCur to dirty, clean and uncached device-bias lines");
    ndr = dm_count("s2m_ndr");
    drs = dm_count("s2m_drs");
    cache_rd = dm_count("cache_rd");
    cache_wr = dm_count("cache_wr");
    host_rd = dm_count("host_rd");
    host_wr = dm_count("host_wr");
    d2h = count_of("d2h_req");
    sent = cycle_count;
    for (int k = 0; k < 16; k++) au_dm_cpu_inv_snp(longint'(dm_line(quiet_granule, k)), k % 2 == 0 ?
                                                   DmSnpNone : DmSnpCur);
    dm_wait_host("MemInv without a caching snoop");
    note($sformatf("16 MemInv answered within %0d cycles", cycle_count - sent));
    dm_expect_delta("s2m_ndr", ndr, 16);
    dm_expect_delta("s2m_drs", drs, 0);
    dm_expect_delta("cache_wr", cache_wr, 0);
    dm_expect_delta("host_rd", host_rd, 0);
    dm_expect_delta("host_wr", host_wr, 0);
    dm_expect_bias(quiet_granule, 1'b1);

    note("the lines stay in the cache with their data");
    for (int k = 0; k < 12; k++) read_line(k % Ports, k, dm_line(quiet_granule, k));
    wait_quiet("reads of the lines after MemInv");
    dm_expect_delta("cache_rd", cache_rd, 0);
    for (int k = 0; k < 8; k++) au_dm_cpu_read(longint'(dm_line(quiet_granule, k)), DmSnpCur);
    dm_wait_host("host reads of the dirty lines");
    dm_expect_delta("cache_wr", cache_wr, 0);
    expect_delta("d2h_req", d2h, 0);

    note("MemInv with SnpData and with SnpInv to dirty device-bias lines");
    ndr = dm_count("s2m_ndr");
    cache_wr = dm_count("cache_wr");
    au_dm_cpu_inv_snp(longint'(dm_line(data_granule, 0)), DmSnpData);
    au_dm_cpu_inv_snp(longint'(dm_line(inv_granule, 0)), DmSnpInv);
    dm_wait_host("caching MemInv");
    dm_expect_delta("s2m_ndr", ndr, 2);
    dm_expect_delta("cache_wr", cache_wr, 8);
    dm_expect_bias(data_granule, 1'b0);
    dm_expect_bias(inv_granule, 1'b0);

    note("the accelerator reads the written-back lines from the host");
    curr = count_of("rd_curr");
    cache_rd = dm_count("cache_rd");
    for (int k = 0; k < 4; k++) begin
      read_line(k % Ports, k, dm_line(data_granule, k));
      read_line(k % Ports, 4 + k, dm_line(inv_granule, k));
    end
    wait_quiet("reads of the flipped granules");
    expect_delta("rd_curr", curr, 8);
    dm_expect_delta("cache_rd", cache_rd, 0);

    note("MemInv with every snoop type to written and untouched host-bias lines");
    for (int k = 0; k < 4; k++) au_dm_cpu_write(longint'(dm_line(host_granule, k)), -1);
    dm_wait_host("host writes");
    ndr = dm_count("s2m_ndr");
    drs = dm_count("s2m_drs");
    cache_rd = dm_count("cache_rd");
    cache_wr = dm_count("cache_wr");
    host_rd = dm_count("host_rd");
    host_wr = dm_count("host_wr");
    d2h = count_of("d2h_req");
    for (int k = 0; k < 8; k++) begin
      au_dm_cpu_inv_snp(longint'(dm_line(host_granule, k)), snoop_types[k % 4]);
    end
    dm_wait_host("MemInv of host-bias lines");
    dm_expect_delta("s2m_ndr", ndr, 8);
    dm_expect_delta("s2m_drs", drs, 0);
    dm_expect_delta("host_rd", host_rd, 0);
    dm_expect_delta("host_wr", host_wr, 0);
    dm_expect_delta("cache_rd", cache_rd, 0);
    dm_expect_delta("cache_wr", cache_wr, 0);
    expect_delta("d2h_req", d2h, 0);
    dm_expect_bias(host_granule, 1'b0);
    for (int k = 0; k < 8; k++) au_dm_cpu_read(longint'(dm_line(host_granule, k)), DmSnpCur);
    dm_wait_host("host reads after MemInv");
  endtask

  function automatic bit dm_corner_test_exists(string name);
    case (name)
      "dm_starve_s2m_ndr_trackers", "dm_starve_s2m_drs_trackers", "dm_flip_trailing_writeback",
          "dm_meminv_snoop_types":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic dm_corner_run_test(string name);
    case (name)
      "dm_starve_s2m_ndr_trackers": test_dm_starve_s2m_trackers("s2m_ndr");
      "dm_starve_s2m_drs_trackers": test_dm_starve_s2m_trackers("s2m_drs");
      "dm_flip_trailing_writeback": test_dm_flip_trailing_writeback();
      "dm_meminv_snoop_types": test_dm_meminv_snoop_types();
      default: ;
    endcase
  endtask
`else
  function automatic bit dm_corner_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic dm_corner_run_test(string name);
  endtask
`endif
