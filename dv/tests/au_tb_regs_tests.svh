// Register block, reset and error-log tests, included in the harness

  // Register map of the software header
  import "DPI-C" function int au_regs_map_count();
  import "DPI-C" function void au_regs_map_entry(
    input int index,
    input int small_build,
    output string name,
    output int offset,
    output int writable,
    output int reset_value,
    output int kind
  );
  import "DPI-C" function longint au_regs_const(input string name);

  localparam int RegKindRw = 0;
  localparam int RegKindRo = 1;
  localparam int RegKindW1c = 2;
  localparam int RegKindStatus = 3;
  localparam int unsigned ApbTimeout = 100_000;

  function automatic int unsigned reg_const(string name);
    longint value = au_regs_const(name);
    if (value < 0) au_ref_fail({"register header has no constant ", name});
    return value[31:0];
  endfunction

  // APB master, one transfer at a time, driven on the falling edge of pclk
  bit [31:0] apb_rdata;
  bit apb_error;
  int apb_wait;

  task automatic apb_access(bit is_write, int unsigned offset, bit [31:0] wdata,
                            bit [3:0] strb = 4'hf);
    @(negedge pclk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = is_write;
    apb_paddr = 12'(offset);
    apb_pwdata = wdata;
    apb_pstrb = is_write ? strb : 4'h0;
    @(negedge pclk);
    apb_penable = 1'b1;
    apb_wait = 0;
    while (pready !== 1'b1) begin
      @(negedge pclk);
      apb_wait++;
      if (apb_wait > ApbTimeout) begin
        $display("TEST %s FAILED (seed %0d): APB access to 0x%03h not answered", test_name, seed,
                 offset);
        $fatal(1, "watchdog");
      end
    end
    apb_rdata = prdata;
    apb_error = pslverr;
    @(negedge pclk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(int unsigned offset, bit [31:0] data, bit [3:0] strb = 4'hf);
    apb_access(1'b1, offset, data, strb);
    check(!apb_error, $sformatf("APB write of 0x%08h to 0x%03h answered PSLVERR", data, offset));
  endtask

  task automatic apb_read(int unsigned offset, output bit [31:0] data);
    apb_access(1'b0, offset, '0);
    data = apb_rdata;
    check(!apb_error, $sformatf("APB read of 0x%03h answered PSLVERR", offset));
  endtask

  task automatic expect_reg(int unsigned offset, bit [31:0] expected, string what);
    bit [31:0] data;
    apb_read(offset, data);
    check(data == expected, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, offset,
                                      data, expected));
  endtask

  // Every register's reset value, then every writable field
  task automatic test_regs_map();
    int count = au_regs_map_count();
    int unsigned granule_max = reg_const("BIAS_GRANULE_SHIFT_MAX");
    bit [31:0] table_granules;
    bit [31:0] data;

    note($sformatf("reset values of %0d registers from the software header", count));
    for (int i = 0; i < count; i++) begin
      string name;
      int offset, writable, reset_value, kind;
      au_regs_map_entry(i, int'(SmallBuild), name, offset, writable, reset_value, kind);
      expect_reg(offset, reset_value, {name, " reset value"});
    end

    apb_read(reg_const("BIAS_GRANULES"), table_granules);
    note("writable fields");
    for (int i = 0; i < count; i++) begin
      string name;
      int offset, writable, reset_value, kind;
      bit [31:0] value;
      au_regs_map_entry(i, int'(SmallBuild), name, offset, writable, reset_value, kind);
      case (kind)
        RegKindRw: begin
          for (int round = 0; round < 4; round++) begin
            value = 32'(test_rng.next64());
            // The window and granule fields refuse values past the bias table
            if (offset == reg_const("DM_SIZE")) value = value % (table_granules / 32 + 1);
            if (offset == reg_const("BIAS_GRANULE")) value = value % (granule_max + 1);
            if (round == 3) value = ~value & writable;
            // Start bits would issue a command, which the command tests cover
            if (offset == reg_const("FLIP_REQ")) value &= ~reg_const("FLIP_REQ_START");
            if (offset == reg_const("MAINT_CMD")) value &= ~reg_const("MAINT_CMD_START");
            if (offset == reg_const("DM_SIZE") && round == 3) value = table_granules / 32;
            if (offset == reg_const("BIAS_GRANULE") && round == 3) value = granule_max;
            apb_write(offset, value);
            expect_reg(offset, value & writable, {name, " read back"});
          end
          // A write with no strobe changes nothing
          apb_write(offset, ~value, 4'h0);
          expect_reg(offset, value & writable, {name, " after a write without strobes"});
          apb_write(offset, reset_value);
          expect_reg(offset, reset_value, {name, " written back to its reset value"});
        end
        RegKindRo, RegKindStatus: begin
          // A write to BIAS_QUERY starts a query, which is checked below
          if (offset != reg_const("BIAS_QUERY")) begin
            apb_write(offset, 32'hffff_ffff);
            expect_reg(offset, reset_value, {name, " after a write"});
          end
        end
        RegKindW1c: begin
          apb_write(offset, writable);
          expect_reg(offset, reset_value, {name, " after a clear"});
        end
        default: au_ref_fail({"unknown register kind for ", name});
      endcase
    end

    note("unmapped offsets and a bias query");
    apb_access(1'b0, 12'hffc, '0);
    check(apb_error, "read of an unmapped offset answered OKAY");
    apb_write(reg_const("DM_SIZE"), 32'h1);
    apb_write(reg_const("BIAS_QUERY"), 32'h1);
    apb_read(reg_const("BIAS_QUERY"), data);
    check(data[15:0] == 16'h1, "BIAS_QUERY does not hold the granule asked");
    apb_write(reg_const("DM_SIZE"), 32'h0);

    note("accelerator traffic with the registers at rest");
    test_random((1 << Ports) - 1, 40, 32);
  endtask

  // APB reset alone while the accelerator ports run
  task automatic test_apb_reset_traffic();
    int unsigned interleave = reg_const("DM_INTERLEAVE");
    int unsigned enable = reg_const("IRQ_ENABLE");
    bit [31:0] data;

    apb_write(enable, 32'h0000_0080);
    test_random((1 << Ports) - 1, 150, 64);
    for (int round = 0; round < 6; round++) begin
      clocks(200);
      note($sformatf("APB reset %0d pclk cycles into a write", round));
      @(negedge pclk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b1;
      apb_paddr = 12'(interleave);
      apb_pwdata = 32'(round + 1);
      apb_pstrb = 4'hf;
      @(negedge pclk);
      apb_penable = 1'b1;
      repeat (round) @(negedge pclk);
      presetn = 1'b0;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      repeat (2 + round % 3) @(negedge pclk);
      presetn = 1'b1;

      // Accesses on the AXI and APB ports in the first cycle after the release
      read_line(0, 60, 'h24_0000 + longint'(round));
      apb_read(interleave, data);
      check(data == 32'(round + 1), $sformatf(
            "write cut by the APB reset: DM_INTERLEAVE reads %0d, expected %0d", data, round + 1));
    end
    expect_reg(enable, 32'h0000_0080, "IRQ_ENABLE kept over APB resets");
    wait_quiet("traffic across APB resets");
  endtask

  // Core reset alone while APB accesses go on
  bit credit_seen;
  always @(posedge clk) begin
    if (h2d_req_credit || (|h2d_rsp_credit) || h2d_data_credit || m2s_req_credit ||
        m2s_rwd_credit) begin
      credit_seen = 1'b1;
    end
  end

  task automatic test_core_reset_apb();
    int unsigned interleave = reg_const("DM_INTERLEAVE");
    int unsigned ctrl = reg_const("CACHE_CTRL");
    int lost = 0;
    int performed = 0;
    bit [31:0] data;
    longint unsigned released;

    for (int round = 0; round < 6; round++) begin
      bit answered;
      longint unsigned answer_cycle;
      apb_write(ctrl, reg_const("CLEAN_EVICT"));
      test_random((1 << Ports) - 1, 40, 64);
      clocks(300);
      note($sformatf("core reset %0d cycles into an APB write", 3 * round));
      answered = 1'b0;
      fork
        begin
          apb_write(interleave, 32'h5);
          answered = 1'b1;
          answer_cycle = cycle_count;
        end
        begin
          repeat (3 * round) @(negedge pclk);
          core_reset(16);
          released = cycle_count;
          credit_seen = 1'b0;
          // Accesses on the AXI ports in the first cycle after the release
          clear_stats();
          read_line(0, 1, 'h26_0000 + longint'(round));
          write_line(Ports - 1, 2, 'h26_0100 + longint'(round), CacheWriteBack, 1'b0);
          clocks(NumSets - 8);
          check(!credit_seen, "a credit was returned while the reset sequencer ran");
        end
      join
      apb_read(interleave, data);
      if (data == 32'h5) begin
        performed++;
        check(answer_cycle >= released + longint'(NumSets),
              "write performed after the reset was answered before the sequencer ended");
      end else begin
        lost++;
        check(data == 32'h0, $sformatf("DM_INTERLEAVE reads 0x%0h after a core reset", data));
      end
      expect_reg(ctrl, 32'h0, "CACHE_CTRL back at its reset value");
      wait_quiet("accesses after the core reset");
      check(credit_seen, "no credit returned after the reset sequencer");
    end
    note($sformatf("%0d writes answered before the reset and lost, %0d performed after", lost,
                   performed));

    note("APB access in the first cycle after a core reset");
    apb_write(ctrl, reg_const("CLEAN_EVICT"));
    core_reset(16);
    released = cycle_count;
    apb_read(ctrl, data);
    check(data == 32'h0, "first APB access after the core reset saw the old value");
    check(cycle_count - released >= longint'(NumSets),
          "first APB access after the core reset answered before the sequencer ended");
  endtask

  // CleanEvict for E victims once it is selected
  task automatic test_clean_evict();
    longint unsigned base = 'h48_0000;
    int extra = 4;
    longint unsigned clean = count_of("clean_evict");
    longint unsigned no_data = own_count("clean_evict_no_data");
    longint unsigned shared_victims = host_count("peer_clean_evict_no_data");
    longint unsigned lines[3][$];
    longint lost[3];
    bit [31:0] data;
    for (int step = 0; step < 3; step++) begin
      for (int k = 0; k < NumWays + extra; k++) lines[step].push_back(base + step + longint'(k) * NumSets);
      lost[step] = lost_evictions(lines[step], "clean_evict");
    end

    // A victim that a random snoop of the second agent took counts as evicted, and an E line
    // that a random SnpData left in S leaves without data
    note("CleanEvict selected, E victims");
    apb_write(reg_const("CACHE_CTRL"), reg_const("CLEAN_EVICT"));
    expect_reg(reg_const("CACHE_CTRL"), reg_const("CLEAN_EVICT"), "CLEAN_EVICT set");
    for (int k = 0; k < NumWays + extra; k++) read_line(0, k % 16, lines[0][k]);
    wait_quiet("E victims");
    expect_evictions("clean_evict", clean - (host_count("peer_clean_evict_no_data") - shared_victims),
                     lost[0], lines[0], extra, 1'b1);
    expect_own_delta("clean_evict_no_data", no_data, 0);

    note("CleanEvict selected, S victims still send no data");
    host_knob("grant_s_pct", 100);
    clean = count_of("clean_evict");
    no_data = count_of("clean_evict_no_data");
    for (int k = 0; k < NumWays + extra; k++) read_line(0, k % 16, lines[1][k]);
    wait_quiet("S victims");
    expect_delta("clean_evict", clean, 0);
    expect_evictions("clean_evict_no_data", no_data, lost[1], lines[1], extra, 1'b1);

    note("CleanEvict cleared, E victims send no data");
    host_knob("grant_s_pct", 0);
    apb_write(reg_const("CACHE_CTRL"), 32'h0);
    clean = count_of("clean_evict");
    no_data = count_of("clean_evict_no_data");
    for (int k = 0; k < NumWays + extra; k++) read_line(0, k % 16, lines[2][k]);
    wait_quiet("E victims after the clear");
    expect_delta("clean_evict", clean, 0);
    expect_evictions("clean_evict_no_data", no_data, lost[2], lines[2], extra, 1'b1);
  endtask

  // Testbench backdoor: flip bits in the behavioural models of the data and tag RAMs
  localparam int unsigned BankBits = $clog2(Cfg.NumBanks);
  localparam int unsigned DataRowBits = au_pkg::WordsPerLine * (au_pkg::WordBits + 8);
  localparam int unsigned TagEntryBits = au_pkg::LineAddrWidth - $clog2(NumSets) + 3;
  localparam int unsigned TagWordBits =
      TagEntryBits + au_secded_pkg::au_secded_check_width(TagEntryBits);

  bit backdoor_data_go[Cfg.NumBanks];
  int backdoor_data_row[Cfg.NumBanks];
  bit [DataRowBits-1:0] backdoor_data_mask[Cfg.NumBanks];
  bit backdoor_tag_go;
  int backdoor_tag_set;
  bit [NumWays*TagWordBits-1:0] backdoor_tag_mask;

  // A gate-level netlist has no behavioural RAM models to reach
`ifndef AU_TB_GATE
  for (genvar bank = 0; bank < Cfg.NumBanks; bank++) begin : g_backdoor_bank
    always @(negedge clk) begin
      if (backdoor_data_go[bank]) begin
        u_dut.u_data_array.gen_bank[bank].u_bank.u_ram.memory_q[backdoor_data_row[bank]] ^=
            backdoor_data_mask[bank];
        backdoor_data_go[bank] = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (backdoor_tag_go) begin
      u_dut.u_tag_pipe.u_state.u_tag_ram.memory_q[backdoor_tag_set] ^= backdoor_tag_mask;
      backdoor_tag_go = 1'b0;
    end
  end
`endif

  // Flip the low bits of one data word in every way of the line's set
  task automatic backdoor_data_flip(longint unsigned line_addr, int word, int bits);
    int set = int'(line_addr % NumSets);
    int bank = set % Cfg.NumBanks;
    for (int way = 0; way < NumWays; way++) begin
      backdoor_data_mask[bank] = '0;
      for (int bit_index = 0; bit_index < bits; bit_index++) begin
        backdoor_data_mask[bank][word*(au_pkg::WordBits+8)+bit_index] = 1'b1;
      end
      backdoor_data_row[bank] = (set >> BankBits) * NumWays + way;
      backdoor_data_go[bank] = 1'b1;
      while (backdoor_data_go[bank]) @(posedge clk);
    end
  endtask

  // Flip the low bits of the tag entry of every way of the line's set
  task automatic backdoor_tag_flip(longint unsigned line_addr, int bits);
    backdoor_tag_mask = '0;
    for (int way = 0; way < NumWays; way++) begin
      for (int bit_index = 0; bit_index < bits; bit_index++) begin
        backdoor_tag_mask[way*TagWordBits+bit_index] = 1'b1;
      end
    end
    backdoor_tag_set = int'(line_addr % NumSets);
    backdoor_tag_go = 1'b1;
    while (backdoor_tag_go) @(posedge clk);
  endtask

  // Clear the log and the interrupt status, and enable one class
  task automatic error_log_start(int unsigned irq_class);
    apb_write(reg_const("ERR_STATUS"), reg_const("ERR_STATUS_VALID") |
              reg_const("ERR_STATUS_OVERFLOW"));
    for (int cls = 1; cls < 16; cls++) apb_write(reg_const("ERR_COUNT_BASE") + 4 * cls, 32'hffff);
    apb_write(reg_const("IRQ_STATUS"), 32'hffff_ffff);
    apb_write(reg_const("IRQ_ENABLE"), 32'(1) << irq_class);
    check(!irq, "interrupt high with a clear log");
  endtask

  task automatic expect_record(longint unsigned line_addr, int unsigned cls, int unsigned source,
                               string what);
    bit [31:0] status, addr_lo, addr_hi;
    apb_read(reg_const("ERR_STATUS"), status);
    apb_read(reg_const("ERR_ADDR_LO"), addr_lo);
    apb_read(reg_const("ERR_ADDR_HI"), addr_hi);
    check((status & reg_const("ERR_STATUS_VALID")) != 0, {what, ": no error recorded"});
    check(((status >> reg_const("ERR_STATUS_CLASS_SHIFT")) & reg_const("ERR_STATUS_CLASS_MASK")) ==
          cls, $sformatf("%s: recorded class %0d, expected %0d", what,
                         (status >> reg_const("ERR_STATUS_CLASS_SHIFT")) & 15, cls));
    check(((status >> reg_const("ERR_STATUS_SOURCE_SHIFT")) & reg_const("ERR_STATUS_SOURCE_MASK"))
          == source, $sformatf("%s: recorded source %0d, expected %0d", what,
                               (status >> reg_const("ERR_STATUS_SOURCE_SHIFT")) & 15, source));
    check({addr_hi[19:0], addr_lo[31:6]} == 46'(line_addr), $sformatf(
          "%s: recorded line 0x%0h, expected 0x%0h", what, {addr_hi[19:0], addr_lo[31:6]},
          line_addr));
  endtask

  task automatic expect_count(int unsigned cls, int unsigned expected, string what);
    expect_reg(reg_const("ERR_COUNT_BASE") + 4 * cls, expected, what);
  endtask

  task automatic expect_irq(string what);
    clocks(8);
    check(irq, {what, ": interrupt not raised"});
    apb_write(reg_const("IRQ_STATUS"), 32'hffff_ffff);
    clocks(8);
    check(!irq, {what, ": interrupt still high after the clear"});
  endtask

  // Uncorrectable data in a dirty victim reaches the host poisoned
  task automatic test_err_victim();
    longint unsigned line_addr = 'h13_0005;
    longint unsigned poison = count_of("poison_data");
    longint unsigned dirty = count_of("dirty_evict");
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(reg_const("CLASS_VICTIM_POISONED"));
    note("dirty line with two bits flipped in one word, then evicted");
    write_line(0, 1, line_addr);
    wait_quiet("dirty line");
    backdoor_data_flip(line_addr, 0, 2);
    au_ref_expect_error(longint'(line_addr), 1, 0);
    // Twice the ways, so the pseudo-LRU order cannot keep the dirty line
    for (int k = 1; k <= 2 * NumWays; k++) begin
      read_line(0, k % 16, line_addr + longint'(k) * NumSets);
    end
    wait_quiet("eviction");
    au_ref_forget_line(longint'(line_addr));
    expect_delta("dirty_evict", dirty, 1);
    expect_delta("poison_data", poison, 1);
    check(au_host_line_poisoned(line_addr) != 0, "host holds the evicted line without poison");
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "victim read");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");
    expect_count(reg_const("CLASS_VICTIM_POISONED"), 1, "poisoned victim count");
    expect_irq("poisoned victim");
  endtask

  // Correctable data error on a read hit
  task automatic test_err_data_correctable();
    longint unsigned line_addr = 'h13_0106;
    longint unsigned requests;
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(reg_const("CLASS_DATA_CORRECTED"));
    read_line(0, 1, line_addr);
    wait_quiet("clean line");
    note("one bit flipped in word 3, then a read hit");
    backdoor_data_flip(line_addr, 3, 1);
    requests = count_of("d2h_req");
    read_line(0, 2, line_addr);
    wait_quiet("corrected read");
    expect_delta("d2h_req", requests, 0);
    expect_record(line_addr, reg_const("CLASS_DATA_CORRECTED"), reg_const("SOURCE_ARRAY"),
                  "corrected read");
    expect_count(reg_const("CLASS_DATA_CORRECTED"), 1, "corrected data count");
    expect_irq("corrected data");
  endtask

  // Uncorrectable data error on a read hit of a clean line
  task automatic test_err_read_uncorrectable();
    longint unsigned line_addr = 'h13_0207;
    longint unsigned reads;
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(reg_const("CLASS_DATA_UNCORRECT"));
    read_line(0, 1, line_addr);
    wait_quiet("clean line");
    note("two bits flipped in word 5, then a read hit");
    backdoor_data_flip(line_addr, 5, 2);
    au_ref_expect_error(longint'(line_addr), 1, 1);
    read_line(0, 2, line_addr);
    wait_quiet("failed read");
    check(au_ref_error_count(longint'(line_addr)) >= 1, "read hit did not answer SLVERR");
    au_ref_expect_error(longint'(line_addr), 0, 0);
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "uncorrectable read");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");
    expect_irq("uncorrectable read");
    note("the clean line was dropped, so the next read refetches it");
    reads = count_of("rd_shared");
    read_line(0, 3, line_addr);
    wait_quiet("refetch");
    expect_delta("rd_shared", reads, 1);
  endtask

  // Uncorrectable data error under a partial write
  task automatic test_err_partial_write();
    longint unsigned line_addr = 'h13_0308;
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(reg_const("CLASS_DATA_UNCORRECT"));
    write_line(0, 1, line_addr);
    wait_quiet("dirty line");
    note("two bits flipped in word 0, then a partial write into it");
    backdoor_data_flip(line_addr, 0, 2);
    au_ref_expect_error(longint'(line_addr), 1, 0);
    begin
      au_tb_axi_txn txn = gen.lines_burst(1'b1, 8'(2), line_addr, 1, CacheWriteBack);
      txn.strb[0] = '0;
      txn.strb[0][1:0] = 2'b11;
      masters[0].push(txn);
    end
    wait_quiet("partial write");
    expect_record(line_addr, reg_const("CLASS_DATA_UNCORRECT"), reg_const("SOURCE_ARRAY"),
                  "partial write");
    expect_count(reg_const("CLASS_DATA_UNCORRECT"), 1, "uncorrectable data count");
    expect_irq("partial write");
    note("a later read still sees the error");
    read_line(0, 3, line_addr);
    wait_quiet("read after the partial write");
    check(au_ref_error_count(longint'(line_addr)) >= 1, "read after the partial write was OKAY");
    au_ref_forget_line(longint'(line_addr));
  endtask

  // Tag errors and the re-run of the operation
  task automatic test_err_tag(bit fatal);
    longint unsigned line_addr = fatal ? 'h13_040a : 'h13_0409;
    longint unsigned requests;
    int unsigned cls = fatal ? reg_const("CLASS_TAG_FATAL") : reg_const("CLASS_TAG_CORRECTED");
    // A random snoop of the second agent would take the error away with the line
    peer_avoid(line_addr);
    error_log_start(cls);
    read_line(0, 1, line_addr);
    wait_quiet("clean line");
    note($sformatf("%0d bits flipped in every tag of the set, then a read", fatal ? 2 : 1));
    backdoor_tag_flip(line_addr, fatal ? 2 : 1);
    requests = count_of("rd_shared");
    read_line(0, 2, line_addr);
    wait_quiet("read after the tag error");
    // A fatal error drops the way, so the re-run misses and refetches the line
    expect_delta("rd_shared", requests, fatal ? 1 : 0);
    expect_record(line_addr, cls, reg_const("SOURCE_TAG"), "tag error");
    expect_count(cls, 1, "tag error count");
    expect_irq("tag error");
    requests = count_of("d2h_req");
    read_line(0, 3, line_addr);
    wait_quiet("read after the repair");
    expect_delta("d2h_req", requests, 0);
  endtask

  // Dispatch
  task automatic run_regs_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_map": test_regs_map();
      "apb_reset_traffic": test_apb_reset_traffic();
      "core_reset_apb": test_core_reset_apb();
      "clean_evict": test_clean_evict();
      "err_victim_poison": test_err_victim();
      "err_data_correctable": test_err_data_correctable();
      "err_read_uncorrectable": test_err_read_uncorrectable();
      "err_partial_write": test_err_partial_write();
      "err_tag_correctable": test_err_tag(1'b0);
      "err_tag_fatal": test_err_tag(1'b1);
      default: found = 1'b0;
    endcase
  endtask
