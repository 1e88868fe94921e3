// Snoop tests, included in the harness

`ifndef AU_TB_SELFTEST
  localparam int unsigned SnoopLatencyTarget = 24;

  // Whole-line write with strobes on the given bytes of the line only
  function automatic au_tb_axi_txn write_bytes(int port, int id, longint unsigned line_addr,
                                              bit [63:0] byte_mask,
                                              bit [3:0] cache = CacheWriteBack);
    au_tb_axi_txn txn = gen.lines_burst(1'b1, 8'(id), line_addr, 1, cache);
    for (int beat = 0; beat <= int'(txn.len); beat++) begin
      for (int lane = 0; lane < DataBytes; lane++) begin
        txn.strb[beat][lane] = byte_mask[beat*DataBytes+lane];
      end
    end
    masters[port].push(txn);
    return txn;
  endfunction

  // Apply a one-line write burst to a line value
  function automatic bit [511:0] apply_write(bit [511:0] value, au_tb_axi_txn txn);
    for (int index = 0; index < LineBytes; index++) begin
      int beat = index / DataBytes;
      int lane = index % DataBytes;
      if (txn.strb[beat][lane]) value[8*index+:8] = txn.data[beat][8*lane+:8];
    end
    return value;
  endfunction

  function automatic bit [63:0] word_mask(int word);
    return 64'hff << (8 * word);
  endfunction

  function automatic string rsp_text(int opcode);
    d2h_rsp_opcode_e value = d2h_rsp_opcode_e'(opcode);
    return value.name();
  endfunction

  // Forget the line's last response, so that the next one is seen
  function automatic void clear_response(longint unsigned line_addr);
    if (snoop_last_rsp.exists(line_addr)) snoop_last_rsp.delete(line_addr);
    if (snoop_fwd_data.exists(line_addr)) snoop_fwd_data.delete(line_addr);
  endfunction

  function automatic void expect_response(longint unsigned line_addr, d2h_rsp_opcode_e opcode,
                                          string what);
    if (!snoop_last_rsp.exists(line_addr)) begin
      au_ref_fail($sformatf("%s: %s: no snoop response seen on line %h", test_name, what,
                            line_addr));
    end else if (snoop_last_rsp[line_addr] != int'(opcode)) begin
      au_ref_fail($sformatf("%s: %s: line %h answered %s, expected %s", test_name, what,
                            line_addr, rsp_text(snoop_last_rsp[line_addr]), opcode.name()));
    end else begin
      note($sformatf("%s: %s", what, opcode.name()));
    end
  endfunction

  function automatic void expect_line(bit [511:0] seen, bit [511:0] expected, string what);
    if (seen != expected) begin
      for (int word = 0; word < 8; word++) begin
        if (seen[64*word+:64] != expected[64*word+:64]) begin
          au_ref_fail($sformatf("%s: %s: word %0d is %h, expected %h", test_name, what, word,
                                seen[64*word+:64], expected[64*word+:64]));
        end
      end
    end
  endfunction

  function automatic void expect_forwarded(longint unsigned line_addr, bit [511:0] expected,
                                           string what);
    if (!snoop_fwd_data.exists(line_addr)) begin
      au_ref_fail($sformatf("%s: %s: no snoop data seen on line %h", test_name, what, line_addr));
    end else begin
      expect_line(snoop_fwd_data[line_addr], expected, what);
    end
  endfunction

  // Wait until a host counter has moved past a value
  task automatic wait_count(string name, longint unsigned prior, string what);
    int waited = 0;
    while (count_of(name) <= prior && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(count_of(name) > prior, {what, ": host counter ", name, " did not move"});
  endtask

  // Set a line to a stable state: 0 I, 1 S, 2 E, 3 M
  task automatic make_state(longint unsigned line_addr, int state, int id);
    case (state)
      1: begin
        host_knob("grant_s_pct", 100);
        read_line(0, id, line_addr);
        wait_quiet("line in S");
        host_knob("grant_s_pct", 0);
      end
      2: begin
        host_knob("grant_s_pct", 0);
        read_line(0, id, line_addr);
        wait_quiet("line in E");
      end
      3: begin
        write_line(0, id, line_addr);
        wait_quiet("line in M");
      end
      default: ;
    endcase
  endtask

  // Every snoop type against every stable state
  task automatic test_snoop_states();
    longint unsigned base = 'hd0_0000;
    string state_names[4] = '{"I", "S", "E", "M"};
    string snoop_names[3] = '{"SnpData", "SnpInv", "SnpCur"};
    // Response and state after, indexed by snoop and state
    d2h_rsp_opcode_e answer[3][4] = '{
        '{RspIHitI, RspSHitSE, RspSHitSE, RspSFwdM},
        '{RspIHitI, RspIHitSE, RspIHitSE, RspIFwdM},
        '{RspIHitI, RspVHitV, RspVHitV, RspVFwdV}
    };
    int after[3][4] = '{'{0, 1, 1, 1}, '{0, 0, 0, 0}, '{0, 1, 2, 3}};
    host_knob("rtt", 60);
    host_knob("snoop_delay", 0);
    for (int snoop = 0; snoop < 3; snoop++) begin
      for (int state = 0; state < 4; state++) begin
        longint unsigned line_addr = base + longint'(snoop * 4 + state);
        longint unsigned prior;
        string what = $sformatf("%s in %s", snoop_names[snoop], state_names[state]);
        // The test's own snoops need the state it built, which random ones of the second agent change
        peer_avoid(line_addr);
        make_state(line_addr, state, 1);
        clear_response(line_addr);
        au_host_peer_snoop(line_addr, snoop);
        wait_quiet(what);
        expect_response(line_addr, answer[snoop][state], what);

        // Tell the state after the snoop from the messages of a later access
        case (after[snoop][state])
          0: begin
            prior = count_of("rd_shared");
            read_line(0, 2, line_addr);
            wait_quiet("read after the snoop");
            expect_delta("rd_shared", prior, 1);
          end
          1: begin
            prior = count_of("rd_own");
            write_line(0, 2, line_addr, CacheWriteBack, 1'b0);
            wait_quiet("partial write after the snoop");
            expect_delta("rd_own", prior, 1);
          end
          2: begin
            prior = count_of("clean_evict_no_data");
            read_line(0, 2, line_addr, CacheDirect);
            wait_quiet("direct read after the snoop");
            expect_delta("clean_evict_no_data", prior, 1);
          end
          default: begin
            prior = count_of("dirty_evict");
            read_line(0, 2, line_addr, CacheDirect);
            wait_quiet("direct read after the snoop");
            expect_delta("dirty_evict", prior, 1);
          end
        endcase
      end
    end
  endtask

  // A snoop that finds a miss waiting for its GO is answered from the state before it
  task automatic test_snoop_pending_miss();
    longint unsigned base = 'hd1_0000;
    au_tb_axi_txn txn;
    // The test's own snoops need the state it built, which random ones of the second agent change
    for (int k = 0; k < 3; k++) peer_avoid(base + longint'(k));
    host_knob("rtt", 200);

    note("SnpInv while a RdOwn waits for its GO");
    clear_response(base);
    au_host_inject_snoop(base, int'(SnpInv));
    txn = write_bytes(0, 1, base, word_mask(3));
    wait_quiet("RdOwn after the snoop");
    expect_response(base, RspIHitI, "SnpInv against a waiting RdOwn");
    check(peer_last_write.exists(base), "the second agent did not write the line");
    read_line(0, 2, base, CacheDirect);
    wait_quiet("write-back");
    expect_line(image_line(base), apply_write(peer_last_write[base], txn),
                "line after the RdOwn that followed the peer write");

    note("SnpData and SnpCur while a RdShared waits for its GO");
    for (int k = 0; k < 2; k++) begin
      longint unsigned line_addr = base + 1 + longint'(k);
      clear_response(line_addr);
      au_host_inject_snoop(line_addr, k == 0 ? int'(SnpData) : int'(SnpCur));
      read_line(0, 3, line_addr);
      wait_quiet("RdShared after the snoop");
      expect_response(line_addr, RspIHitI, "snoop against a waiting RdShared");
    end
  endtask

  // Force the victim out of one set by reading other lines of the set
  task automatic evict_by_set(longint unsigned line_addr, int first_id);
    for (int k = 1; k <= 2 * NumWays; k++) begin
      read_line(0, (first_id + k) % 16, line_addr + longint'(k) * NumSets);
    end
  endtask

  // A snoop that reaches a DirtyEvict awaiting its GO-WritePull
  task automatic test_snoop_dirty_evict();
    longint unsigned base = 'hd2_0000;
    string snoop_names[3] = '{"SnpData", "SnpInv", "SnpCur"};
    host_knob("rtt", 120);
    for (int snoop = 0; snoop < 3; snoop++) begin
      longint unsigned line_addr = base + longint'(snoop);
      longint unsigned bogus = count_of("bogus_data");
      longint unsigned dirty = count_of("dirty_evict");
      au_tb_axi_txn txn;
      bit [511:0] value;
      string what = {snoop_names[snoop], " against a DirtyEvict"};
      // The test's own snoops need the state it built, which random ones of the second agent change
      peer_avoid(line_addr);
      txn = write_bytes(0, 1, line_addr, '1);
      wait_quiet("dirty line");
      value = apply_write(image_line(line_addr), txn);
      clear_response(line_addr);
      au_host_inject_snoop(line_addr, snoop);
      evict_by_set(line_addr, snoop);
      wait_quiet("eviction");
      expect_at_least("dirty_evict", dirty, 1);
      expect_response(line_addr, snoop == int'(SnpCur) ? RspVFwdV : RspIFwdM, what);
      expect_forwarded(line_addr, value, {what, ", snoop data"});
      if (snoop == int'(SnpCur)) begin
        expect_delta("bogus_data", bogus, 0);
        expect_line(image_line(line_addr), value, "line written back after SnpCur");
      end else begin
        expect_delta("bogus_data", bogus, 1);
      end
    end
  endtask

  // Design review case 3: SnpInv after the GO of a miss with merged partial writes
  task automatic test_snoop_merged_writes();
    longint unsigned line_addr = 'hd3_0000;
    longint unsigned prior = count_of("rd_own");
    longint unsigned requests = count_of("d2h_req");
    bit [511:0] value;
    au_tb_axi_txn txns[8];
    host_knob("rtt", 400);
    host_knob("snoop_delay", 0);
    value = image_line(line_addr);
    clear_response(line_addr);
    note("partial write miss and seven partial writes merged, one word each");
    for (int word = 0; word < 8; word++) txns[word] = write_bytes(0, word, line_addr, word_mask(word));
    wait_count("rd_own", prior, "RdOwn of the first write");
    au_host_peer_write(line_addr);
    wait_quiet("merged writes and the snoop");
    expect_delta("d2h_req", requests, 1);
    for (int word = 0; word < 8; word++) value = apply_write(value, txns[word]);
    expect_response(line_addr, RspIFwdM, "SnpInv after the GO");
    expect_forwarded(line_addr, value, "snoop data holds every merged write");
    note($sformatf("the snoop was answered %0d cycles after it was sent", snoop_last_latency));
  endtask

  // Design review case 4: a snoop against an in-place upgrade, and its GO-Err variant
  task automatic test_snoop_upgrade();
    longint unsigned base = 'hd4_0000;
    longint unsigned prior;
    longint unsigned requests;
    au_tb_axi_txn txn;
    // The test's own snoops need the state it built, which random ones of the second agent change
    for (int k = 0; k < 3; k++) peer_avoid(base + longint'(k));
    host_knob("grant_s_pct", 100);
    host_knob("rtt", 300);
    host_knob("snoop_delay", 0);

    for (int k = 0; k < 2; k++) begin
      longint unsigned line_addr = base + longint'(k);
      string what = k == 0 ? "SnpInv against an in-place upgrade" :
          "SnpCur against an in-place upgrade";
      note(what);
      prior = count_of("rd_shared");
      requests = count_of("d2h_req");
      clear_response(line_addr);
      read_line(0, 1, line_addr);
      clocks(16);
      txn = write_bytes(0, 2, line_addr, word_mask(5));
      read_line(0, 3, line_addr);
      wait_count("rd_shared", prior, "RdShared of the read");
      if (k == 0) au_host_peer_write(line_addr);
      else au_host_peer_snoop(line_addr, int'(SnpCur));
      wait_quiet("upgrade and snoop");
      expect_delta("d2h_req", requests, 2);
      expect_response(line_addr, k == 0 ? RspIHitSE : RspVHitV, what);
      if (k == 0) begin
        read_line(0, 4, line_addr, CacheDirect);
        wait_quiet("write-back");
        expect_line(image_line(line_addr), apply_write(peer_last_write[line_addr], txn),
                    "upgraded line over the peer write");
      end
    end

    note("GO-Err on the in-place upgrade, then a streaming full-line write");
    begin
      longint unsigned line_addr = base + 2;
      prior = count_of("rd_shared");
      read_line(0, 1, line_addr);
      clocks(16);
      au_ref_expect_error(longint'(line_addr), 1, 0);
      void'(write_bytes(0, 2, line_addr, word_mask(1)));
      wait_count("rd_shared", prior, "RdShared of the read");
      au_host_inject_go_err(line_addr);
      wait_quiet("failed upgrade");
      check(au_ref_error_count(longint'(line_addr)) >= 1, "upgrade with GO-Err did not get SLVERR");
      au_ref_expect_error(longint'(line_addr), 0, 0);
      prior = count_of("itom_wr");
      requests = count_of("rd_own_no_data");
      write_line(0, 3, line_addr, CacheStreaming);
      wait_quiet("streaming write to the S line");
      expect_delta("itom_wr", prior, 0);
      expect_delta("rd_own_no_data", requests, 1);
    end
  endtask

  // Design review case 7: snoops against a pending ItoMWr
  task automatic test_snoop_itomwr();
    longint unsigned base = 'hd5_0000;
    // The test's own snoops need the state it built, which random ones of the second agent change
    for (int k = 0; k < 2; k++) peer_avoid(base + longint'(k));
    host_knob("rtt", 150);
    for (int k = 0; k < 2; k++) begin
      longint unsigned line_addr = base + longint'(k);
      longint unsigned prior = count_of("itom_wr");
      au_tb_axi_txn txn;
      string what = k == 0 ? "SnpInv against ItoMWr" : "SnpData against ItoMWr";
      clear_response(line_addr);
      au_host_inject_snoop(line_addr, k == 0 ? int'(SnpInv) : int'(SnpData));
      txn = write_bytes(0, 1, line_addr, '1, CacheStreaming);
      wait_quiet(what);
      expect_delta("itom_wr", prior, 1);
      expect_response(line_addr, RspIHitI, what);
      expect_line(image_line(line_addr), apply_write('0, txn), "memory after the write-pull");
    end
  endtask

  // Design review case 8: a snoop behind a bank queue full of read-modify-writes
  task automatic test_snoop_bank_queue();
    longint unsigned base = 'hd6_0000;
    int rounds = 24;
    // The test's own snoops need the state it built, which random ones of the second agent change
    peer_avoid(base + 16 * NumBanks);
    host_knob("rtt", 100);
    host_knob("snoop_delay", 0);
    set_backpressure(100, 100);

    // Lines of bank 0: sets that are multiples of NumBanks
    note("dirty lines in one bank, and a snoop target in the same bank");
    for (int k = 0; k < 17; k++) write_line(k % Ports, k, base + longint'(k * NumBanks));
    wait_quiet("dirty lines");
    clear_snoop_stats();
    for (int round = 0; round < rounds; round++) begin
      longint unsigned target = base + 16 * NumBanks;
      longint unsigned miss = base + longint'(NumSets) * (2 + longint'(round)) + 4 * NumBanks;

      // Partial writes that hit, a miss with merged partial writes, then the snoop
      for (int k = 0; k < 16; k++) write_line(k % Ports, 16 + k, base + longint'(k * NumBanks),
                                             CacheWriteBack, 1'b0);
      for (int word = 0; word < 8; word++) void'(write_bytes(word % Ports, 32 + word, miss,
                                                             word_mask(word)));
      clocks(6);
      au_host_peer_snoop(target, int'(SnpCur));
      wait_quiet("bank queue round");
      check(snoop_last_rsp.exists(target) && snoop_last_rsp[target] == int'(RspVFwdV),
            "snoop of the dirty target not answered RspVFwdV");
    end
    note($sformatf("%0d snoops measured, %0d with a conflict, worst %0d cycles", snoop_measured,
                   snoop_conflicts, snoop_worst));
    // Random snoops of the second agent are measured beside the target's own
    check(snoop_own_measured == longint'(rounds), "a snoop of the target met a conflict");
    check(snoop_worst <= SnoopLatencyTarget, "snoop behind the bank queue took over 24 cycles");
  endtask

  // Design review case 16: GO-Err on an upgrade after an invalidating snoop
  task automatic test_snoop_go_err();
    longint unsigned line_addr = 'hd7_0000;
    longint unsigned prior;
    // The test's own snoops need the state it built, which random ones of the second agent change
    peer_avoid(line_addr);
    make_state(line_addr, 1, 1);
    clear_response(line_addr);
    au_host_inject_snoop(line_addr, int'(SnpInv));
    au_host_inject_go_err(line_addr);
    au_ref_expect_error(longint'(line_addr), 1, 0);
    void'(write_bytes(0, 2, line_addr, word_mask(2)));
    wait_quiet("failed upgrade");
    expect_response(line_addr, RspIHitSE, "SnpInv against the upgrade of an S line");
    check(au_ref_error_count(longint'(line_addr)) == 1, "the failed upgrade did not get SLVERR once");
    au_ref_expect_error(longint'(line_addr), 0, 0);
    prior = count_of("rd_shared");
    read_line(0, 3, line_addr);
    wait_quiet("read after the failed upgrade");
    expect_delta("rd_shared", prior, 1);
  endtask

  // Snoops of a poisoned line carry the poison with the data
  task automatic test_snoop_poison();
    longint unsigned base = 'hd8_0000;
    // The test's own snoops need the state it built, which random ones of the second agent change
    for (int k = 0; k < 2; k++) peer_avoid(base + longint'(k));
    for (int k = 0; k < 2; k++) begin
      longint unsigned line_addr = base + longint'(k);
      string what = k == 0 ? "SnpData of a poisoned dirty line" : "SnpCur of a poisoned dirty line";
      au_host_inject_poison(line_addr);
      au_ref_expect_error(longint'(line_addr), 1, 1);
      read_line(0, 1, line_addr);
      wait_quiet("poisoned fill");
      void'(write_bytes(0, 2, line_addr, word_mask(0)));
      wait_quiet("write to the poisoned line");
      clear_response(line_addr);
      if (k == 0) au_host_peer_read(line_addr, int'(SnpData));
      else au_host_peer_read(line_addr, int'(SnpCur));
      wait_quiet(what);
      expect_response(line_addr, k == 0 ? RspSFwdM : RspVFwdV, what);
      check(snoop_fwd_poison.exists(line_addr) && snoop_fwd_poison[line_addr],
            {what, ": snoop data without poison"});
      if (k == 0) check(au_host_line_poisoned(line_addr) != 0, "host memory line not poisoned");
      au_ref_forget_line(longint'(line_addr));
    end
  endtask

  // Model counterexample: a snoop between the GO of a RdOwn and its data
  task automatic test_snoop_fill_wait();
    longint unsigned base = 'hd9_0000;
    // The test's own snoops need the state it built, which random ones of the second agent change
    for (int k = 0; k < 16; k++) peer_avoid(base + longint'(k));
    host_knob("rtt", 200);
    host_knob("jitter", 150);
    host_knob("go_order", 1);
    host_knob("go_release_pct", 100);
    host_knob("snoop_delay", 0);
    clear_snoop_stats();
    for (int k = 0; k < 16; k++) begin
      longint unsigned line_addr = base + longint'(k);
      longint unsigned prior = count_of("rd_own");
      clear_response(line_addr);
      void'(write_bytes(0, k, line_addr, word_mask(k % 8)));
      wait_count("rd_own", prior, "RdOwn of the write");
      if (k % 2 == 0) au_host_peer_read(line_addr, int'(SnpData));
      else au_host_peer_write(line_addr);
    end
    wait_quiet("writes and snoops");
    for (int k = 0; k < 16; k++) begin
      expect_response(base + longint'(k), k % 2 == 0 ? RspSFwdM : RspIFwdM,
                      "snoop after the GO of a partial write miss");
    end
    note($sformatf("%0d snoops arrived between a GO and its data", snoops_between_go_and_data));
    check(snoops_between_go_and_data > 0, "no snoop arrived between a GO and its data");
  endtask

  // Model counterexample: SnpCur against a dirty line, which stays modified
  task automatic test_snoop_cur_dirty();
    longint unsigned line_addr = 'hda_0000;
    longint unsigned requests;
    longint unsigned prior;
    bit [511:0] value;
    au_tb_axi_txn txn;
    // The test's own snoops need the state it built, which random ones of the second agent change
    peer_avoid(line_addr);
    txn = write_bytes(0, 1, line_addr, '1);
    wait_quiet("dirty line");
    value = apply_write('0, txn);
    clear_response(line_addr);
    au_host_peer_read(line_addr, int'(SnpCur));
    wait_quiet("SnpCur");
    expect_response(line_addr, RspVFwdV, "SnpCur of a dirty line");
    expect_forwarded(line_addr, value, "SnpCur data");
    requests = count_of("d2h_req");
    txn = write_bytes(0, 2, line_addr, word_mask(6));
    wait_quiet("second write");
    expect_delta("d2h_req", requests, 0);
    value = apply_write(value, txn);
    prior = count_of("dirty_evict");
    read_line(0, 3, line_addr, CacheDirect);
    wait_quiet("write-back");
    expect_delta("dirty_evict", prior, 1);
    expect_line(image_line(line_addr), value, "written-back line holds the later write");
  endtask

  // Message counts at the channel ports
  longint unsigned port_msgs[6];

  always @(posedge clk) begin
    if (rst_n) begin
      port_msgs[0] += longint'($countones(d2h_req_valid));
      port_msgs[1] += longint'(d2h_rsp_valid);
      port_msgs[2] += longint'(d2h_data_valid);
      port_msgs[3] += longint'(h2d_req_valid);
      port_msgs[4] += longint'($countones(h2d_rsp_valid));
      port_msgs[5] += longint'(h2d_data_valid);
    end
  end

  function automatic longint unsigned reads_total();
    longint unsigned total = 0;
    for (int p = 0; p < Ports; p++) total += reads_done[p];
    return total;
  endfunction

  function automatic longint unsigned writes_total();
    longint unsigned total = 0;
    for (int p = 0; p < Ports; p++) total += writes_done[p];
    return total;
  endfunction

  // Requests of MSHRs that have not received their GO and, where one is due, their data
  bit miss_open[CqidCount];
  bit miss_wants_data[CqidCount];
  bit miss_go[CqidCount];
  bit miss_data[CqidCount];
  int unsigned misses_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CqidCount; c++) miss_open[c] = 1'b0;
      misses_open = 0;
    end else begin
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid[lane] &&
            d2h_req[lane].opcode inside {D2hRdCurr, D2hRdShared, D2hRdOwn, D2hRdOwnNoData}) begin
          automatic int unsigned cqid = int'(d2h_req[lane].cqid);
          if (!miss_open[cqid]) misses_open++;
          miss_open[cqid] = 1'b1;
          miss_wants_data[cqid] = d2h_req[lane].opcode != D2hRdOwnNoData;
          miss_go[cqid] = 1'b0;
          miss_data[cqid] = 1'b0;
        end
      end
      for (int lane = 0; lane < RspLanes; lane++) begin
        if (h2d_rsp_valid[lane]) begin
          miss_go[int'(h2d_rsp[lane].cqid)] = 1'b1;
          miss_close(int'(h2d_rsp[lane].cqid));
        end
      end
      if (h2d_data_valid) begin
        miss_data[int'(h2d_data.cqid)] = 1'b1;
        miss_close(int'(h2d_data.cqid));
      end
    end
  end

  function automatic void miss_close(int unsigned cqid);
    if (miss_open[cqid] && miss_go[cqid] && (miss_data[cqid] || !miss_wants_data[cqid])) begin
      miss_open[cqid] = 1'b0;
      misses_open--;
    end
  endfunction

  function automatic longint unsigned bursts_open();
    longint unsigned total = 0;
    for (int p = 0; p < Ports; p++) begin
      total += reads_accepted[p] - reads_done[p] + writes_accepted[p] - writes_done[p];
    end
    return total;
  endfunction

  function automatic longint unsigned accepted_total();
    longint unsigned total = 0;
    for (int p = 0; p < Ports; p++) total += reads_accepted[p] + writes_accepted[p];
    return total;
  endfunction

  // Line k of a region of miss lines, spread over every set but set 0, which holds victims
  function automatic longint unsigned spread_line(longint unsigned region, int k);
    int usable = int'(NumSets) - 1;
    return region + longint'(k / usable) * NumSets + longint'(1 + (k + 31) % usable);
  endfunction

  // Feed read misses until the ports stop accepting them; returns the number pushed
  task automatic flood_until_backpressure(longint unsigned region, int cap, int first_id,
                                          output int pushed, output bit stalled);
    longint unsigned last_accepted = accepted_total();
    int still = 0;
    pushed = 0;
    stalled = 1'b0;
    while (!stalled) begin
      for (int p = 0; p < Ports; p++) begin
        if (pushed < cap && masters[p].ar_queue.size() < 4) begin
          read_line(p, first_id + pushed % 32, spread_line(region, pushed));
          pushed++;
        end
      end
      @(posedge clk);
      if (accepted_total() != last_accepted) begin
        last_accepted = accepted_total();
        still = 0;
      end else begin
        still++;
      end
      if (still >= 300) stalled = 1'b1;
      if (pushed >= cap && still < 300 && masters_idle()) break;
    end
  endtask

  // One channel starved while the others flow; everything completes afterwards
  task automatic test_starve_channel(string channel);
    longint unsigned base = 'hdb_0000;
    longint unsigned clean = base;
    longint unsigned dirty = base + 'h100;
    longint unsigned victims = base + 'h400;
    longint unsigned misses = base + 'h1_0000;
    longint unsigned flood = base + 'h2_0000;
    longint unsigned phase_one = 2000;
    longint unsigned start_msgs[6];
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned snoops_before;
    longint unsigned start_cycle;
    // Misses well inside the MSHRs, so that resources are left for the hits
    int read_misses = NumMshrs / 4 < 16 ? int'(NumMshrs / 4) : 16;
    int write_misses = read_misses;
    int hits = 16;
    bit holds_mshrs = channel == "d2h_req" || channel == "h2d_rsp" || channel == "h2d_data";
    host_knob("rtt", 100);
    host_knob("snoop_delay", 0);
    set_backpressure(100, 100);
    // The hits and the test's own snoops need the lines as warmed, which random snoops of the
    // second agent would change
    for (int k = 1; k < 32; k++) peer_avoid(clean + longint'(k));
    for (int k = 1; k <= 24; k++) peer_avoid(dirty + longint'(k));

    // Clean lines to hit and snoop, dirty lines to snoop, dirty victims to evict
    note($sformatf("%0d MSHRs and %0d replay slots: %0d read and %0d write misses while starved",
                   NumMshrs, Cfg.ReplaySlots, read_misses, write_misses));
    note("warm clean and dirty lines");
    for (int k = 0; k < 32; k++) read_line(k % Ports, k % 16, clean + longint'(k));
    for (int k = 0; k < 32; k++) write_line(k % Ports, 16 + k % 16, dirty + longint'(k));
    for (int k = 0; k < NumWays; k++) write_line(0, k % 16, victims + longint'(k) * NumSets);
    wait_quiet("warm lines");

    // Start the evictions just before the window, so their pulls fall inside it
    // and wait for their reads, which would otherwise hold reorder slots the hits need
    begin
      longint unsigned dirty_before = count_of("dirty_evict");
      evict_by_set(victims, 0);
      for (int c = 0; c < 400 && count_of("dirty_evict") < dirty_before + 4; c++) @(posedge clk);
      for (int c = 0; c < 2000 && (!masters_idle() || bursts_open() != 0); c++) @(posedge clk);
    end
    start_cycle = cycle_count;
    // Held until the checks are done, then released
    u_cxl.set_starve(channel, u_cxl.cycles(), 1_000_000);
    note($sformatf("%s starved", channel));
    for (int c = 0; c < 6; c++) start_msgs[c] = port_msgs[c];
    // Count a GO or data message that the host model put on a starved H2D
    // channel in the cycle before the window as sent before it. The port
    // counter takes such a message one edge after the window opens.
    if (channel == "h2d_rsp" || channel == "h2d_data") begin
      int starved = channel == "h2d_rsp" ? 4 : 5;
      fork
        begin
          clocks(2);
          start_msgs[starved] = port_msgs[starved];
        end
      join_none
    end
    reads_before = reads_total();
    writes_before = writes_total();
    snoops_before = snoop_measured + snoop_conflicts;

    // Misses, full-line write misses, hits and snoops of clean and dirty lines
    for (int k = 0; k < read_misses; k++) read_line(k % Ports, 32 + k, spread_line(misses, k));
    for (int k = 0; k < write_misses; k++) begin
      write_line(k % Ports, 48 + k, spread_line(misses, read_misses + k));
    end
    // Skip set 0, whose dirty line the victims may have pushed out, so 24 lines forward data
    for (int k = 1; k <= 24; k++) begin
      au_host_peer_snoop(clean + longint'(k), int'(SnpData));
      au_host_peer_snoop(dirty + longint'(k), int'(SnpInv));
    end
    for (int k = 0; k < hits; k++) read_line(k % Ports, 64 + k, clean + 25 + longint'(k % 7));
    clocks(int'(phase_one));

    begin
      longint unsigned delta[6];
      string names[6] = '{"D2H req", "D2H rsp", "D2H data", "H2D req", "H2D rsp", "H2D data"};
      string text = "";
      int misses_total = read_misses + write_misses;
      for (int c = 0; c < 6; c++) begin
        delta[c] = port_msgs[c] - start_msgs[c];
        text = {text, $sformatf(" %s %0d", names[c], delta[c])};
      end
      note({"messages while starved:", text});
      note($sformatf("while starved: %0d reads and %0d writes answered, %0d snoops answered",
                     reads_total() - reads_before, writes_total() - writes_before,
                     snoop_measured + snoop_conflicts - snoops_before));
      check(reads_total() - reads_before >= longint'(hits), "read hits waited on the starved channel");

      // What each starved channel must leave flowing
      case (channel)
        "d2h_req": begin
          check(delta[1] >= 24, "snoop responses waited behind starved requests");
          check(delta[2] >= 24, "snoop and eviction data waited behind starved requests");
        end
        "d2h_rsp": begin
          check(delta[1] <= 16, "more snoop responses than credits");
          check(delta[0] >= longint'(misses_total) && delta[5] >= longint'(read_misses),
                "requests and fills stopped");
          check(writes_total() - writes_before >= longint'(write_misses),
                "write misses waited on snoop responses");
        end
        "d2h_data": begin
          check(delta[2] <= 16, "more D2H data than credits");
          check(delta[1] >= 24, "snoop responses without data stopped");
          check(reads_total() - reads_before >= longint'(hits + read_misses), "read misses stopped");
        end
        "h2d_rsp": begin
          check(delta[4] == 0, "GO sent on a starved channel");
          check(delta[0] >= longint'(misses_total), "requests stopped");
          check(delta[1] >= 24, "snoops of clean lines not answered");
        end
        "h2d_data": begin
          check(delta[5] == 0, "data sent on a starved channel");
          check(delta[1] >= 48, "snoops not answered");
          check(writes_total() - writes_before >= longint'(write_misses),
                "full-line write misses stopped");
          check(delta[2] >= 24, "eviction and snoop data stopped");
        end
        default: au_ref_fail({"unknown channel ", channel});
      endcase
    end

    // Read misses that need the channel, until they hold every MSHR and replay slot
    if (holds_mshrs) begin
      int pushed;
      bit stalled;
      int cap = int'(NumMshrs + Cfg.ReplaySlots) + Ports * int'(Cfg.RobSlots) + 64;
      longint unsigned reads_flood = reads_total();
      longint unsigned accepted_flood = 0;
      longint unsigned held;
      for (int p = 0; p < Ports; p++) accepted_flood -= reads_accepted[p];
      note($sformatf("flood of read misses, at most %0d", cap));
      flood_until_backpressure(flood, cap, 96, pushed, stalled);
      for (int p = 0; p < Ports; p++) accepted_flood += reads_accepted[p];
      // Misses behind the channel: unanswered bursts while requests cannot be sent, otherwise
      // requests sent that wait for their GO or data
      held = channel == "d2h_req" ? bursts_open() : longint'(misses_open);
      note($sformatf("%0d read misses pushed, %0d accepted, the ports %s with %0d misses behind the channel",
                     pushed, accepted_flood, stalled ? string'("stalled") :
                     string'("kept accepting"), held));
      check(stalled, "the ports kept accepting with every MSHR held by the starved channel");
      // A port also stops when its reads fill its reorder slots, which on a one-port build
      // with as many slots as MSHRs comes first. One slot is allowed for a slot the port keeps.
      begin
        longint unsigned most_reads = 0;
        for (int p = 0; p < Ports; p++) begin
          if (reads_accepted[p] - reads_done[p] > most_reads) most_reads = reads_accepted[p] - reads_done[p];
        end
        note($sformatf("at most %0d reads open on one port, %0d reorder slots per port",
                       most_reads, Cfg.RobSlots));
        check(held >= longint'(NumMshrs) || most_reads + 1 >= longint'(Cfg.RobSlots), $sformatf(
              "the ports stalled with %0d misses behind the channel, fewer than the MSHRs, and %0d reads open on a port",
              held, most_reads));
      end
      // A read can be answered once its data is in, before its GO, so only the other two
      // channels hold every read
      if (channel != "h2d_rsp") begin
        check(reads_total() == reads_flood, "a read miss completed while its channel was starved");
      end
    end
    u_cxl.set_starve(channel, 0, 0);
    note($sformatf("%s released after %0d cycles", channel, cycle_count - start_cycle));
    wait_quiet("traffic after the starvation");
  endtask

  // Core reset in mid-snoop traffic, and a snoop in the first cycle after the reset sequence
  task automatic test_core_reset_snoop();
    longint unsigned line_addr = 'hdc_0000;
    longint unsigned released;
    host_knob("peer", 1);
    host_knob("peer_rate", 150);
    host_knob("snoop_any_pct", 30);
    host_knob("snoop_delay", 0);
    test_random((1 << Ports) - 1, 200, 64);
    clocks(800);
    note($sformatf("core reset after %0d snoops", count_of("snoop")));
    host_knob("peer", 0);
    core_reset(16);
    released = cycle_count;
    clear_stats();
    clear_response(line_addr);
    au_host_peer_snoop(line_addr, int'(SnpData));
    read_line(0, 1, line_addr + 1);
    while (first_snoop_sent == 0 && cycle_count - released < longint'(NumSets) + 100) begin
      @(posedge clk);
    end
    note($sformatf("first snoop credit %0d cycles after the release, first snoop %0d cycles after it",
                   first_snoop_credit - released, first_snoop_sent - first_snoop_credit));
    check(first_snoop_credit != 0 && first_snoop_credit - released <= longint'(NumSets) + 8,
          "no snoop credit within the reset sequence");
    check(first_snoop_sent == first_snoop_credit + 1, "the snoop was not sent on the first credit");
    wait_quiet("snoop after reset");
    expect_response(line_addr, RspIHitI, "snoop in the first cycle after reset");
    host_knob("peer", 1);
    test_random((1 << Ports) - 1, 100, 64);
  endtask

  // Snoop latency without conflict while every port runs at full load
  task automatic test_perf_snoop_latency();
    longint unsigned pool = 'hde_0000;
    longint unsigned hot = 'he0_0000;
    int pool_lines = 64;
    int hot_lines = 256;
    longint unsigned reads_before;
    longint unsigned writes_before;
    int warmup = 3000;
    int window = 20000;
    int min_snoops = 200;
    host_knob("rtt", LargeBuild ? 180 : 112);
    set_backpressure(100, 100);

    // Snoop targets in E and M, and hot lines per port for hits
    note("warm the snoop targets and the hot lines");
    for (int k = 0; k < pool_lines; k++) begin
      if (k % 2 == 0) read_line(k % Ports, k % 16, pool + longint'(k));
      else write_line(k % Ports, k % 16, pool + longint'(k));
    end
    for (int p = 0; p < Ports; p++) begin
      for (int k = 0; k < hot_lines; k++) write_line(p, k % 16, hot + longint'(p * hot_lines + k));
    end
    wait_quiet("warm lines");

    // Back-to-back hits and random misses on every port, no backpressure
    feeding = 1'b1;
    fork
      begin
        while (feeding) begin
          for (int p = 0; p < Ports; p++) begin
            if (masters[p].ar_queue.size() < 8) begin
              if (test_rng.percent(50)) begin
                read_line(p, int'(test_rng.below(64)), (test_rng.next64() >> 20) & 64'h3f_ffff_ffff);
              end else begin
                read_line(p, int'(test_rng.below(64)),
                          hot + longint'(p * hot_lines) + longint'(test_rng.below(hot_lines)));
              end
            end
            if (masters[p].aw_queue.size() < 8) begin
              write_line(p, int'(test_rng.below(64)),
                         hot + longint'(p * hot_lines) + longint'(test_rng.below(hot_lines)),
                         CacheWriteBack, test_rng.percent(50));
            end
          end
          @(posedge clk);
        end
      end
    join_none
    clocks(warmup);

    // Snoops from the second agent to the targets only
    au_host_peer_range(pool, longint'(pool_lines));
    host_knob("peer_rate", 100);
    host_knob("peer_write_pct", 20);
    host_knob("peer_cur_pct", 50);
    host_knob("snoop_any_pct", 100);
    host_knob("peer", 1);
    clear_snoop_stats();
    reads_before = reads_total();
    writes_before = writes_total();
    clocks(window);
    host_knob("peer", 0);
    feeding = 1'b0;
    note($sformatf("port load over the window: %0d reads and %0d writes per 1,000 cycles and port",
                   (reads_total() - reads_before) * 1000 / longint'(window * Ports),
                   (writes_total() - writes_before) * 1000 / longint'(window * Ports)));
    note($sformatf("%0d snoops without conflict, %0d with one", snoop_measured, snoop_conflicts));
    begin
      longint unsigned mean_centi = snoop_measured == 0 ? 0 :
          snoop_latency_sum * 100 / snoop_measured;
      note($sformatf("MEASURED snoop latency worst %0d cycles, mean %0d.%02d cycles over %0d snoops (target 24)",
                     snoop_worst, mean_centi / 100, mean_centi % 100, snoop_measured));
    end
    check(snoop_measured >= longint'(min_snoops), "too few snoops without conflict were measured");
    check(snoop_worst <= SnoopLatencyTarget, "snoop latency above 24 cycles");
  endtask
`endif
