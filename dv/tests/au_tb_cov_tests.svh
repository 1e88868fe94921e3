// Coverage test sequences, included in the harness after the device-memory tests

  // Saturate the GO-Err counter of the error log with failed read misses, then clear it
  task automatic test_cov_err_saturate();
    localparam int Lines = 256;
    localparam int Rounds = 300;
    longint unsigned base = 'h7c_0000;
    int unsigned cls = reg_const("CLASS_GO_ERROR");
    longint unsigned requests = count_of("d2h_req");
    max_cycles = 4_000_000;
    host_knob("rtt", 16);
    error_log_start(cls);
    note($sformatf("%0d read misses answered GO-Err, %0d at a time", Lines * Rounds, Lines));
    for (int round = 0; round < Rounds; round++) begin
      for (int line = 0; line < Lines; line++) begin
        au_host_inject_go_err(base + longint'(line));
        au_ref_expect_error(longint'(base + longint'(line)), 1, 1);
        read_line(0, line % 16, base + longint'(line));
      end
      wait_quiet($sformatf("round %0d of failed reads", round));
    end
    expect_delta("d2h_req", requests, Lines * Rounds);
    expect_count(cls, 32'hffff, "GO-Err counter saturated");
    expect_irq("GO-Err logged");

    // A clear starts the count again
    apb_write(reg_const("ERR_COUNT_BASE") + 4 * cls, 32'hffff);
    expect_count(cls, 0, "GO-Err counter cleared");
    au_host_inject_go_err(base);
    read_line(0, 0, base);
    wait_quiet("one more failed read");
    expect_count(cls, 1, "GO-Err counter after the clear");
  endtask

  // Every snoop type against a CleanEvictNoData and a CleanEvict entry awaiting its GO
  task automatic test_cov_snoop_clean_evict();
    longint unsigned base = 'hd8_0000;
    string snoop_names[3] = '{"SnpData", "SnpInv", "SnpCur"};
    host_knob("rtt", 120);
    host_knob("grant_s_pct", 0);
    for (int clean = 0; clean < 2; clean++) begin
      string kind = clean != 0 ? "clean_evict" : "clean_evict_no_data";
      apb_write(reg_const("CACHE_CTRL"), clean != 0 ? reg_const("CLEAN_EVICT") : 32'h0);
      for (int snoop = 0; snoop < 3; snoop++) begin
        longint unsigned line_addr = base + longint'(clean * 4 + snoop);
        longint unsigned evicts = count_of(kind);
        longint unsigned snoops = count_of("snoop");
        string what = $sformatf("%s against a %s entry", snoop_names[snoop],
                                clean != 0 ? "CleanEvict" : "CleanEvictNoData");
        // The test's own snoops need the state it built, which random ones of the second agent change
        peer_avoid(line_addr);
        read_line(0, 1, line_addr);
        wait_quiet("line in E");
        clear_response(line_addr);
        au_host_inject_snoop(line_addr, snoop);
        evict_by_set(line_addr, snoop);
        wait_quiet("eviction");
        expect_at_least(kind, evicts, 1);
        expect_at_least("snoop", snoops, 1);
        check(snoop_last_rsp.exists(line_addr), {what, ": no snoop response"});
        if (snoop_last_rsp.exists(line_addr)) begin
          note($sformatf("%s: %s", what, rsp_text(snoop_last_rsp[line_addr])));
        end
        read_line(0, 2, line_addr);
      end
    end
    apb_write(reg_const("CACHE_CTRL"), 32'h0);
  endtask

  // CleanEvictNoData of a watched line on the D2H request port
  longint unsigned cov_held_line;
  longint unsigned cov_held_sent_at;

  always @(negedge clk) begin
    if (rst_n && cov_held_sent_at == 0) begin
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid[lane] && d2h_req[lane].opcode == D2hCleanEvictNoData &&
            longint'(d2h_req[lane].addr) == cov_held_line) begin
          cov_held_sent_at = cycle_count;
        end
      end
    end
  end

  // Every snoop type against a CleanEvictNoData entry that has not been sent.
  // The entry is sent as soon as the block holds a D2H request credit, so
  // misses of other sets first use up every credit while the controller
  // returns none. The host model counts a request only when it takes it out
  // of the controller's buffer, so the requests sent with credits held from
  // before the window wait there and are counted after it.
  task automatic test_cov_snoop_clean_no_data_held();
    longint unsigned base = 'hdc_0000;
    longint unsigned other = 'hde_0000;
    longint unsigned window = 2000;
    int misses = int'(u_cxl.D2hReqCredits) + 8;
    string snoop_names[3] = '{"SnpData", "SnpInv", "SnpCur"};
    int opcodes[3] = '{int'(SnpData), int'(SnpInv), int'(SnpCur)};
    int expected[3] = '{int'(RspIHitSE), int'(RspIHitSE), int'(RspVHitV)};
    host_knob("rtt", 60);
    host_knob("grant_s_pct", 0);
    apb_write(reg_const("CACHE_CTRL"), 32'h0);
    for (int snoop = 0; snoop < 3; snoop++) begin
      longint unsigned line_addr = base + longint'(snoop);
      longint unsigned evicts = count_of("clean_evict_no_data");
      longint unsigned requests;
      string what = {snoop_names[snoop], " against a CleanEvictNoData entry not yet sent"};
      // The test's own snoops need the state it built, which random ones of the second agent change
      peer_avoid(line_addr);
      read_line(0, 1, line_addr);
      wait_quiet("line in E");

      // Use up the request credits with misses of other sets
      requests = count_of("d2h_req");
      u_cxl.set_starve("d2h_req", u_cxl.cycles(), window);
      note($sformatf("D2H requests starved for %0d cycles, %0d misses of other sets", window,
                     misses));
      for (int k = 0; k < misses; k++) begin
        read_line(1 % Ports, k % 16, other + longint'(snoop * 64 + k) * 8 + 3);
      end
      clocks(200);
      note($sformatf("credits held by the block: %0d", u_cxl.req_credits_out));
      check(u_cxl.req_credits_out == 0, {what, ": the block still holds D2H request credits"});

      // Evict the line and snoop it while its entry waits for a credit
      note({"line evicted, then ", snoop_names[snoop]});
      cov_held_line = line_addr;
      cov_held_sent_at = 0;
      evict_by_set(line_addr, 4);
      clocks(200);
      clear_response(line_addr);
      au_host_peer_snoop(line_addr, opcodes[snoop]);
      clocks(300);
      check(count_of("d2h_req") == requests, {what, ": the host took a request in the window"});
      check(snoop_last_rsp.exists(line_addr), {what, ": no snoop response in the window"});
      check(cov_held_sent_at == 0, {what, ": the CleanEvictNoData was sent in the window"});
      wait_quiet("eviction and misses");

      note($sformatf("CleanEvictNoData sent at cycle %0d", cov_held_sent_at));
      check(cov_held_sent_at != 0, {what, ": no CleanEvictNoData of the line was sent"});
      expect_at_least("clean_evict_no_data", evicts, 1);
      if (snoop_last_rsp.exists(line_addr)) begin
        note($sformatf("%s: %s", what, rsp_text(snoop_last_rsp[line_addr])));
        check(snoop_last_rsp[line_addr] == expected[snoop], $sformatf("%s: %s, expected %s", what,
              rsp_text(snoop_last_rsp[line_addr]), rsp_text(expected[snoop])));
      end
      read_line(0, 2, line_addr);
      wait_quiet("line read again");
    end
  endtask

  // Each S2M channel without credits while CPU traffic and the other channels go on
  task automatic test_cov_s2m_starve();
    longint unsigned window = 3000;
    string channels[2] = '{"s2m_ndr", "s2m_drs"};
    dm_window();
    void'(au_dm_knob("cpu_base", longint'(DmBase)));
    void'(au_dm_knob("cpu_lines", 96));
    void'(au_dm_knob("cpu_rate", 300));
    gen.id_count = 16;
    gen.max_len = 4;
    foreach (channels[c]) begin
      longint unsigned requests = dm_count("m2s_req");
      longint unsigned writes = dm_count("m2s_rwd");
      u_m2s.set_starve(channels[c], cycle_count, window);
      note($sformatf("%s starved for %0d cycles under CPU and accelerator traffic", channels[c],
                     window));
      random_traffic((1 << Ports) - 1, 40, 50);
      clocks(int'(window) + 2000);
      check(dm_count("m2s_req") > requests && dm_count("m2s_rwd") > writes, $sformatf(
            "no M2S traffic around the %s window", channels[c]));
    end
  endtask

  // Host M2S request credits and S2M messages seen from the ports
  bit cov_m2s_probe_on;
  int unsigned cov_m2s_min_credits;
  longint unsigned cov_s2m_msgs[2];

  always @(negedge clk) begin
    if (rst_n && cov_m2s_probe_on) begin
      if (u_m2s.req_credits < cov_m2s_min_credits) cov_m2s_min_credits = u_m2s.req_credits;
      cov_s2m_msgs[0] += longint'(s2m_ndr_valid);
      cov_s2m_msgs[1] += longint'(s2m_drs_valid);
    end
  end

  // Host reads held behind a starved S2M DRS channel until the host has no
  // M2S request credit left, while host writes still go out
  task automatic test_cov_m2s_credits_out();
    int granule = 10;
    // Outnumber the trackers, the M2S buffer and the S2M credits the block can hold
    int reads = int'(Cfg.HomeTrackers + Cfg.M2sReqCredits + Cfg.TxMaxCredits);
    int writes = 8;
    longint unsigned window = 4000;
    dm_window();
    cov_m2s_min_credits = '1;
    cov_s2m_msgs = '{0, 0};
    cov_m2s_probe_on = 1'b1;

    // Queue reads and then writes while DRS credits are withheld
    u_m2s.set_starve("s2m_drs", cycle_count, window);
    note($sformatf("S2M DRS starved for %0d cycles, %0d host reads then %0d host writes", window,
                   reads, writes));
    for (int k = 0; k < reads; k++) au_dm_cpu_read(longint'(dm_line(granule, k)), DmSnpCur);
    clocks(1000);
    for (int k = 0; k < writes; k++) au_dm_cpu_write(longint'(dm_line(granule, reads + k)), -1);
    clocks(int'(window));
    u_m2s.set_starve("s2m_drs", 0, 0);
    dm_wait_host("host accesses after the window");
    cov_m2s_probe_on = 1'b0;

    note($sformatf("fewest M2S request credits at the host: %0d, %0d NDR and %0d DRS",
                   cov_m2s_min_credits, cov_s2m_msgs[0], cov_s2m_msgs[1]));
    check(cov_s2m_msgs[1] == longint'(reads), "DRS count differs from the host reads");
    check(cov_s2m_msgs[0] == longint'(writes), "NDR count differs from the host writes");
    check(cov_m2s_min_credits == 0, "the host never ran out of M2S request credits");
  endtask

  function automatic bit cov_test_exists(string name);
    case (name)
      "cov_err_saturate", "cov_snoop_clean_evict", "cov_s2m_starve",
      "cov_snoop_clean_no_data_held", "cov_m2s_credits_out": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic cov_run_test(string name);
    case (name)
      "cov_err_saturate": test_cov_err_saturate();
      "cov_snoop_clean_no_data_held": test_cov_snoop_clean_no_data_held();
      "cov_m2s_credits_out": test_cov_m2s_credits_out();
      "cov_snoop_clean_evict": test_cov_snoop_clean_evict();
      "cov_s2m_starve": test_cov_s2m_starve();
      default: ;
    endcase
  endtask
