// Corner-case tests, included in the harness after the device-memory tests

`ifndef AU_TB_SELFTEST
  // Message counts on the CXL.mem channels
  longint unsigned mem_msgs[4];
  longint unsigned m2s_credits_returned[2];
  longint unsigned host_path_beats[2];

  always @(posedge clk) begin
    if (rst_n) begin
      mem_msgs[0] += longint'(m2s_req_valid);
      mem_msgs[1] += longint'(m2s_rwd_valid);
      mem_msgs[2] += longint'(s2m_ndr_valid);
      mem_msgs[3] += longint'(s2m_drs_valid);
      m2s_credits_returned[0] += longint'(m2s_req_credit);
      m2s_credits_returned[1] += longint'(m2s_rwd_credit);
      host_path_beats[0] += longint'(host_bus.rvalid && host_bus.rready);
      host_path_beats[1] += longint'(host_bus.wvalid && host_bus.wready);
    end
  end

  // Testbench backdoor: read one row of a data bank's RAM model
  bit peek_go[Cfg.NumBanks];
  int peek_row[Cfg.NumBanks];
  bit [DataRowBits-1:0] peek_data[Cfg.NumBanks];

  // A gate-level netlist has no behavioural RAM models to reach
`ifndef AU_TB_GATE
  for (genvar bank = 0; bank < Cfg.NumBanks; bank++) begin : g_peek_bank
    always @(negedge clk) begin
      if (peek_go[bank]) begin
        peek_data[bank] = u_dut.u_data_array.gen_bank[bank].u_bank.u_ram.memory_q[peek_row[bank]];
        peek_go[bank] = 1'b0;
      end
    end
  end
`endif

  function automatic int bank_of(longint unsigned line_addr);
    return int'(line_addr % NumSets) % int'(Cfg.NumBanks);
  endfunction

  function automatic int row_of(longint unsigned line_addr, int way);
    return (int'(line_addr % NumSets) >> BankBits) * int'(NumWays) + way;
  endfunction

  task automatic backdoor_peek(longint unsigned line_addr, int way,
                               output bit [DataRowBits-1:0] row);
    int bank = bank_of(line_addr);
    peek_row[bank] = row_of(line_addr, way);
    peek_go[bank] = 1'b1;
    while (peek_go[bank]) @(posedge clk);
    row = peek_data[bank];
  endtask

  // Data bits of a row equal a line value, word by word
  function automatic bit row_holds(bit [DataRowBits-1:0] row, bit [511:0] value);
    for (int word = 0; word < 8; word++) begin
      if (row[word*(au_pkg::WordBits+8)+:64] != value[64*word+:64]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Way of the set whose data row holds the line's value, or -1
  task automatic way_of_line(longint unsigned line_addr, bit [511:0] value, output int way);
    bit [DataRowBits-1:0] row;
    way = -1;
    for (int w = 0; w < int'(NumWays); w++) begin
      backdoor_peek(line_addr, w, row);
      if (row_holds(row, value)) begin
        check(way < 0, $sformatf("line %h found in ways %0d and %0d", line_addr, way, w));
        way = w;
      end
    end
    check(way >= 0, $sformatf("backdoor found no way of set %0d holding line %h",
                              line_addr % NumSets, line_addr));
  endtask

  // Flip the low bits of one word in one way of the line's set
  task automatic backdoor_data_flip_way(longint unsigned line_addr, int way, int word, int bits);
    int bank = bank_of(line_addr);
    backdoor_data_mask[bank] = '0;
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      backdoor_data_mask[bank][word*(au_pkg::WordBits+8)+bit_index] = 1'b1;
    end
    backdoor_data_row[bank] = row_of(line_addr, way);
    backdoor_data_go[bank] = 1'b1;
    while (backdoor_data_go[bank]) @(posedge clk);
  endtask

  // Flip the low bits of one way's tag entry
  task automatic backdoor_tag_flip_way(longint unsigned line_addr, int way, int bits);
    backdoor_tag_mask = '0;
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      backdoor_tag_mask[way*TagWordBits+bit_index] = 1'b1;
    end
    backdoor_tag_set = int'(line_addr % NumSets);
    backdoor_tag_go = 1'b1;
    while (backdoor_tag_go) @(posedge clk);
  endtask

  // Lines of one set
  function automatic longint unsigned set_line(longint unsigned base, int k);
    return base + longint'(k) * NumSets;
  endfunction

  // Fill a set with clean lines and return their values
  task automatic fill_clean(longint unsigned base, output bit [511:0] values[]);
    values = new[NumWays];
    host_knob("grant_s_pct", 0);
    for (int k = 0; k < int'(NumWays); k++) read_line(0, k % 16, set_line(base, k));
    wait_quiet("clean lines in every way of the set");
    for (int k = 0; k < int'(NumWays); k++) values[k] = image_line(set_line(base, k));
  endtask

  // Fill a set with dirty lines written whole, and return their values
  task automatic fill_dirty(longint unsigned base, output bit [511:0] values[]);
    values = new[NumWays];
    for (int k = 0; k < int'(NumWays); k++) begin
      au_tb_axi_txn txn = write_bytes(0, k % 16, set_line(base, k), '1);
      values[k] = apply_write('0, txn);
    end
    wait_quiet("dirty lines in every way of the set");
  endtask

  task automatic expect_info_way(int way, int word, string what);
    bit [31:0] info;
    apb_read(reg_const("ERR_INFO"), info);
    check(int'(info[15:12]) == way, $sformatf("%s: INFO names way %0d, expected %0d", what,
                                               info[15:12], way));
    if (word >= 0) begin
      check(int'(info[10:8]) == word, $sformatf("%s: INFO names word %0d, expected %0d", what,
                                                 info[10:8], word));
    end
  endtask

  // Uncorrectable word in one dirty way of a full set, then every way evicted
  task automatic test_corner_err_victim_full_set();
    longint unsigned base = 'h14_0011;
    int target = int'(NumWays) / 2;
    longint unsigned line_addr = set_line(base, target);
    longint unsigned poison = count_of("poison_data");
    longint unsigned dirty = count_of("dirty_evict");
    longint unsigned filled = cycle_count;
    longint unsigned set_lines[$];
    longint dirty_lost;
    bit [511:0] values[];
    int way;
    for (int k = 0; k < int'(NumWays); k++) set_lines.push_back(set_line(base, k));
    dirty_lost = lost_evictions(set_lines, "dirty_evict");
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(reg_const("CLASS_VICTIM_POISONED"));
    fill_dirty(base, values);
    way_of_line(line_addr, values[target], way);
    note($sformatf("line %h in way %0d of a full set, two bits flipped in word 1", line_addr, way));
    backdoor_data_flip_way(line_addr, way, 1, 2);
    au_ref_expect_error(longint'(line_addr), 1, 0);

    // Twice the ways of clean lines push every dirty line out
    for (int k = 1; k <= 2 * int'(NumWays); k++) read_line(0, k % 16, set_line(base + 'h4_0000, k));
    wait_quiet("evictions");
    expect_evictions("dirty_evict", dirty, dirty_lost, set_lines, longint'(NumWays));
    expect_delta("poison_data", poison, 1);
    check(au_host_line_poisoned(line_addr) != 0, "host holds the evicted line without poison");
    for (int k = 0; k < int'(NumWays); k++) begin
      if (k != target) begin
        longint unsigned other = set_line(base, k);
        bit [511:0] value;
        check(au_host_line_poisoned(other) == 0,
              $sformatf("line %h of another way arrived poisoned", other));
        // A line that the second agent wrote after the fill holds its write
        settled_image(other, value);
        expect_line(value, peer_wrote_since(other, filled) ? peer_last_write[other] : values[k],
                    "line of another way at the host");
      end
    end
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "victim read");
    expect_info_way(way, 1, "victim read");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");
    expect_count(reg_const("CLASS_VICTIM_POISONED"), 1, "poisoned victim count");
    expect_irq("poisoned victim");
    au_ref_forget_line(longint'(line_addr));
  endtask

  // Correctable word in one way of a full set, every way read
  task automatic test_corner_err_correctable_full_set();
    longint unsigned base = 'h14_0112;
    int target = 1;
    longint unsigned line_addr = set_line(base, target);
    longint unsigned requests;
    bit [511:0] values[];
    int way;
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(reg_const("CLASS_DATA_CORRECTED"));
    fill_clean(base, values);
    way_of_line(line_addr, values[target], way);
    note($sformatf("line %h in way %0d of a full set, one bit flipped in word 6", line_addr, way));
    backdoor_data_flip_way(line_addr, way, 6, 1);
    requests = own_count("d2h_req");
    for (int k = 0; k < int'(NumWays); k++) read_line(0, k % 16, set_line(base, k));
    wait_quiet("reads of every way");
    expect_own_delta("d2h_req", requests, 0);
    expect_record(line_addr, reg_const("CLASS_DATA_CORRECTED"), reg_const("SOURCE_ARRAY"),
                  "corrected read");
    expect_info_way(way, 6, "corrected read");
    expect_count(reg_const("CLASS_DATA_CORRECTED"), 1, "corrected data count");
    expect_irq("corrected data");
  endtask

  // Uncorrectable word found by a snoop read in a full set of dirty lines
  task automatic test_corner_err_snoop_uncorrectable();
    longint unsigned base = 'h14_0213;
    int target = int'(NumWays) - 1;
    longint unsigned line_addr = set_line(base, target);
    longint unsigned requests;
    bit [511:0] values[];
    int way;
    // The test's own snoop must find the error, not a random one of the second agent
    peer_avoid(line_addr);
    host_knob("snoop_delay", 0);
    error_log_start(reg_const("CLASS_DATA_UNCORRECT"));
    fill_dirty(base, values);
    way_of_line(line_addr, values[target], way);
    note($sformatf("line %h in way %0d of a full set, two bits flipped in word 2", line_addr, way));
    backdoor_data_flip_way(line_addr, way, 2, 2);
    au_ref_expect_error(longint'(line_addr), 1, 0);
    clear_response(line_addr);
    au_host_peer_snoop(line_addr, int'(SnpInv));
    wait_quiet("snoop of the line");
    expect_response(line_addr, RspIFwdM, "SnpInv of the dirty line");
    check(snoop_fwd_poison.exists(line_addr) && snoop_fwd_poison[line_addr],
          "snoop data of the uncorrectable line carried no poison");
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "snoop read");
    expect_info_way(way, 2, "snoop read");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");
    expect_irq("snoop read");

    note("the other ways keep their data and still hit");
    requests = own_count("d2h_req");
    for (int k = 0; k < int'(NumWays); k++) begin
      if (k != target) read_line(0, k % 16, set_line(base, k));
    end
    wait_quiet("reads of the other ways");
    expect_own_delta("d2h_req", requests, 0);
    au_ref_forget_line(longint'(line_addr));
  endtask

  // Uncorrectable word found by a read hit in a full set of clean lines
  task automatic test_corner_err_read_full_set();
    longint unsigned base = 'h14_0314;
    int target = 0;
    longint unsigned line_addr = set_line(base, target);
    longint unsigned requests;
    longint unsigned reads;
    longint unsigned clean_no_data;
    longint unsigned clean_with_data;
    bit [511:0] values[];
    int way;
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(reg_const("CLASS_DATA_UNCORRECT"));
    fill_clean(base, values);
    way_of_line(line_addr, values[target], way);
    note($sformatf("line %h in way %0d of a full set, two bits flipped in word 7", line_addr, way));
    backdoor_data_flip_way(line_addr, way, 7, 2);
    au_ref_expect_error(longint'(line_addr), 1, 1);

    // CleanEvict is selected for E victims, and the dropped line must still go without data
    apb_write(reg_const("CACHE_CTRL"), reg_const("CLEAN_EVICT"));
    clean_no_data = count_of("clean_evict_no_data");
    clean_with_data = count_of("clean_evict");
    read_line(0, 1, line_addr);
    wait_quiet("failed read");
    check(au_ref_error_count(longint'(line_addr)) >= 1, "read hit did not answer SLVERR");
    au_ref_expect_error(longint'(line_addr), 0, 0);
    note("the dropped line is given up with one CleanEvictNoData");
    expect_delta("clean_evict_no_data", clean_no_data, 1);
    expect_delta("clean_evict", clean_with_data, 0);
    check(au_host_device_holds(line_addr) == 0, "the host still counts the dropped line as held");
    apb_write(reg_const("CACHE_CTRL"), 0);
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "uncorrectable read");
    expect_info_way(way, 7, "uncorrectable read");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");
    expect_irq("uncorrectable read");

    note("the other ways still hit, the dropped line is fetched again");
    requests = own_count("d2h_req");
    for (int k = 0; k < int'(NumWays); k++) begin
      if (k != target) read_line(0, k % 16, set_line(base, k));
    end
    wait_quiet("reads of the other ways");
    expect_own_delta("d2h_req", requests, 0);
    reads = count_of("rd_shared");
    read_line(0, 2, line_addr);
    wait_quiet("refetch");
    expect_delta("rd_shared", reads, 1);
  endtask

  // Uncorrectable word found by a read hit in a clean device-bias line
  task automatic test_corner_err_read_device_line();
    int granule = 14;
    longint unsigned line_addr = dm_line(granule, 5);
    longint unsigned requests;
    longint unsigned fills;
    int way;
    dm_window();
    dm_flip(granule, 1'b1);
    error_log_start(reg_const("CLASS_DATA_UNCORRECT"));
    read_line(0, 1, line_addr);
    wait_quiet("clean device-bias line");
    way_of_line(line_addr, image_line(line_addr), way);
    note($sformatf("device-bias line %h in way %0d, two bits flipped in word 4", line_addr, way));
    backdoor_data_flip_way(line_addr, way, 4, 2);
    au_ref_expect_error(longint'(line_addr), 1, 1);
    requests = count_of("d2h_req");
    read_line(0, 2, line_addr);
    wait_quiet("failed read");
    check(au_ref_error_count(longint'(line_addr)) >= 1, "read hit did not answer SLVERR");
    au_ref_expect_error(longint'(line_addr), 0, 0);
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "uncorrectable read of a device-bias line");
    expect_info_way(way, 4, "uncorrectable read of a device-bias line");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");

    note("the line was dropped without a message, so the next read fills it from memory");
    fills = dm_count("cache_rd");
    read_line(0, 3, line_addr);
    wait_quiet("refill");
    dm_expect_delta("cache_rd", fills, 1);
    expect_delta("d2h_req", requests, 0);
    dm_expect_bias(granule, 1'b1);
  endtask

  // Tag errors in one way of a full set, each with the re-run of the operation
  task automatic test_corner_err_tag_full_set();
    for (int fatal = 0; fatal < 2; fatal++) begin
      longint unsigned base = fatal != 0 ? 'h14_0416 : 'h14_0415;
      int target = fatal != 0 ? int'(NumWays) - 2 : 2;
      longint unsigned line_addr = set_line(base, target);
      int unsigned cls = fatal != 0 ? reg_const("CLASS_TAG_FATAL") : reg_const("CLASS_TAG_CORRECTED");
      longint unsigned reads;
      longint unsigned requests;
      bit [511:0] values[];
      int way;
      // A random snoop of the second agent would take the error away with the line
      peer_avoid(line_addr);
      error_log_start(cls);
      fill_clean(base, values);
      way_of_line(line_addr, values[target], way);
      note($sformatf("line %h in way %0d of a full set, %0d bits flipped in that way's tag",
                     line_addr, way, fatal + 1));
      backdoor_tag_flip_way(line_addr, way, fatal + 1);
      reads = count_of("rd_shared");
      read_line(0, 1, line_addr);
      wait_quiet("read after the tag error");
      // A fatal error loses the way, so the re-run misses and fetches the line again
      expect_delta("rd_shared", reads, fatal != 0 ? 1 : 0);
      expect_record(line_addr, cls, reg_const("SOURCE_TAG"), "tag error");
      expect_info_way(way, -1, "tag error");
      expect_count(cls, 1, "tag error count");
      expect_irq("tag error");
      requests = own_count("d2h_req");
      for (int k = 0; k < int'(NumWays); k++) begin
        if (k != target) read_line(0, k % 16, set_line(base, k));
      end
      read_line(0, 2, line_addr);
      wait_quiet("reads of every way after the repair");
      expect_own_delta("d2h_req", requests, 0);
    end
  endtask

  // Cycle of the first H2D data message for a line
  longint unsigned fill_seen_line;
  longint unsigned fill_seen_cycle;

  always @(posedge clk) begin
    if (rst_n && h2d_data_valid && request_line[int'(h2d_data.cqid)] == fill_seen_line &&
        fill_seen_cycle == 0) begin
      fill_seen_cycle = cycle_count;
    end
  end

  // Bits flipped in the row of a fill while the fill writes it
  task automatic test_corner_err_fill_race();
    int offsets[8] = '{0, 1, 2, 3, 4, 6, 8, 12};
    int landed[2];
    for (int bits = 1; bits <= 2; bits++) begin
      int unsigned cls = bits == 1 ? reg_const("CLASS_DATA_CORRECTED") :
          reg_const("CLASS_DATA_UNCORRECT");
      landed[bits-1] = 0;
      error_log_start(cls);
      for (int k = 0; k < 8; k++) begin
        longint unsigned base = 'h14_0520 + longint'(bits * 8 + k);
        longint unsigned line_addr = set_line(base, int'(NumWays) - 1);
        bit [511:0] values[];
        bit [DataRowBits-1:0] row;
        bit used[];
        int free_way = -1;

        // Every way but one holds a known line, so the fill takes the free way. The backdoor
        // search needs every line of the set where it was filled, which random snoops of the
        // second agent would take.
        for (int j = 0; j < int'(NumWays); j++) peer_avoid(set_line(base, j));
        values = new[NumWays];
        used = new[NumWays];
        for (int w = 0; w < int'(NumWays); w++) used[w] = 1'b0;
        for (int j = 0; j + 1 < int'(NumWays); j++) read_line(0, j % 16, set_line(base, j));
        wait_quiet("all ways but one");
        for (int j = 0; j + 1 < int'(NumWays); j++) begin
          int way;
          way_of_line(set_line(base, j), image_line(set_line(base, j)), way);
          if (way >= 0) used[way] = 1'b1;
        end
        for (int w = 0; w < int'(NumWays); w++) if (!used[w] && free_way < 0) free_way = w;
        check(free_way >= 0, "no free way left for the fill");
        if (free_way < 0) continue;

        // Flip the row of the free way a few cycles after the fill data arrives
        fill_seen_line = line_addr;
        fill_seen_cycle = 0;
        au_ref_expect_error(longint'(line_addr), bits == 2, 0);
        read_line(0, 1, line_addr);
        while (fill_seen_cycle == 0) @(posedge clk);
        while (cycle_count < fill_seen_cycle + longint'(offsets[k])) @(posedge clk);
        backdoor_data_flip_way(line_addr, free_way, 0, bits);
        wait_quiet("fill");

        // The flip survives only when it came after the fill wrote the row
        backdoor_peek(line_addr, free_way, row);
        begin
          bit overwritten = row_holds(row, image_line(line_addr));
          bit kept = row_holds(row ^ backdoor_data_mask[bank_of(line_addr)], image_line(line_addr));
          check(overwritten || kept, $sformatf("line %h is not in the free way %0d after its fill",
                                               line_addr, free_way));
          if (kept) landed[bits-1]++;
          note($sformatf("flip %0d cycles after the fill data of line %h: %s", offsets[k],
                         line_addr, kept ? string'("kept") : string'("overwritten by the fill")));
        end
        read_line(0, 2, line_addr);
        wait_quiet("read of the filled line");
        for (int j = 0; j + 1 < int'(NumWays); j++) peer_avoid(set_line(base, j), 1'b0);
      end
      note($sformatf("%0d-bit flips: %0d of 8 came after the fill wrote the row", bits,
                     landed[bits-1]));
      expect_count(cls, landed[bits-1], "errors counted for the flips kept in the array");

      // A clean line with an uncorrectable word was dropped, so a read fetches it again
      if (bits == 2) begin
        longint unsigned reads = count_of("rd_shared");
        for (int k = 0; k < 8; k++) begin
          read_line(0, 3, set_line('h14_0520 + longint'(bits * 8 + k), int'(NumWays) - 1));
        end
        wait_quiet("reads after the uncorrectable flips");
        expect_delta("rd_shared", reads, longint'(landed[1]));
      end
      for (int k = 0; k < 8; k++) begin
        peer_avoid(set_line('h14_0520 + longint'(bits * 8 + k), int'(NumWays) - 1), 1'b0);
      end
    end
  endtask

  // D2H requests of one line, by opcode
  longint unsigned watch_line;
  int unsigned watch_requests[16];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid[lane] && longint'(d2h_req[lane].addr) == watch_line) begin
          watch_requests[int'(d2h_req[lane].opcode)]++;
        end
      end
    end
  end

  function automatic void watch_start(longint unsigned line_addr);
    watch_line = line_addr;
    for (int opcode = 0; opcode < 16; opcode++) watch_requests[opcode] = 0;
  endfunction

  function automatic int unsigned watch_total();
    int unsigned total = 0;
    for (int opcode = 0; opcode < 16; opcode++) total += watch_requests[opcode];
    return total;
  endfunction

  // Wait for one read of a line to be taken and answered while the host holds other work
  task automatic wait_line_read(longint unsigned line_addr, string what);
    longint unsigned start = cycle_count;
    while (au_ref_line_busy(longint'(line_addr)) == 0 && cycle_count - start < 1000) @(posedge clk);
    while (au_ref_line_busy(longint'(line_addr)) != 0 && cycle_count - start < 4000) @(posedge clk);
    check(cycle_count - start < 4000, {what, ": not answered within 4,000 cycles"});
  endtask

  // DirtyEvicts of a group of sets that the host holds before their pull
  function automatic int held_evicts(longint unsigned base, int sets);
    int parked = 0;
    for (int j = 0; j < sets; j++) begin
      for (int k = 0; k < int'(NumWays); k++) parked += au_host_parked(set_line(base + longint'(j), k));
    end
    return parked;
  endfunction

  // DirtyEvicts of a run of lines that the host holds before their pull
  function automatic int held_run(longint unsigned base, int lines);
    int parked = 0;
    for (int k = 0; k < lines; k++) parked += au_host_parked(base + longint'(k));
    return parked;
  endfunction

  task automatic wait_held(longint unsigned victim_base, int victim_sets, longint unsigned walk_base,
                           int walk_lines, int target, output int held);
    longint unsigned changed = cycle_count;
    int last = -1;
    held = 0;
    while (held < target && cycle_count - changed < 1000) begin
      @(posedge clk);
      held = held_evicts(victim_base, victim_sets) + held_run(walk_base, walk_lines);
      if (held != last) changed = cycle_count;
      last = held;
    end
  endtask

  // Uncorrectable word in a clean line read while the eviction entries hold DirtyEvicts and a
  // clean waits for one, then again after the entries have drained
  task automatic test_corner_scrub_no_evict_entry();
    longint unsigned base = 'h18_0031;
    longint unsigned victim_base = 'h18_1005;
    longint unsigned walk_base = 'h18_3040;
    int entries = int'(Cfg.NumEvicts);
    int victim_sets = (entries + int'(NumWays) - 1) / int'(NumWays);
    int target = int'(NumWays) - 3;
    int word = 3;
    int hold_window = 1000;
    longint unsigned line_addr = set_line(base, target);
    longint unsigned dirty;
    longint unsigned clean_no_data;
    longint unsigned clean_with_data;
    longint unsigned requests;
    longint unsigned reads;
    longint unsigned start_cycle;
    bit [31:0] status;
    int errors_before;
    int misses = 0;
    int held;
    int victims_held;
    bit [511:0] values[];
    bit [511:0] dirty_values[];
    int way;
    set_backpressure(100, 100);
    fill_clean(base, values);
    way_of_line(line_addr, values[target], way);

    // Every way of the victim sets dirty, a run of dirty lines for a clean, every DirtyEvict held
    for (int j = 0; j < victim_sets; j++) fill_dirty(victim_base + longint'(j), dirty_values);
    for (int k = 0; k < entries; k++) write_line(k % Ports, k % 16, walk_base + longint'(k));
    wait_quiet("dirty lines for the clean");
    for (int j = 0; j < victim_sets; j++) begin
      for (int k = 0; k < int'(NumWays); k++) begin
        au_host_hold(set_line(victim_base + longint'(j), k), int'(D2hDirtyEvict));
      end
    end
    for (int k = 0; k < entries; k++) au_host_hold(walk_base + longint'(k), int'(D2hDirtyEvict));

    // Consecutive misses to a full set take every way in turn, so each one evicts a dirty line
    note($sformatf("%0d read misses to %0d sets of dirty lines", entries, victim_sets));
    dirty = count_of("dirty_evict");
    reads = reads_total();
    start_cycle = cycle_count;
    for (int j = 0; j < victim_sets; j++) begin
      for (int k = 0; k < int'(NumWays) && misses < entries; k++) begin
        read_line(misses % Ports, misses % 16, set_line(victim_base + longint'(j), int'(NumWays) + k));
        misses++;
      end
    end
    wait_held(victim_base, victim_sets, walk_base, entries, entries, victims_held);
    note($sformatf("%0d DirtyEvicts of victims held, %0d of %0d reads answered, after %0d cycles",
                   victims_held, reads_total() - reads, misses, cycle_count - start_cycle));

    // A clean of the dirty run takes whatever entries the victims leave. Its steps wait only for
    // misses on their lines, fills and free entries, so write-backs still unsent once the count
    // stops growing show that no entry is free.
    apb_write(reg_const("IRQ_STATUS"), reg_const("IRQ_MAINT_DONE"));
    apb_write(reg_const("MAINT_BASE_LO"), 32'(walk_base << 6));
    apb_write(reg_const("MAINT_BASE_HI"), 32'(walk_base >> 26));
    apb_write(reg_const("MAINT_LINES_LO"), 32'(entries));
    apb_write(reg_const("MAINT_LINES_HI"), 32'h0);
    walk_start(walk_base, longint'(entries));
    apb_write(reg_const("MAINT_CMD"), reg_const("MAINT_OP_CLEAN") | reg_const("MAINT_CMD_START"));
    wait_held(victim_base, victim_sets, walk_base, entries, entries, held);
    note($sformatf("%0d DirtyEvicts held in all, %0d of them of the clean, %0d of %0d entries",
                   held, held - victims_held, held, entries));
    check(held == entries - int'(Cfg.EvictDmReserve),
          $sformatf("%0d DirtyEvicts held for %0d eviction entries, %0d kept for device memory",
                    held, entries, Cfg.EvictDmReserve));
    check(held_run(walk_base, entries) < entries,
          "the clean sent every write-back, so the eviction entries never ran out");
    expect_delta("dirty_evict", dirty, longint'(held));

    note($sformatf("line %h in way %0d of a full set, two bits flipped in word %0d", line_addr,
                   way, word));
    error_log_start(reg_const("CLASS_DATA_UNCORRECT"));
    watch_start(line_addr);
    clean_no_data = count_of("clean_evict_no_data");
    clean_with_data = count_of("clean_evict");
    backdoor_data_flip_way(line_addr, way, word, 2);
    au_ref_expect_error(longint'(line_addr), 1, 2);
    errors_before = au_ref_error_count(longint'(line_addr));

    // Each read answers SLVERR, and its scrub finds no entry
    for (int attempt = 0; attempt < 2; attempt++) begin
      read_line(0, 1 + attempt, line_addr);
      wait_line_read(line_addr, $sformatf("read %0d of the line", attempt + 1));
      clocks(hold_window);
    end
    note($sformatf("%0d SLVERR beats, %0d requests of the line while the entries were held",
                   au_ref_error_count(longint'(line_addr)) - errors_before, watch_total()));
    check(au_ref_error_count(longint'(line_addr)) - errors_before >= 2,
          "reads of the line did not answer SLVERR");
    check(watch_total() == 0, "a request of the line was sent while no eviction entry was free");
    expect_delta("clean_evict_no_data", clean_no_data, 0);
    expect_delta("clean_evict", clean_with_data, 0);
    expect_delta("dirty_evict", dirty, longint'(held));
    check(au_host_device_holds(line_addr) != 0,
          "the host no longer counts the line as held, although no eviction was sent");
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "read with the entries held");
    expect_info_way(way, word, "read with the entries held");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 2, "uncorrectable data count");
    expect_irq("read with the entries held");

    note("host releases the DirtyEvicts");
    for (int j = 0; j < victim_sets; j++) begin
      for (int k = 0; k < int'(NumWays); k++) au_host_release(set_line(victim_base + longint'(j), k));
    end
    for (int k = 0; k < entries; k++) au_host_release(walk_base + longint'(k));
    start_cycle = cycle_count;
    do begin
      apb_read(reg_const("MAINT_STATUS"), status);
    end while ((status & (reg_const("MAINT_STATUS_PENDING") | reg_const("MAINT_STATUS_BUSY"))) != 0
               && cycle_count - start_cycle < 20000);
    check((status & reg_const("MAINT_STATUS_BUSY")) == 0, "the clean did not end after the release");
    walk_active = 1'b0;
    apb_write(reg_const("IRQ_STATUS"), reg_const("IRQ_MAINT_DONE"));
    wait_quiet("evictions");
    expect_delta("dirty_evict", dirty, longint'(misses + entries));
    check(watch_total() == 0, "a request of the line was sent after the release without a read");
    check(au_host_device_holds(line_addr) != 0, "the line left the cache without a read");

    note("read of the line with entries free");
    error_log_start(reg_const("CLASS_DATA_UNCORRECT"));
    au_ref_expect_error(longint'(line_addr), 1, 1);
    errors_before = au_ref_error_count(longint'(line_addr));
    read_line(0, 3, line_addr);
    wait_quiet("read and scrub");
    check(au_ref_error_count(longint'(line_addr)) > errors_before,
          "read after the release did not answer SLVERR");
    au_ref_expect_error(longint'(line_addr), 0, 0);
    check(watch_requests[int'(D2hCleanEvictNoData)] == 1 && watch_total() == 1,
          $sformatf("%0d requests of the line after the read, expected one CleanEvictNoData",
                    watch_total()));
    check(au_host_device_holds(line_addr) == 0, "the host still counts the scrubbed line as held");
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "read with entries free");
    expect_info_way(way, word, "read with entries free");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");
    expect_count(reg_const("CLASS_VICTIM_POISONED"), 0, "poisoned victim count");
    expect_irq("read with entries free");

    note("the other ways still hit, the scrubbed line is fetched again");
    requests = count_of("d2h_req");
    for (int k = 0; k < int'(NumWays); k++) begin
      if (k != target) read_line(0, k % 16, set_line(base, k));
    end
    wait_quiet("reads of the other ways");
    expect_delta("d2h_req", requests, 0);
    read_line(0, 4, line_addr);
    wait_quiet("refetch");
    expect_delta("d2h_req", requests, 1);
    check(watch_requests[int'(D2hRdShared)] == 1, "the scrubbed line was not fetched again");

    note("every dirty line read back, from the cache or from host memory");
    for (int j = 0; j < victim_sets; j++) begin
      for (int k = 0; k < int'(NumWays); k++) begin
        read_line(k % Ports, 32 + k % 16, set_line(victim_base + longint'(j), k));
      end
    end
    for (int k = 0; k < entries; k++) read_line(k % Ports, 48 + k % 16, walk_base + longint'(k));
    wait_quiet("reads of the dirty lines");
  endtask

  // Accelerator traffic beside a starved or held CXL.mem channel
  task automatic corner_background(longint unsigned host_lines, int granule, int count);
    for (int k = 0; k < count; k++) begin
      read_line(k % Ports, k % 16, host_lines + longint'(k % 24));
      write_line(k % Ports, 16 + k % 16, host_lines + 'h100 + longint'(k % 24), CacheWriteBack,
                 k % 3 != 0);
      read_line(k % Ports, 32 + k % 16, host_lines + 'h1000 + longint'(k));
      read_line(k % Ports, 48 + k % 16, dm_line(granule, 64 + k));
    end
  endtask

  // One S2M channel starved while M2S requests arrive and the accelerator side goes on
  task automatic test_corner_starve_s2m(string channel);
    int host_granule = 6;
    int device_granule = 7;
    longint unsigned host_lines = 'h15_0000;
    int writes = 32;
    int reads = 32;
    longint unsigned start_msgs[4];
    longint unsigned start_cpl;
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned snoops_before;
    longint unsigned cache_before;
    longint unsigned evicts_before;
    longint unsigned start_cycle;
    string names[4] = '{"M2S req", "M2S rwd", "S2M NDR", "S2M DRS"};
    string text = "";
    dm_window();
    dm_flip(device_granule, 1'b1);
    set_backpressure(100, 100);
    host_knob("snoop_delay", 0);
    for (int k = 0; k < 24; k++) read_line(k % Ports, k % 16, host_lines + longint'(k));
    wait_quiet("warm host lines");

    start_cycle = cycle_count;
    u_m2s.set_starve(channel, cycle_count, 1_000_000);
    note($sformatf("%s starved, %0d host writes and %0d host reads arrive", channel, writes,
                   reads));
    for (int c = 0; c < 4; c++) start_msgs[c] = mem_msgs[c];
    reads_before = reads_total();
    writes_before = writes_total();
    snoops_before = count_of("snoop_rsp");
    cache_before = dm_count("cache_rd");
    evicts_before = count_of("clean_evict_no_data");
    for (int k = 0; k < writes; k++) begin
      au_dm_cpu_write(longint'(dm_line(k % 2 == 0 ? host_granule : device_granule, k)),
                      k % 4 == 1 ? 64'h00ff_00ff_00ff_00ff : -1);
    end
    for (int k = 0; k < reads; k++) begin
      au_dm_cpu_read(longint'(dm_line(k % 2 == 0 ? host_granule : device_granule, 32 + k)),
                     k % 4 == 3 ? DmSnpNone : DmSnpCur);
    end
    corner_background(host_lines, device_granule, 32);
    for (int k = 0; k < 16; k++) au_host_peer_snoop(host_lines + longint'(k), int'(SnpData));
    evict_by_set(host_lines + 'h2000, 0);
    clocks(3000);

    for (int c = 0; c < 4; c++) text = {text, $sformatf(" %s %0d", names[c], mem_msgs[c] - start_msgs[c])};
    note({"CXL.mem messages while starved:", text});
    note($sformatf("while starved: %0d reads and %0d writes answered, %0d snoops answered, %0d cache-path reads",
                   reads_total() - reads_before, writes_total() - writes_before,
                   count_of("snoop_rsp") - snoops_before, dm_count("cache_rd") - cache_before));
    check(reads_total() - reads_before >= 3 * 32, "accelerator reads stopped");
    check(writes_total() - writes_before >= 32, "accelerator writes stopped");
    check(count_of("snoop_rsp") - snoops_before >= 16, "snoops stopped");
    check(dm_count("cache_rd") - cache_before >= 32, "device-bias fills stopped");
    check(count_of("clean_evict_no_data") - evicts_before >= longint'(NumWays), "evictions stopped");
    if (channel == "s2m_ndr") begin
      check(mem_msgs[2] - start_msgs[2] <= 16, "more S2M NDR than credits");
      check(mem_msgs[3] - start_msgs[3] >= longint'(reads), "host reads stopped behind NDR credits");
    end else begin
      check(mem_msgs[3] - start_msgs[3] <= 16, "more S2M DRS than credits");
      check(mem_msgs[2] - start_msgs[2] >= longint'(writes), "host writes stopped behind DRS credits");
    end
    u_m2s.set_starve(channel, 0, 0);
    note($sformatf("%s released after %0d cycles", channel, cycle_count - start_cycle));
    dm_wait_host("host accesses after the starvation");
    check(mem_msgs[2] - start_msgs[2] == longint'(writes), "NDR count differs from the host writes");
    check(mem_msgs[3] - start_msgs[3] == longint'(reads), "DRS count differs from the host reads");
  endtask

  // M2S requests or requests with data held by the host while the block's other traffic goes on
  task automatic test_corner_hold_m2s(string channel);
    int host_granule = 8;
    int device_granule = 9;
    longint unsigned host_lines = 'h15_8000;
    int count = 24;
    longint unsigned start_msgs[4];
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned snoops_before;
    longint unsigned cache_before;
    longint unsigned evicts_before;
    longint unsigned start_cycle;
    dm_window();
    dm_flip(device_granule, 1'b1);
    set_backpressure(100, 100);
    host_knob("snoop_delay", 0);
    for (int k = 0; k < 24; k++) read_line(k % Ports, k % 16, host_lines + longint'(k));
    wait_quiet("warm host lines");

    start_cycle = cycle_count;
    u_m2s.set_starve(channel, cycle_count, 1_000_000);
    note($sformatf("host holds its %s messages", channel));
    for (int c = 0; c < 4; c++) start_msgs[c] = mem_msgs[c];
    reads_before = reads_total();
    writes_before = writes_total();
    snoops_before = count_of("snoop_rsp");
    cache_before = dm_count("cache_rd");
    evicts_before = count_of("clean_evict_no_data");
    for (int k = 0; k < count; k++) begin
      if (channel == "m2s_req") begin
        au_dm_cpu_read(longint'(dm_line(k % 2 == 0 ? host_granule : device_granule, k)), DmSnpCur);
      end else begin
        au_dm_cpu_write(longint'(dm_line(k % 2 == 0 ? host_granule : device_granule, k)), -1);
      end
    end
    corner_background(host_lines, device_granule, 32);
    for (int k = 0; k < 16; k++) au_host_peer_snoop(host_lines + longint'(k), int'(SnpInv));
    evict_by_set(host_lines + 'h2000, 0);
    clocks(3000);

    note($sformatf("while held: %0d reads and %0d writes answered, %0d snoops, %0d cache-path reads",
                   reads_total() - reads_before, writes_total() - writes_before,
                   count_of("snoop_rsp") - snoops_before, dm_count("cache_rd") - cache_before));
    check(reads_total() - reads_before >= 3 * 32, "accelerator reads stopped");
    check(writes_total() - writes_before >= 32, "accelerator writes stopped");
    check(count_of("snoop_rsp") - snoops_before >= 16, "snoops stopped");
    check(dm_count("cache_rd") - cache_before >= 32, "device-bias fills stopped");
    check(count_of("clean_evict_no_data") - evicts_before >= longint'(NumWays), "evictions stopped");
    u_m2s.set_starve(channel, 0, 0);
    note($sformatf("%s released after %0d cycles", channel, cycle_count - start_cycle));
    dm_wait_host("host accesses after the hold");
    check(mem_msgs[channel == "m2s_req" ? 3 : 2] - start_msgs[channel == "m2s_req" ? 3 : 2] ==
          longint'(count), "not every held request was answered once");
  endtask

  // Every snoop credit held by snoops that wait for fills, while the ports run
  task automatic test_corner_snoop_credits_full();
    longint unsigned waiting = 'h16_0000;
    longint unsigned clean = 'h16_1000;
    longint unsigned hot = 'h16_2000;
    int credits = int'(Cfg.H2dReqCredits);
    longint unsigned go_before;
    longint unsigned snoops_before;
    longint unsigned rsp_before;
    longint unsigned reads_before;
    longint unsigned start_cycle;
    set_backpressure(100, 100);
    host_knob("snoop_delay", 0);
    host_knob("rtt", 60);
    // The host releases a line at its GO, so it can snoop the line before the data is sent
    host_knob("go_release_pct", 100);
    for (int k = 0; k < credits; k++) read_line(k % Ports, k % 16, clean + longint'(k));
    for (int k = 0; k < 16; k++) read_line(k % Ports, 16 + k % 16, hot + longint'(k));
    wait_quiet("warm lines");

    // Partial write misses (RdOwn) that get their GO and no data, then a snoop of each. Writes
    // take no reorder slot, so the read hits below still find one on every build.
    start_cycle = cycle_count;
    u_cxl.set_starve("h2d_data", u_cxl.cycles(), 1_000_000);
    go_before = count_of("go");
    for (int k = 0; k < credits; k++) begin
      write_line(k % Ports, 32 + k, waiting + longint'(k), CacheWriteBack, 1'b0);
    end
    while (count_of("go") < go_before + longint'(credits) && cycle_count - start_cycle < 4000) begin
      @(posedge clk);
    end
    check(count_of("go") >= go_before + longint'(credits), "the misses did not get their GO");
    snoops_before = port_msgs[3];
    rsp_before = port_msgs[1];
    for (int k = 0; k < credits; k++) au_host_peer_snoop(waiting + longint'(k), int'(SnpData));
    clocks(200);
    note($sformatf("%0d snoops sent, %0d answered", port_msgs[3] - snoops_before,
                   port_msgs[1] - rsp_before));
    check(port_msgs[3] - snoops_before == longint'(credits), "not every snoop credit was used");

    note("snoops of clean lines wait for a credit while the ports run");
    for (int k = 0; k < credits; k++) au_host_peer_snoop(clean + longint'(k), int'(SnpData));
    reads_before = reads_total();
    for (int k = 0; k < 64; k++) read_line(k % Ports, 64 + k % 32, hot + longint'(k % 16));
    clocks(1500);
    note($sformatf("%0d snoops sent in all, %0d read hits answered", port_msgs[3] - snoops_before,
                   reads_total() - reads_before));
    check(port_msgs[3] - snoops_before == longint'(credits), "a snoop was sent without a credit");
    check(port_msgs[1] == rsp_before, "a snoop waiting for its fill was answered");
    check(reads_total() - reads_before >= 64, "read hits waited while every snoop credit was held");
    u_cxl.set_starve("h2d_data", 0, 0);
    note($sformatf("H2D data released after %0d cycles", cycle_count - start_cycle));
    wait_quiet("snoops after the fills");
    check(port_msgs[3] - snoops_before == longint'(2 * credits), "a queued snoop was never sent");
    check(port_msgs[1] - rsp_before == longint'(2 * credits), "a snoop was not answered");
  endtask

  // CleanEvict of an E line answered with GO-WritePullDrop while the peer takes the line
  task automatic test_corner_clean_evict_drop();
    longint unsigned base = 'h17_0021;
    int lines = int'(Cfg.NumEvicts) + 4;
    longint unsigned clean = count_of("clean_evict");
    longint unsigned drops = count_of("go_pull_drop");
    longint unsigned pulls = count_of("go_pull");
    longint unsigned pull_data = count_of("pull_data");
    longint unsigned drop_lines[$];
    longint lost;
    longint substituted;
    longint line_lost[];
    line_lost = new[lines];
    for (int k = 0; k < lines; k++) begin
      longint unsigned one_line[$] = '{base + longint'(k)};
      drop_lines.push_back(base + longint'(k));
      line_lost[k] = lost_evictions(one_line, "clean_evict");
    end
    lost = lost_evictions(drop_lines, "clean_evict");
    substituted = lines_count(drop_lines, "clean_substituted");
    apb_write(reg_const("CACHE_CTRL"), reg_const("CLEAN_EVICT"));
    host_knob("grant_s_pct", 0);
    set_backpressure(100, 100);
    note($sformatf("%0d E lines, each evicted with CleanEvict and answered GO-WritePullDrop", lines));
    for (int k = 0; k < lines; k++) read_line(0, k % 16, base + longint'(k));
    wait_quiet("E lines");
    for (int k = 0; k < lines; k++) begin
      longint unsigned line_addr = base + longint'(k);
      longint unsigned sent = count_of("clean_evict");
      longint unsigned one_line[$] = '{line_addr};
      au_host_inject_pull_drop(line_addr);
      au_host_inject_delay(line_addr, 200);
      evict_by_set(line_addr, k);
      // A line that a random snoop of the second agent took has no eviction to wait for
      while (au_host_line_busy(line_addr) == 0 && count_of("clean_evict") < sent + 4 * NumWays &&
             lost_evictions(one_line, "clean_evict") == line_lost[k]) begin
        @(posedge clk);
      end
      check(au_host_line_busy(line_addr) != 0 || lost_evictions(one_line, "clean_evict") != line_lost[k],
            $sformatf("no eviction of line %h was sent", line_addr));
      // The peer takes the line before the drop reaches the block
      au_host_peer_write(line_addr);
    end
    wait_quiet("evictions and peer writes");
    note($sformatf("%0d CleanEvicts, %0d GO-WritePullDrop, %0d GO-WritePull, %0d pulled lines",
                   count_of("clean_evict") - clean, count_of("go_pull_drop") - drops,
                   count_of("go_pull") - pulls, count_of("pull_data") - pull_data));
    // A line that a random SnpData left in S leaves with CleanEvictNoData, which has no pull
    substituted = lines_count(drop_lines, "clean_substituted") - substituted;
    expect_evictions("go_pull_drop", drops - longint'(substituted), lost, drop_lines, longint'(lines),
                     1'b1, "clean_evict");
    check(count_of("pull_data") - pull_data == count_of("go_pull") - pulls,
          "data was sent for a CleanEvict answered with a drop");

    note("the accelerator reads the lines the peer wrote");
    for (int k = 0; k < lines; k++) read_line(0, k % 16, base + longint'(k));
    wait_quiet("reads after the drops");
    apb_write(reg_const("CACHE_CTRL"), 32'h0);
  endtask

  // Wait for the flip-done interrupt
  task automatic wait_flip_irq(int granule);
    longint unsigned start = cycle_count;
    while (!irq && cycle_count - start < dm_flip_timeout) @(posedge clk);
    if (!irq) dm_abort($sformatf("flip of granule %0d not reported within %0d cycles", granule,
                                 dm_flip_timeout));
  endtask

  // Host reads of every dirty line in the first cycles after a flip to host bias is reported
  task automatic test_corner_flip_host_read();
    int granule = 13;
    int lines = 16;
    int pending_b;
    int unsigned b_latency = 300;
    longint unsigned reported;
    longint unsigned writes;
    bit cancelled;
    dm_window();
    dm_flip(granule, 1'b1);
    set_backpressure(100, 100);
    for (int k = 0; k < lines; k++) begin
      write_line(k % Ports, k, dm_line(granule, 5 * k), CacheWriteBack, k % 2 == 0);
    end
    wait_quiet("dirty device-bias lines");

    // Slow B responses, so the write-backs are still open at the report
    void'($value$plusargs("corner_b_latency=%d", b_latency));
    u_cache_mem.min_latency = b_latency;
    u_cache_mem.max_latency = b_latency + 100;
    writes = dm_count("cache_wr");
    apb_write(reg_const("IRQ_STATUS"), 32'hffff_ffff);
    apb_write(reg_const("IRQ_ENABLE"), 32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_DONE_SHIFT"));
    dm_flip_start(granule, 1'b0);
    wait_flip_irq(granule);
    reported = cycle_count;
    pending_b = u_cache_mem.b_jobs.size();
    au_dm_bias_set(granule, BiasHost);
    for (int k = 0; k < lines; k++) begin
      au_dm_cpu_read(longint'(dm_line(granule, 5 * k)), k % 3 == 0 ? DmSnpData :
                     k % 3 == 1 ? DmSnpCur : DmSnpNone);
    end
    note($sformatf("flip reported with %0d of %0d write-backs still waiting for B, host reads sent",
                   pending_b, dm_count("cache_wr") - writes));
    check(dm_count("cache_wr") - writes == longint'(lines),
          "the flip was reported before every dirty line was written back");
    dm_wait_host("host reads after the report");
    note($sformatf("host reads done %0d cycles after the report", cycle_count - reported));
    u_cache_mem.min_latency = 4;
    u_cache_mem.max_latency = 60;
    dm_flip_wait(granule, cancelled);
    check(!cancelled, "the flip to host bias was reported cancelled");
    apb_write(reg_const("IRQ_ENABLE"), 32'h0);
  endtask

  // Host accesses to recalled lines in the first cycles after a flip to device bias
  task automatic test_corner_recall_m2s();
    int granule = 14;
    longint unsigned requests;
    longint unsigned flips;
    bit cancelled;
    dm_window();
    for (int k = 0; k < 8; k++) au_dm_cpu_store(longint'(dm_line(granule, 2 * k)), -1);
    for (int k = 0; k < 4; k++) au_dm_cpu_read(longint'(dm_line(granule, 2 * k + 1)), DmSnpData);
    dm_wait_host("CPU stores and reads");
    check(au_dm_cpu_copies(granule) == 12,
          $sformatf("the CPU holds %0d lines, expected 12", au_dm_cpu_copies(granule)));
    apb_write(reg_const("IRQ_STATUS"), 32'hffff_ffff);
    apb_write(reg_const("IRQ_ENABLE"), 32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_DONE_SHIFT"));
    dm_flip_start(granule, 1'b1);
    wait_flip_irq(granule);
    au_dm_bias_set(granule, BiasDevice);
    check(au_dm_cpu_copies(granule) == 0, "the CPU kept a copy of a recalled line");

    note("non-caching host reads and writes of the recalled lines at once");
    requests = dm_count("dev_req");
    flips = dm_count("recall");
    for (int k = 0; k < 4; k++) au_dm_cpu_read(longint'(dm_line(granule, 2 * k)), DmSnpCur);
    for (int k = 4; k < 8; k++) au_dm_cpu_write(longint'(dm_line(granule, 2 * k)), -1);
    for (int k = 0; k < 4; k++) au_dm_cpu_read(longint'(dm_line(granule, 2 * k + 1)), DmSnpNone);
    for (int k = 0; k < 8; k++) read_line(k % Ports, k, dm_line(granule, 2 * k), CacheWriteBack);
    dm_wait_host("host accesses after the recall");
    wait_quiet("accelerator reads of the recalled lines");
    dm_flip_wait(granule, cancelled);
    check(!cancelled, "the flip to device bias was reported cancelled");
    dm_expect_delta("dev_req", requests, 0);
    dm_expect_delta("recall", flips, 0);
    dm_expect_bias(granule, 1'b1);
    apb_write(reg_const("IRQ_ENABLE"), 32'h0);
  endtask

  // Sustained M2S read and write rate to clean lines of a host-bias and a device-bias granule
  task automatic test_perf_m2s_rate();
    int host_granule = 16;
    int device_granule = 17;
    int depth = 128;
    int warmup = 500;
    int window = 4000;
    dm_window();
    dm_flip(device_granule, 1'b1);
    note($sformatf("memory latency %0d to %0d cycles on both masters, %0d M2S request and %0d request-with-data credits",
                   u_host_mem.min_latency, u_host_mem.max_latency, Cfg.M2sReqCredits,
                   Cfg.M2sRwdCredits));
    for (int pass = 0; pass < 4; pass++) begin
      bit write = pass % 2 != 0;
      int granule = pass < 2 ? host_granule : device_granule;
      longint unsigned done_before;
      longint unsigned credits_before;
      longint unsigned beats_before;
      int beat_milli;
      longint unsigned occupancy = 0;
      longint unsigned start;
      int issued = 0;
      int rate_milli;
      int credit_milli;
      string kind = {write ? string'("write") : string'("read"),
                     pass < 2 ? string'(" to host-bias") : string'(" to device-bias")};
      feeding = 1'b1;
      fork
        begin
          while (feeding) begin
            while (au_dm_outstanding() < depth) begin
              longint unsigned line_addr = dm_line(granule, issued % int'(DmGranuleLines));
              if (write) au_dm_cpu_write(longint'(line_addr), -1);
              else au_dm_cpu_read(longint'(line_addr), DmSnpCur);
              issued++;
            end
            @(posedge clk);
          end
        end
      join_none
      clocks(warmup);
      done_before = mem_msgs[write ? 2 : 3];
      credits_before = m2s_credits_returned[write ? 1 : 0];
      beats_before = host_path_beats[write ? 1 : 0];
      start = cycle_count;
      for (int c = 0; c < window; c++) begin
        @(posedge clk);
        occupancy += longint'(mem_msgs[write ? 1 : 0] - mem_msgs[write ? 2 : 3]);
      end
      feeding = 1'b0;
      rate_milli = int'((mem_msgs[write ? 2 : 3] - done_before) * 1000 / (cycle_count - start));
      credit_milli = int'((m2s_credits_returned[write ? 1 : 0] - credits_before) * 1000 /
                          (cycle_count - start));
      beat_milli = int'((host_path_beats[write ? 1 : 0] - beats_before) * 1000 /
                        (cycle_count - start));
      dm_wait_host({"M2S ", kind, " lines"});
      note($sformatf("%s: %0d.%03d credits returned per cycle, %0d requests open at the block on average, %0d cycles from M2S to S2M on average",
                     kind, credit_milli / 1000, credit_milli % 1000,
                     occupancy / longint'(window), rate_milli == 0 ? 0 :
                     occupancy * 1000 / longint'(window) / longint'(rate_milli)));
      note($sformatf("%s: host-path master %0d.%03d %s beats per cycle, %0d beats per line",
                     kind, beat_milli / 1000, beat_milli % 1000, write ? "W" : "R",
                     512 / int'(MemData)));
      note($sformatf("MEASURED M2S %s lines %0d.%03d lines per cycle (link 1.000)", kind,
                     rate_milli / 1000, rate_milli % 1000));
      check(rate_milli > 0, {"no M2S ", kind, " line was answered"});
    end
  endtask

  function automatic bit corner_test_exists(string name);
    case (name)
      "corner_err_victim_full_set", "corner_err_correctable_full_set",
          "corner_err_snoop_uncorrectable", "corner_err_read_full_set", "corner_err_tag_full_set",
          "corner_err_fill_race", "corner_err_read_device_line", "corner_starve_s2m_ndr", "corner_starve_s2m_drs",
          "corner_hold_m2s_req", "corner_hold_m2s_rwd", "corner_snoop_credits_full",
          "corner_clean_evict_drop", "corner_flip_host_read", "corner_recall_m2s",
          "corner_scrub_no_evict_entry", "perf_m2s_rate":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic corner_run_test(string name);
    case (name)
      "corner_err_victim_full_set": test_corner_err_victim_full_set();
      "corner_err_correctable_full_set": test_corner_err_correctable_full_set();
      "corner_err_snoop_uncorrectable": test_corner_err_snoop_uncorrectable();
      "corner_err_read_full_set": test_corner_err_read_full_set();
      "corner_err_tag_full_set": test_corner_err_tag_full_set();
      "corner_err_fill_race": test_corner_err_fill_race();
      "corner_err_read_device_line": test_corner_err_read_device_line();
      "corner_starve_s2m_ndr": test_corner_starve_s2m("s2m_ndr");
      "corner_starve_s2m_drs": test_corner_starve_s2m("s2m_drs");
      "corner_hold_m2s_req": test_corner_hold_m2s("m2s_req");
      "corner_hold_m2s_rwd": test_corner_hold_m2s("m2s_rwd");
      "corner_snoop_credits_full": test_corner_snoop_credits_full();
      "corner_clean_evict_drop": test_corner_clean_evict_drop();
      "corner_flip_host_read": test_corner_flip_host_read();
      "corner_recall_m2s": test_corner_recall_m2s();
      "corner_scrub_no_evict_entry": test_corner_scrub_no_evict_entry();
      "perf_m2s_rate": test_perf_m2s_rate();
      default: ;
    endcase
  endtask
`else
  function automatic bit corner_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic corner_run_test(string name);
  endtask
`endif
