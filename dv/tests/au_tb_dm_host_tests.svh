// Host access tests of device memory, included in the harness after the flip tests

`ifndef AU_TB_SELFTEST
  // M2S crossings and DRS answers by line, for the order tests
  bit order_monitor_on;
  longint unsigned order_req_at[longint unsigned];
  longint unsigned order_rwd_at[longint unsigned];
  longint unsigned order_drs_at[longint unsigned];
  longint unsigned order_tag_line[int];

  always @(posedge clk) begin
    if (rst_n && order_monitor_on) begin
      if (m2s_req_valid) begin
        order_req_at[longint'(m2s_req.addr)] = cycle_count;
        order_tag_line[int'(m2s_req.tag)] = longint'(m2s_req.addr);
      end
      if (m2s_rwd_valid) order_rwd_at[longint'(m2s_rwd.addr)] = cycle_count;
      if (s2m_drs_valid && order_tag_line.exists(int'(s2m_drs.tag))) begin
        order_drs_at[order_tag_line[int'(s2m_drs.tag)]] = cycle_count;
        order_tag_line.delete(int'(s2m_drs.tag));
      end
    end
  end

  // D2H requests to lines outside an allowed range, for the window tests
  bit d2h_watch_on;
  longint unsigned d2h_allowed_first;
  longint unsigned d2h_allowed_last;
  longint unsigned d2h_stray;
  longint unsigned d2h_stray_line;
  int d2h_stray_opcode;

  always @(posedge clk) begin
    if (rst_n && d2h_watch_on) begin
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid[lane]) begin
          automatic longint unsigned line = longint'(d2h_req[lane].addr);
          if (line < d2h_allowed_first || line > d2h_allowed_last) begin
            if (d2h_stray == 0) begin
              d2h_stray_line = line;
              d2h_stray_opcode = int'(d2h_req[lane].opcode);
            end
            d2h_stray++;
          end
        end
      end
    end
  end

  function automatic void d2h_allow(longint unsigned first, longint unsigned lines);
    d2h_allowed_first = first;
    d2h_allowed_last = first + lines - 1;
  endfunction

  // Random MemWrPtl mask with byte 0 clear
  function automatic longint partial_mask();
    longint unsigned mask = test_rng.next64() & ~64'h1;
    if (mask == 0 || mask == ~64'h1) mask = 64'h00ff_00ff_00ff_00fe;
    return longint'(mask);
  endfunction

  // Wait until a line has crossed the M2S request-with-data port since a cycle
  task automatic wait_rwd_cross(longint unsigned line, longint unsigned since, int limit,
                                output bit crossed);
    longint unsigned start = cycle_count;
    crossed = 1'b0;
    while (!crossed && cycle_count - start < longint'(limit)) begin
      @(posedge clk);
      crossed = order_rwd_at.exists(line) && order_rwd_at[line] >= since;
    end
  endtask

  // Host MemWrPtl of a dirty device-bias line, then MemRd with SnpCur of it, while S2M NDR is
  // starved and host writes to other lines of the granule back up the home's write path
  task automatic test_dm_read_behind_write_held();
    int granule = 21;
    int rounds = 8;
    int backlog = 8;
    longint unsigned targets[$];
    longint unsigned start;
    longint unsigned sent;
    longint unsigned cache_rd;
    int crossed_count = 0;
    dm_window();
    dm_flip(granule, 1'b1);
    set_backpressure(100, 100);
    order_monitor_on = 1'b1;

    note("accelerator writes whole lines, which stay dirty in the cache");
    for (int k = 0; k < rounds; k++) begin
      targets.push_back(dm_line(granule, 16 * k + 3));
      write_line(k % Ports, k, targets[k], CacheWriteBack);
    end
    wait_quiet("dirty device-bias lines");

    start = cycle_count;
    u_m2s.set_starve("s2m_ndr", cycle_count, 1_000_000);
    note("S2M NDR starved");
    for (int k = 0; k < rounds; k++) begin
      bit crossed;
      for (int j = 0; j < backlog; j++) begin
        longint unsigned other = dm_line(granule, 512 + backlog * k + j);
        au_dm_cpu_write(longint'(other), j % 2 == 0 ? -1 : partial_mask());
      end
      sent = cycle_count;
      au_dm_cpu_write(longint'(targets[k]), partial_mask());
      wait_rwd_cross(targets[k], sent, 600, crossed);
      clocks(2 + int'(test_rng.below(8)));
      au_dm_cpu_read_now(longint'(targets[k]), DmSnpCur);
      if (crossed) begin
        crossed_count++;
        note($sformatf("round %0d: %0d host writes ahead, MemWrPtl of line %h crossed at %0d, MemRd sent at %0d",
                       k, backlog * (k + 1), targets[k], order_rwd_at[targets[k]], cycle_count));
      end else begin
        note($sformatf("round %0d: %0d host writes ahead, MemWrPtl of line %h not taken, MemRd sent at %0d",
                       k, backlog * (k + 1), targets[k], cycle_count));
      end
      clocks(200);
    end
    check(crossed_count >= 2, $sformatf(
          "only %0d MemWrPtl crossed the port while S2M NDR was starved", crossed_count));

    clocks(1000);
    u_m2s.set_starve("s2m_ndr", 0, 0);
    note($sformatf("S2M NDR released after %0d cycles", cycle_count - start));
    dm_wait_host("host accesses after the release");
    foreach (targets[k]) begin
      if (order_drs_at.exists(targets[k])) begin
        note($sformatf("line %h: DRS at %0d", targets[k], order_drs_at[targets[k]]));
      end
    end

    note("the host and the accelerator read the merged lines");
    cache_rd = dm_count("cache_rd");
    foreach (targets[k]) au_dm_cpu_read(longint'(targets[k]), k % 2 == 0 ? DmSnpCur : DmSnpNone);
    dm_wait_host("host reads of the merged lines");
    foreach (targets[k]) read_line(k % Ports, k, targets[k], CacheWriteBack);
    wait_quiet("accelerator reads of the merged lines");
    check(dm_count("cache_rd") - cache_rd >= longint'(rounds),
          "a host write left the accelerator's copy in the cache");
    dm_expect_bias(granule, 1'b1);
    order_monitor_on = 1'b0;
  endtask

  // Keep the home busy with host reads and writes of other lines until told to stop
  bit background_on;

  task automatic host_background(longint unsigned first, int lines, int unsigned limit,
                                 int unsigned read_pct);
    while (background_on) begin
      @(posedge clk);
      if (au_dm_outstanding() < int'(limit)) begin
        longint unsigned line = first + longint'(test_rng.below(lines));
        if (au_dm_line_busy(longint'(line)) == 0) begin
          if (test_rng.percent(read_pct)) au_dm_cpu_read(longint'(line), DmSnpCur);
          else au_dm_cpu_write(longint'(line), test_rng.percent(50) ? -1 : partial_mask());
        end
      end
    end
  endtask

  // MemRd and MemWr or MemWrPtl of one dirty device-bias line crossing the M2S port a few
  // cycles apart, in either order, while other host traffic keeps the home busy
  task automatic test_dm_read_write_cross();
    int granule = 22;
    int busy_granule = 23;
    int pairs = 384;
    int batch = 24;
    int close_pairs = 0;
    int read_first_pairs = 0;
    int unsigned read_pct;
    int unsigned limit;
    int mode;
    int gaps[int];
    longint unsigned targets[$];
    dm_window();
    dm_flip(granule, 1'b1);
    dm_flip(busy_granule, 1'b1);
    set_backpressure(100, 100);
    order_monitor_on = 1'b1;
    for (int k = 0; k < pairs; k++) targets.push_back(dm_line(granule, 2 * k + 1));

    for (int first = 0; first < pairs; first += batch) begin
      note($sformatf("accelerator writes lines %0d to %0d, which stay dirty", first,
                     first + batch - 1));
      for (int k = first; k < first + batch; k++) begin
        write_line(k % Ports, k % 16, targets[k], CacheWriteBack);
      end
      wait_quiet("dirty device-bias lines");

      // Rotate the load, from about as many host accesses as home trackers to twice the
      // trackers and M2S buffers, with more writes than reads or an even mix
      mode = (first / batch) % 4;
      read_pct = mode == 0 ? 30 : mode == 2 ? 15 : 50;
      limit = mode == 1 ? 2 * (Cfg.HomeTrackers + Cfg.M2sReqCredits) :
          mode == 3 ? 3 * Cfg.HomeTrackers / 4 : Cfg.HomeTrackers;
      void'($value$plusargs("cross_read_pct=%d", read_pct));
      void'($value$plusargs("cross_limit=%d", limit));
      note($sformatf("host reads and writes of other lines keep the home busy, %0d%% reads, at most %0d host accesses open",
                     read_pct, limit));
      background_on = 1'b1;
      fork
        host_background(dm_line(busy_granule, 0), 512, limit, read_pct);
      join_none
      clocks(300);

      for (int k = first; k < first + batch; k++) begin
        bit read_first = test_rng.percent(75);
        int gap = 1 + int'(test_rng.below(3));
        int snoop = test_rng.percent(50) ? DmSnpCur : DmSnpNone;
        longint mask = test_rng.percent(50) ? -1 : partial_mask();
        if (read_first) begin
          au_dm_cpu_read_now(longint'(targets[k]), snoop);
          clocks(gap);
          au_dm_cpu_write_now(longint'(targets[k]), mask);
        end else begin
          au_dm_cpu_write_now(longint'(targets[k]), mask);
          clocks(gap);
          au_dm_cpu_read_now(longint'(targets[k]), snoop);
        end
        clocks(20 + int'(test_rng.below(30)));
      end

      background_on = 1'b0;
      dm_wait_host("pairs and background of the batch");
    end

    // Count the pairs by their crossing order at the port
    foreach (targets[k]) begin
      if (order_req_at.exists(targets[k]) && order_rwd_at.exists(targets[k])) begin
        int gap = int'(longint'(order_rwd_at[targets[k]]) - longint'(order_req_at[targets[k]]));
        gaps[gap] = gaps.exists(gap) ? gaps[gap] + 1 : 1;
        if (gap >= -3 && gap <= 3) close_pairs++;
        if (gap > 0) read_first_pairs++;
      end
    end
    foreach (gaps[gap]) note($sformatf("%0d pairs crossed with the write %0d cycles after the read",
                                       gaps[gap], gap));
    check(close_pairs >= pairs / 4, $sformatf(
          "only %0d of %0d pairs crossed the port within 3 cycles of each other", close_pairs,
          pairs));
    check(read_first_pairs >= pairs / 4, $sformatf(
          "only %0d of %0d reads crossed the port ahead of their write", read_first_pairs, pairs));

    note("the host and the accelerator read the written lines");
    foreach (targets[k]) au_dm_cpu_read(longint'(targets[k]), DmSnpCur);
    dm_wait_host("host reads of the written lines");
    foreach (targets[k]) read_line(k % Ports, k % 16, targets[k], CacheWriteBack);
    wait_quiet("accelerator reads of the written lines");
    dm_expect_bias(granule, 1'b1);
    order_monitor_on = 1'b0;
  endtask

  // A window that runs past 2^52: granules at or past 2^52 are refused, and a flip of the top
  // granule below 2^52 recalls only its own lines
  task automatic test_dm_window_top();
    longint unsigned top_base = (64'h1 << 46) - (64'h1 << 16);
    longint unsigned top_lines = 64'h1 << 16;
    int top_granule = 63;
    longint unsigned last_line = (64'h1 << 46) - 1;
    bit [31:0] value;
    bit [31:0] flip_bits = 32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_DONE_SHIFT") |
        32'h1 << dm_reg("AU_IRQ_STATUS_FLIP_CANCELLED_SHIFT");
    bit [31:0] granule_mask = dm_reg("AU_FLIP_REQ_GRANULE_MASK");
    bit [31:0] to_device = 32'h1 << dm_reg("AU_FLIP_REQ_TO_DEVICE_SHIFT");
    bit [31:0] start = 32'h1 << dm_reg("AU_FLIP_REQ_START_SHIFT");
    bit [31:0] query_valid = 32'h1 << dm_reg("AU_BIAS_QUERY_VALID_SHIFT");
    longint unsigned d2h;
    longint unsigned recalls;
    longint unsigned no_data;
    longint unsigned cache_wr;
    int refused[2] = '{64, 70};
    bit device;

    note("window of 8 MiB at 2^52 - 4 MiB, granules of 64 KiB");
    apb_write(reg_const("IRQ_STATUS"), 32'hffff_ffff);
    dm_reg_write(dm_reg("AU_BIAS_GRANULE_OFFSET"), 32'h0);
    dm_reg_write(dm_reg("AU_DM_INTERLEAVE_OFFSET"), 32'h0);
    dm_reg_write(dm_reg("AU_DM_BASE_LO_OFFSET"), 32'hffc0_0000);
    dm_reg_write(dm_reg("AU_DM_BASE_HI_OFFSET"), 32'h000f_ffff);
    dm_reg_write(dm_reg("AU_DM_SIZE_OFFSET"), 32'h4);
    au_dm_config(top_base, top_lines, 8, 16);
    d2h_stray = 0;
    d2h_allow(1, 0);
    d2h_watch_on = 1'b1;
    d2h = count_of("d2h_req");

    // Refused flips and queries change no field and start nothing
    dm_reg_write(dm_reg("AU_FLIP_REQ_OFFSET"), 32'h5);
    foreach (refused[r]) begin
      note($sformatf("FLIP_REQ of granule %0d past 2^52", refused[r]));
      apb_access(1'b1, dm_reg("AU_FLIP_REQ_OFFSET"), start | to_device | 32'(refused[r]));
      check(apb_error, $sformatf("FLIP_REQ with START of granule %0d was not refused",
                                 refused[r]));
      dm_reg_read(dm_reg("AU_FLIP_REQ_OFFSET"), value);
      check((value & (granule_mask | to_device)) == 32'h5, $sformatf(
            "FLIP_REQ reads 0x%08h after the refused write, expected granule 5 to host bias",
            value));
    end
    clocks(2000);
    dm_reg_read(dm_reg("AU_FLIP_STATUS_OFFSET"), value);
    check((value & 32'h3) == 0, $sformatf("FLIP_STATUS reads 0x%08h after refused flips", value));
    dm_reg_read(dm_reg("AU_IRQ_STATUS_OFFSET"), value);
    check((value & flip_bits) == 0, "a flip was reported after refused flip requests");
    expect_delta("d2h_req", d2h, 0);

    dm_bias_query(top_granule, device);
    check(!device, "the top granule is in device bias after reset");
    foreach (refused[r]) begin
      note($sformatf("BIAS_QUERY of granule %0d past 2^52", refused[r]));
      apb_access(1'b1, dm_reg("AU_BIAS_QUERY_OFFSET"), 32'(refused[r]));
      check(apb_error, $sformatf("BIAS_QUERY of granule %0d was not refused", refused[r]));
      dm_reg_read(dm_reg("AU_BIAS_QUERY_OFFSET"), value);
      check((value & dm_reg("AU_BIAS_QUERY_GRANULE_MASK")) == 32'(top_granule) && (value & query_valid) != 0, $sformatf(
            "BIAS_QUERY reads 0x%08h after the refused query, expected granule %0d and VALID",
            value, top_granule));
    end

    note("flip of the top granule below 2^52 to device bias");
    recalls = dm_count("recall");
    no_data = count_of("rd_own_no_data");
    d2h_allow(top_base + longint'(top_granule) * DmGranuleLines, DmGranuleLines);
    dm_flip(top_granule, 1'b1);
    dm_expect_delta("recall", recalls, DmGranuleLines);
    expect_delta("rd_own_no_data", no_data, DmGranuleLines);
    dm_expect_bias(top_granule, 1'b1);

    note("accelerator and host accesses of the last line below 2^52");
    d2h = count_of("d2h_req");
    write_line(0, 1, last_line, CacheWriteBack);
    wait_quiet("write of the last line");
    read_line(0, 1, last_line, CacheWriteBack);
    au_dm_cpu_read(longint'(last_line), DmSnpCur);
    dm_wait_host("host read of the last line");
    wait_quiet("read of the last line");
    expect_delta("d2h_req", d2h, 0);

    note("flip of the top granule back to host bias writes the line back");
    cache_wr = dm_count("cache_wr");
    d2h_allow(1, 0);
    dm_flip(top_granule, 1'b0);
    dm_wait_memory("write-back of the last line");
    dm_expect_delta("cache_wr", cache_wr, 1);
    expect_delta("d2h_req", d2h, 0);
    dm_expect_bias(top_granule, 1'b0);

    d2h_watch_on = 1'b0;
    check(d2h_stray == 0, $sformatf(
          "%0d D2H requests named lines outside the flipped granule, the first opcode %0d to line %h",
          d2h_stray, d2h_stray_opcode, d2h_stray_line));
  endtask

  // M2S messages with opcodes the interface does not use are dropped and logged
  task automatic test_dm_unused_opcodes();
    int host_granule = 24;
    int device_granule = 25;
    longint unsigned host_line = dm_line(host_granule, 5);
    longint unsigned device_line = dm_line(device_granule, 5);
    longint unsigned lines[2] = '{host_line, device_line};
    int unsigned protocol = reg_const("CLASS_PROTOCOL");
    longint unsigned memory;
    longint unsigned answers;
    longint unsigned d2h;
    int first_tag;
    int sent = 0;
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] irq_status;
    dm_window();
    dm_flip(device_granule, 1'b1);
    set_backpressure(100, 100);
    write_line(0, 1, device_line, CacheWriteBack);
    au_dm_cpu_write(longint'(host_line), -1);
    wait_quiet("a dirty device-bias line and a written host-bias line");
    dm_wait_host("host write");
    error_log_start(protocol);

    memory = dm_count("host_rd") + dm_count("host_wr") + dm_count("cache_rd") + dm_count("cache_wr");
    answers = dm_count("s2m_ndr") + dm_count("s2m_drs");
    d2h = count_of("d2h_req");

    note("M2S request with opcode 3 and no snoop to a host-bias line");
    first_tag = au_dm_m2s_unused(0, 3, DmSnpNone, longint'(host_line), 0);
    sent++;
    clocks(100);

    note("the other unused opcodes with every snoop type to both lines");
    foreach (lines[l]) begin
      for (int snoop = 0; snoop < 4; snoop++) begin
        if (l != 0 || snoop != DmSnpNone) begin
          void'(au_dm_m2s_unused(0, 3, snoop, longint'(lines[l]), 0));
          sent++;
        end
        for (int opcode = 2; opcode < 4; opcode++) begin
          void'(au_dm_m2s_unused(1, opcode, snoop, longint'(lines[l]),
                                 snoop % 2 == 0 ? -1 : partial_mask()));
          sent++;
        end
      end
    end
    clocks(400);

    note($sformatf("%0d unused messages sent", sent));
    check(u_m2s.req_credits == Cfg.M2sReqCredits, $sformatf(
          "the host holds %0d of %0d M2S request credits", u_m2s.req_credits, Cfg.M2sReqCredits));
    check(u_m2s.rwd_credits == Cfg.M2sRwdCredits, $sformatf(
          "the host holds %0d of %0d M2S request-with-data credits", u_m2s.rwd_credits,
          Cfg.M2sRwdCredits));
    check(dm_count("s2m_ndr") + dm_count("s2m_drs") == answers,
          "an unused message was answered on S2M");
    check(dm_count("host_rd") + dm_count("host_wr") + dm_count("cache_rd") + dm_count("cache_wr")
          == memory, "an unused message reached memory");
    expect_delta("d2h_req", d2h, 0);

    expect_count(protocol, sent, "protocol errors of the unused messages");
    apb_read(reg_const("ERR_STATUS"), status);
    apb_read(reg_const("ERR_INFO"), info);
    check((status & reg_const("ERR_STATUS_VALID")) != 0, "no error recorded");
    check(((status >> reg_const("ERR_STATUS_CLASS_SHIFT")) & reg_const("ERR_STATUS_CLASS_MASK")) ==
          protocol, $sformatf("recorded class %0d, expected PROTOCOL",
                              (status >> reg_const("ERR_STATUS_CLASS_SHIFT")) & 15));
    check((status & reg_const("ERR_STATUS_OVERFLOW")) != 0, "overflow flag clear after several events");
    check((info & 32'hffff) == 32'(first_tag), $sformatf(
          "recorded INFO 0x%04h, expected the first message's M2S tag 0x%04h", info & 32'hffff,
          first_tag));
    note($sformatf("record: source %0d, INFO 0x%04h",
                   (status >> reg_const("ERR_STATUS_SOURCE_SHIFT")) & 15, info & 32'hffff));
    apb_read(reg_const("IRQ_STATUS"), irq_status);
    check(irq_status[protocol], "the PROTOCOL status bit is clear");
    dm_expect_bias(host_granule, 1'b0);
    dm_expect_bias(device_granule, 1'b1);

    note("normal host and accelerator traffic on the same lines");
    foreach (lines[l]) begin
      au_dm_cpu_read(longint'(lines[l]), DmSnpCur);
      au_dm_cpu_write(longint'(lines[l]), partial_mask());
      au_dm_cpu_read(longint'(lines[l]), DmSnpNone);
      au_dm_cpu_inv_snp(longint'(dm_line(l == 0 ? host_granule : device_granule, 9)), DmSnpCur);
    end
    dm_wait_host("host accesses after the unused messages");
    foreach (lines[l]) read_line(l % Ports, l, lines[l], CacheWriteBack);
    wait_quiet("accelerator reads after the unused messages");
    dm_expect_bias(device_granule, 1'b1);
  endtask

  // Window of the starvation tests: 2 MiB at 16 GiB, granules of 64 KiB, 256-byte interleave
  localparam longint unsigned StarveBase = 64'h1000_0000;

  // Memory answers within 60 cycles and the home's issue arbiter takes a request within
  // HomeTrackers cycles, so a host read or MemInv that needs no flip and no starved channel
  // is answered well within this many cycles of its request
  localparam longint unsigned StarveAnswerBound = 2000;

  // Host writes that may wait in the host's queue to cross the M2S port
  localparam int StarveWritesWaiting = 2;

  // S2M NDR credits the host grants in the test of a flip's write-backs
  localparam int unsigned StarveWritebackGrant = 25;

  // M2S crossings and S2M answers by kind and line
  localparam int StarveRead = 0;
  localparam int StarveInv = 1;
  localparam int StarveWrite = 2;

  bit starve_monitor_on;
  longint unsigned starve_cross_at[longint unsigned];
  longint unsigned starve_answer_at[longint unsigned];
  longint unsigned starve_tag_key[int];
  int unsigned starve_crossed[3];
  int unsigned starve_answered[3];
  longint unsigned starve_host_aw;
  longint unsigned starve_host_b;

  function automatic longint unsigned starve_key(int kind, longint unsigned line);
    return (line << 2) | longint'(kind);
  endfunction

  always @(posedge clk) begin
    if (rst_n && starve_monitor_on) begin
      if (m2s_req_valid) begin
        automatic int kind = m2s_req.opcode == MemRd ? StarveRead : StarveInv;
        automatic longint unsigned key = starve_key(kind, longint'(m2s_req.addr));
        starve_cross_at[key] = cycle_count;
        starve_answer_at.delete(key);
        starve_tag_key[int'(m2s_req.tag)] = key;
        starve_crossed[kind]++;
      end
      if (m2s_rwd_valid) begin
        automatic longint unsigned key = starve_key(StarveWrite, longint'(m2s_rwd.addr));
        starve_cross_at[key] = cycle_count;
        starve_answer_at.delete(key);
        starve_tag_key[int'(m2s_rwd.tag)] = key;
        starve_crossed[StarveWrite]++;
      end
      if (s2m_drs_valid && starve_tag_key.exists(int'(s2m_drs.tag))) begin
        automatic longint unsigned key = starve_tag_key[int'(s2m_drs.tag)];
        starve_answer_at[key] = cycle_count;
        starve_answered[int'(key & 3)]++;
        starve_tag_key.delete(int'(s2m_drs.tag));
      end
      if (s2m_ndr_valid && starve_tag_key.exists(int'(s2m_ndr.tag))) begin
        automatic longint unsigned key = starve_tag_key[int'(s2m_ndr.tag)];
        starve_answer_at[key] = cycle_count;
        starve_answered[int'(key & 3)]++;
        starve_tag_key.delete(int'(s2m_ndr.tag));
      end
      if (host_bus.awvalid && host_bus.awready) starve_host_aw++;
      if (host_bus.bvalid && host_bus.bready) starve_host_b++;
    end
  end

  function automatic void starve_monitor_start();
    starve_cross_at.delete();
    starve_answer_at.delete();
    starve_tag_key.delete();
    starve_crossed = '{0, 0, 0};
    starve_answered = '{0, 0, 0};
    starve_host_aw = 0;
    starve_host_b = 0;
    starve_monitor_on = 1'b1;
  endfunction

  function automatic bit starve_crossed_line(int kind, longint unsigned line);
    return starve_cross_at.exists(starve_key(kind, line));
  endfunction

  function automatic bit starve_answered_line(int kind, longint unsigned line);
    return starve_answer_at.exists(starve_key(kind, line));
  endfunction

  // Lines of a list whose request crossed the port, or got its answer
  function automatic int starve_count_lines(int kind, longint unsigned lines[$], bit answered);
    int count = 0;
    foreach (lines[k]) begin
      if (answered ? starve_answered_line(kind, lines[k]) : starve_crossed_line(kind, lines[k]))
        count++;
    end
    return count;
  endfunction

  function automatic longint unsigned starve_line(int granule, int index);
    return StarveBase + longint'(granule) * DmGranuleLines + longint'(index);
  endfunction

  // Program the window and tell the host models
  task automatic starve_window();
    longint unsigned base = StarveBase << 6;
    dm_reg_write(dm_reg("AU_BIAS_GRANULE_OFFSET"), 32'h0);
    dm_reg_write(dm_reg("AU_DM_INTERLEAVE_OFFSET"), 32'h0);
    dm_reg_write(dm_reg("AU_DM_BASE_LO_OFFSET"), 32'(base) & 32'hffe0_0000);
    dm_reg_write(dm_reg("AU_DM_BASE_HI_OFFSET"), 32'(base >> 32));
    dm_reg_write(dm_reg("AU_DM_SIZE_OFFSET"), 32'h1);
    au_dm_config(StarveBase, DmLines, 8, 16);
    note($sformatf("device-memory window at line %h, %0d granules of %0d lines", StarveBase,
                   DmLines / DmGranuleLines, DmGranuleLines));
  endtask

  task automatic starve_flip(int granule);
    bit cancelled;
    dm_flip_start(granule, 1'b1);
    walk_start(starve_line(granule, 0), DmGranuleLines);
    dm_flip_wait(granule, cancelled);
    check(!cancelled, $sformatf("flip of granule %0d was cancelled", granule));
  endtask

  // Write a number of lines of a granule dirty, one every stride lines from an offset
  task automatic starve_dirty(int granule, int lines, int stride, int offset);
    note($sformatf("accelerator writes %0d lines of granule %0d, which stay dirty", lines,
                   granule));
    for (int k = 0; k < lines; k++) begin
      write_line(k % Ports, k % 16, starve_line(granule, stride * k + offset), CacheWriteBack,
                 k % 2 == 0);
    end
    wait_quiet("dirty device-bias lines");
  endtask

  function automatic int unsigned starve_held(string channel);
    return channel == "s2m_ndr" ? u_m2s.ndr_out : u_m2s.drs_out;
  endfunction

  // Leave the block holding a number of credits of an S2M channel. Host accesses of a host-bias
  // granule spend the credits above it, and the host returns no more than that.
  task automatic starve_grant(string channel, int unsigned credits, int granule);
    int k = 0;
    u_m2s.set_credit_cap(channel, credits);
    while (starve_held(channel) > credits && k < 64) begin
      if (channel == "s2m_ndr") au_dm_cpu_write(longint'(starve_line(granule, k)), -1);
      else au_dm_cpu_read(longint'(starve_line(granule, k)), DmSnpCur);
      k++;
      dm_wait_host("host access that spends a credit");
      clocks(8);
    end
    check(starve_held(channel) == credits, $sformatf(
          "the block holds %0d %s credits, expected %0d", starve_held(channel), channel, credits));
    note($sformatf("the host has granted %0d %s credits", credits, channel));
  endtask

  // Send host writes of a list of lines for a number of cycles, keeping at most
  // StarveWritesWaiting of them waiting to cross the port
  task automatic starve_write_stream(longint unsigned lines[$], longint unsigned cycles,
                                     output int sent);
    longint unsigned start = cycle_count;
    int unsigned crossed_before = starve_crossed[StarveWrite];
    sent = 0;
    while (cycle_count - start < cycles) begin
      if (sent < lines.size() &&
          sent - int'(starve_crossed[StarveWrite] - crossed_before) < StarveWritesWaiting) begin
        au_dm_cpu_write(longint'(lines[sent]), sent % 2 == 0 ? -1 : partial_mask());
        sent++;
      end
      @(posedge clk);
    end
  endtask

  // Count the writes of a list that crossed the port and got their Cmp
  task automatic starve_write_summary(longint unsigned lines[$], int sent, string when,
                                      output longint unsigned crossed_lines[$]);
    int answered = 0;
    crossed_lines.delete();
    for (int k = 0; k < sent; k++) begin
      if (starve_crossed_line(StarveWrite, lines[k])) begin
        crossed_lines.push_back(lines[k]);
        if (starve_answered_line(StarveWrite, lines[k])) answered++;
      end
    end
    note($sformatf(
         "%s: %0d host writes sent, %0d crossed the port, %0d unanswered, %0d host-path writes without their B",
         when, sent, crossed_lines.size(), crossed_lines.size() - answered,
         starve_host_aw - starve_host_b));
  endtask

  // Writes of a list that crossed the port and still wait for their Cmp
  function automatic int starve_writes_open(longint unsigned lines[$], int sent);
    int open_writes = 0;
    for (int k = 0; k < sent; k++) begin
      if (starve_crossed_line(StarveWrite, lines[k]) &&
          !starve_answered_line(StarveWrite, lines[k]))
        open_writes++;
    end
    return open_writes;
  endfunction

  // Every write of a list that crossed the port got its Cmp
  function automatic void starve_expect_cmps(longint unsigned lines[$]);
    int missing = 0;
    longint unsigned first = 0;
    foreach (lines[k]) begin
      if (!starve_answered_line(StarveWrite, lines[k])) begin
        if (missing == 0) first = lines[k];
        missing++;
      end
    end
    check(missing == 0, $sformatf(
          "%0d of %0d host writes got no Cmp after S2M NDR was released, the first of line %h",
          missing, lines.size(), first));
  endfunction

  task automatic starve_release(string channel, longint unsigned since);
    u_m2s.set_starve(channel, 0, 0);
    u_m2s.set_credit_cap(channel, 0);
    note($sformatf("%s released after %0d cycles", channel, cycle_count - since));
  endtask

  // Host reads of lines that no waiting write names get their DRS while S2M NDR is starved
  task automatic test_dm_starve_ndr_reads();
    int granule = 11;
    int host_granule = 12;
    int spare_granule = 20;
    int named_reads = int'(Cfg.HomeTrackers) / 4 + 4;
    longint unsigned write_cycles = 7000;
    longint unsigned stream_cycles = 3000;
    longint unsigned stream_gap = 150;
    longint unsigned watchdog_before = watchdog_cycles;
    longint unsigned write_lines[$];
    longint unsigned crossed_lines[$];
    longint unsigned named_lines[$];
    longint unsigned probe_lines[$];
    longint unsigned probe_asked[$];
    longint unsigned start;
    longint unsigned first_late = 0;
    int sent;
    int late = 0;
    int crossed = 0;
    int named_answered = 0;
    starve_window();
    starve_flip(granule);
    set_backpressure(100, 100);
    starve_monitor_start();
    starve_dirty(granule, 16, 8, 2);

    // Starve S2M NDR with a few credits in hand
    starve_grant("s2m_ndr", 10, spare_granule);
    watchdog_cycles = watchdog_before + 60000;
    start = cycle_count;
    u_m2s.set_starve("s2m_ndr", cycle_count, 64'd1 << 40);
    note("the host takes no S2M NDR from now on");

    // Write lines of the granule, half of them dirty in the cache
    for (int k = 0; k < 256; k++) write_lines.push_back(starve_line(granule, 4 * k + 2));
    starve_write_stream(write_lines, write_cycles, sent);
    starve_write_summary(write_lines, sent, "after the writes", crossed_lines);

    // Read lines of writes that still wait for their Cmp
    foreach (crossed_lines[k]) begin
      if (named_lines.size() < named_reads && !starve_answered_line(StarveWrite, crossed_lines[k]))
        named_lines.push_back(crossed_lines[k]);
    end
    check(named_lines.size() == named_reads, $sformatf(
          "only %0d host writes wait for their Cmp, expected at least %0d", named_lines.size(),
          named_reads));
    note($sformatf("%0d MemRd of lines of the waiting writes", named_lines.size()));
    foreach (named_lines[k]) begin
      au_dm_cpu_read_now(longint'(named_lines[k]), k % 2 == 0 ? DmSnpCur : DmSnpNone);
      clocks(1);
    end
    clocks(500);

    // Read lines that no write names, in this granule and a host-bias one
    note($sformatf("a MemRd every %0d cycles of lines that no host write names, for %0d cycles",
                   stream_gap, stream_cycles));
    for (int k = 0; k * stream_gap < stream_cycles; k++) begin
      longint unsigned line = k % 2 == 0 ? starve_line(granule, 4 * (k / 2) + 1) :
          starve_line(host_granule, k / 2);
      au_dm_cpu_read(longint'(line), k % 4 < 2 ? DmSnpCur : DmSnpNone);
      probe_lines.push_back(line);
      probe_asked.push_back(cycle_count);
      clocks(int'(stream_gap));
    end
    while (cycle_count - probe_asked[probe_asked.size() - 1] <= StarveAnswerBound) begin
      @(posedge clk);
    end

    // Every read of the stream was answered within the bound
    foreach (probe_lines[k]) begin
      bit ok = starve_answered_line(StarveRead, probe_lines[k]) &&
          starve_answer_at[starve_key(StarveRead, probe_lines[k])] - probe_asked[k] <=
          StarveAnswerBound;
      if (starve_crossed_line(StarveRead, probe_lines[k])) crossed++;
      if (!ok) begin
        if (late == 0) first_late = probe_lines[k];
        late++;
      end
    end
    foreach (named_lines[k]) begin
      if (starve_answered_line(StarveRead, named_lines[k])) named_answered++;
    end
    note($sformatf("%0d MemRd of other lines sent, %0d crossed the port, %0d answered late or not at all; %0d of %0d MemRd of written lines answered",
                   probe_lines.size(), crossed, late, named_answered, named_lines.size()));
    check(late == 0, $sformatf(
          "%0d of %0d MemRd of lines that no waiting write names got no DRS within %0d cycles while S2M NDR was starved, the first of line %h",
          late, probe_lines.size(), StarveAnswerBound, first_late));
    starve_write_summary(write_lines, sent, "before the release", crossed_lines);

    // Let NDR flow again, then every access completes
    starve_release("s2m_ndr", start);
    dm_wait_host("host accesses after the release");
    starve_write_summary(write_lines, sent, "after the release", crossed_lines);
    check(crossed_lines.size() == sent, $sformatf("%0d of %0d host writes did not cross the port",
                                                  sent - crossed_lines.size(), sent));
    starve_expect_cmps(crossed_lines);
    foreach (named_lines[k]) begin
      check(starve_answered_line(StarveRead, named_lines[k]), $sformatf(
            "MemRd of written line %h got no DRS", named_lines[k]));
    end
    foreach (probe_lines[k]) begin
      check(starve_answered_line(StarveRead, probe_lines[k]), $sformatf(
            "MemRd of line %h got no DRS", probe_lines[k]));
    end
    watchdog_cycles = watchdog_before;
    dm_expect_bias(granule, 1'b1);
    starve_monitor_on = 1'b0;
  endtask

  // A caching host read of a device-bias granule is answered while S2M NDR is starved and host
  // writes, of a host-bias granule (own_granule 0) or of other lines of the same granule
  // (own_granule 1), wait for their Cmp
  task automatic test_dm_starve_ndr_flip(bit own_granule);
    int granule = own_granule ? 2 : 29;
    int write_granule = own_granule ? 2 : 30;
    int spare_granule = 20;
    int dirty_offset = own_granule ? 1 : 31;
    int target_index = own_granule ? 'h121 : 'h17f;
    int unsigned grant = own_granule ? 16 : StarveWritebackGrant;
    int dirty_lines = 32;
    longint unsigned write_cycles = 6000;
    longint unsigned first = starve_line(granule, 0);
    longint unsigned target = starve_line(granule, target_index);
    longint unsigned bound = walk_read_bound(DmGranuleLines);
    longint unsigned watchdog_before = watchdog_cycles;
    longint unsigned write_lines[$];
    longint unsigned crossed_lines[$];
    longint unsigned writes_before;
    longint unsigned start;
    int sent;
    int open_writes;

    // Raise the initial NDR grant before the first credit is returned, and let the host-path
    // memory take every AW and W at once. At the default 70% ready the host-path master has
    // fewer writes open than the write table has slots.
    if (!own_granule) begin
      u_m2s.set_grant("s2m_ndr", grant);
      u_host_mem.ready_pct = 100;
    end
    starve_window();
    starve_flip(granule);
    set_backpressure(100, 100);
    starve_monitor_start();
    starve_dirty(granule, dirty_lines, int'(DmGranuleLines) / dirty_lines, dirty_offset);
    writes_before = dm_count("cache_wr");

    // Starve S2M NDR with every credit the host granted in hand
    starve_grant("s2m_ndr", grant, spare_granule);
    watchdog_cycles = watchdog_before + bound + 60000;
    start = cycle_count;
    u_m2s.set_starve("s2m_ndr", cycle_count, 64'd1 << 40);
    note("the host takes no S2M NDR from now on");

    // Write lines that hold the home's write path
    for (int k = 0; k < 512; k++) begin
      write_lines.push_back(own_granule ? starve_line(write_granule, 2 * k) :
                                          starve_line(write_granule, k));
    end
    note($sformatf("host writes of granule %0d for %0d cycles, %0d write slots", write_granule,
                   write_cycles, Cfg.MemWriteSlots));
    starve_write_stream(write_lines, write_cycles, sent);
    starve_write_summary(write_lines, sent, "after the writes", crossed_lines);
    clocks(1000);

    // Read the granule, which flips it to host bias
    note($sformatf("walk of %0d steps, bound %0d cycles", walk_steps(DmGranuleLines), bound));
    walk_send_read(target, first, DmGranuleLines);
    starve_write_summary(write_lines, sent, "at the MemRd", crossed_lines);

    // Check that the open host writes could hold every write slot, on the small build only
    // because the large build's write table has more slots than the NDR class has trackers
    open_writes = starve_writes_open(write_lines, sent);
    if (!own_granule && SmallBuild) begin
      check(open_writes >= int'(Cfg.MemWriteSlots), $sformatf(
            "%0d host writes wait for their Cmp at the MemRd, fewer than the %0d write slots",
            open_writes, Cfg.MemWriteSlots));
    end
    walk_expect_answer(bound, writes_before, dirty_lines);
    note($sformatf("%0d cache-path writes since the granule was written dirty",
                   dm_count("cache_wr") - writes_before));
    starve_write_summary(write_lines, sent, "at the end of the wait", crossed_lines);

    // Let NDR flow again, then every write gets its Cmp
    starve_release("s2m_ndr", start);
    walk_late_answer("after the release");
    walk_probe_on = 1'b0;
    dm_wait_host("host writes after the release");
    starve_write_summary(write_lines, sent, "after the release", crossed_lines);
    check(crossed_lines.size() == sent, $sformatf("%0d of %0d host writes did not cross the port",
                                                  sent - crossed_lines.size(), sent));
    starve_expect_cmps(crossed_lines);
    walk_expect_flip_end(granule);
    watchdog_cycles = watchdog_before;
    starve_monitor_on = 1'b0;
  endtask

  // A MemInv with SnpInv of a device-bias granule is answered while S2M DRS is starved and
  // host reads of the granule wait for their DRS
  task automatic test_dm_starve_drs_meminv();
    int granule = 10;
    int write_granule = 21;
    int spare_granule = 22;
    int dirty_lines = 32;
    int reads = int'(Cfg.HomeTrackers) / 2;
    int writes = 8;
    longint unsigned inv_cur = starve_line(granule, 'h3e9);
    longint unsigned inv_flip = starve_line(granule, 'h3e8);
    longint unsigned bound = walk_read_bound(DmGranuleLines);
    longint unsigned watchdog_before = watchdog_cycles;
    longint unsigned read_lines[$];
    longint unsigned write_lines[$];
    longint unsigned writes_before;
    longint unsigned start;
    longint unsigned asked;
    bit [31:0] flip;
    bit [31:0] busy_bit = 32'h1 << dm_reg("AU_FLIP_STATUS_BUSY_SHIFT");
    int busy_reads = 0;
    int status_reads = 0;
    int writes_answered = 0;
    int reads_answered = 0;
    starve_window();
    starve_flip(granule);
    set_backpressure(100, 100);
    starve_monitor_start();
    starve_dirty(granule, dirty_lines, int'(DmGranuleLines) / dirty_lines, 8);
    writes_before = dm_count("cache_wr");

    // Starve S2M DRS with a few credits in hand
    starve_grant("s2m_drs", 4, spare_granule);
    watchdog_cycles = watchdog_before + bound + 60000;
    start = cycle_count;
    u_m2s.set_starve("s2m_drs", cycle_count, 64'd1 << 40);
    note("the host takes no S2M DRS from now on");

    // Read lines of the granule, dirty and clean ones
    note($sformatf("%0d MemRd of lines of granule %0d", reads, granule));
    for (int k = 0; k < reads; k++) begin
      longint unsigned line = starve_line(granule, k % 2 == 0 ? 32 * k + 8 : 32 * k + 4);
      read_lines.push_back(line);
      au_dm_cpu_read(longint'(line), k % 4 < 2 ? DmSnpCur : DmSnpNone);
      clocks(32);
    end
    asked = cycle_count;
    while (starve_count_lines(StarveRead, read_lines, 1'b0) < reads &&
           cycle_count - asked < StarveAnswerBound) begin
      @(posedge clk);
    end
    check(starve_count_lines(StarveRead, read_lines, 1'b0) == reads, $sformatf(
          "%0d of %0d MemRd crossed the port", starve_count_lines(StarveRead, read_lines, 1'b0),
          reads));
    note($sformatf("%0d MemRd crossed the port, %0d DRS sent into the host's buffer",
                   starve_count_lines(StarveRead, read_lines, 1'b0),
                   starve_count_lines(StarveRead, read_lines, 1'b1)));

    // MemInv without a caching snoop, answered at once
    au_dm_cpu_inv_snp(longint'(inv_cur), DmSnpCur);
    asked = cycle_count;
    while (!starve_answered_line(StarveInv, inv_cur) && cycle_count - asked < StarveAnswerBound) begin
      @(posedge clk);
    end
    check(starve_answered_line(StarveInv, inv_cur), $sformatf(
          "no S2M NDR for MemInv SnpCur of line %h within %0d cycles", inv_cur,
          StarveAnswerBound));
    if (starve_answered_line(StarveInv, inv_cur)) begin
      note($sformatf("MemInv SnpCur of line %h answered after %0d cycles", inv_cur,
                     starve_answer_at[starve_key(StarveInv, inv_cur)] - asked));
    end

    // MemInv with SnpInv, which flips the granule, and host writes of another granule meanwhile
    note($sformatf("MemInv SnpInv of line %h, walk of %0d steps, bound %0d cycles", inv_flip,
                   walk_steps(DmGranuleLines), bound));
    au_dm_cpu_inv_snp(longint'(inv_flip), DmSnpInv);
    asked = cycle_count;
    for (int k = 0; k < writes; k++) begin
      write_lines.push_back(starve_line(write_granule, k));
      au_dm_cpu_write(longint'(write_lines[k]), k % 2 == 0 ? -1 : partial_mask());
    end
    while (!starve_answered_line(StarveInv, inv_flip) && cycle_count - asked < bound) begin
      clocks(200);
      dm_reg_read(dm_reg("AU_FLIP_STATUS_OFFSET"), flip);
      status_reads++;
      if ((flip & busy_bit) != 0) busy_reads++;
    end
    writes_answered = starve_count_lines(StarveWrite, write_lines, 1'b1);
    note($sformatf("%0d of %0d host writes of granule %0d answered, FLIP_STATUS.BUSY set at %0d of %0d reads",
                   writes_answered, writes, write_granule, busy_reads, status_reads));
    check(writes_answered == writes, $sformatf(
          "%0d of %0d host writes of granule %0d got no Cmp while S2M DRS was starved",
          writes - writes_answered, writes, write_granule));
    check(starve_answered_line(StarveInv, inv_flip), $sformatf(
          "no S2M NDR for MemInv SnpInv of line %h within %0d cycles while S2M DRS was starved",
          inv_flip, bound));
    if (starve_answered_line(StarveInv, inv_flip)) begin
      note($sformatf("MemInv SnpInv of line %h answered after %0d cycles, %0d cache-path writes",
                     inv_flip, starve_answer_at[starve_key(StarveInv, inv_flip)] - asked,
                     dm_count("cache_wr") - writes_before));
      check(dm_count("cache_wr") - writes_before >= longint'(dirty_lines), $sformatf(
            "%0d cache-path writes before the Cmp, expected the %0d dirty lines of the granule",
            dm_count("cache_wr") - writes_before, dirty_lines));
      clocks(16);
      walk_expect_flip_end(granule);
    end

    // Let DRS flow again, then every read gets its data
    starve_release("s2m_drs", start);
    dm_wait_host("host accesses after the release");
    reads_answered = starve_count_lines(StarveRead, read_lines, 1'b1);
    check(reads_answered == reads, $sformatf("%0d of %0d MemRd got no DRS after the release",
                                             reads - reads_answered, reads));
    check(starve_answered_line(StarveInv, inv_flip), $sformatf(
          "no S2M NDR for MemInv SnpInv of line %h after the release", inv_flip));
    walk_expect_flip_end(granule);
    watchdog_cycles = watchdog_before;
    starve_monitor_on = 1'b0;
  endtask

  function automatic bit dm_host_test_exists(string name);
    case (name)
      "dm_read_behind_write_held", "dm_read_write_cross", "dm_window_top", "dm_unused_opcodes",
          "dm_starve_ndr_reads", "dm_starve_ndr_flip_writeback", "dm_starve_ndr_flip_held",
          "dm_starve_drs_meminv":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic dm_host_run_test(string name);
    case (name)
      "dm_read_behind_write_held": test_dm_read_behind_write_held();
      "dm_read_write_cross": test_dm_read_write_cross();
      "dm_window_top": test_dm_window_top();
      "dm_unused_opcodes": test_dm_unused_opcodes();
      "dm_starve_ndr_reads": test_dm_starve_ndr_reads();
      "dm_starve_ndr_flip_writeback": test_dm_starve_ndr_flip(1'b0);
      "dm_starve_ndr_flip_held": test_dm_starve_ndr_flip(1'b1);
      "dm_starve_drs_meminv": test_dm_starve_drs_meminv();
      default: ;
    endcase
  endtask
`else
  function automatic bit dm_host_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic dm_host_run_test(string name);
  endtask
`endif
