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

  function automatic bit cov_test_exists(string name);
    case (name)
      "cov_err_saturate", "cov_snoop_clean_evict", "cov_s2m_starve": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic cov_run_test(string name);
    case (name)
      "cov_err_saturate": test_cov_err_saturate();
      "cov_snoop_clean_evict": test_cov_snoop_clean_evict();
      "cov_s2m_starve": test_cov_s2m_starve();
      default: ;
    endcase
  endtask
