// Register block unit test

`timescale 1ps / 1ps

module tb_au_regs;
  import au_pkg::*;
  import au_tb_pkg::*;

  localparam au_cfg_t Cfg = AuCfgDefault;
  localparam int unsigned InitCycles = 40;
  localparam int unsigned Classes = 16;

  // Offsets, typed in from the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegGeometry = 12'h004;
  localparam logic [11:0] RegResources = 12'h008;
  localparam logic [11:0] RegWidths = 12'h00C;
  localparam logic [11:0] RegBiasGranules = 12'h010;
  localparam logic [11:0] RegCacheCtrl = 12'h100;
  localparam logic [11:0] RegDmBaseLo = 12'h104;
  localparam logic [11:0] RegDmBaseHi = 12'h108;
  localparam logic [11:0] RegDmSize = 12'h10C;
  localparam logic [11:0] RegDmInterleave = 12'h110;
  localparam logic [11:0] RegBiasGranule = 12'h114;
  localparam logic [11:0] RegFlipReq = 12'h200;
  localparam logic [11:0] RegFlipStatus = 12'h204;
  localparam logic [11:0] RegBiasQuery = 12'h208;
  localparam logic [11:0] RegMaintBaseLo = 12'h300;
  localparam logic [11:0] RegMaintBaseHi = 12'h304;
  localparam logic [11:0] RegMaintLinesLo = 12'h308;
  localparam logic [11:0] RegMaintLinesHi = 12'h30C;
  localparam logic [11:0] RegMaintCmd = 12'h310;
  localparam logic [11:0] RegMaintStatus = 12'h314;
  localparam logic [11:0] RegWalkStats = 12'h318;
  localparam logic [11:0] RegErrStatus = 12'h400;
  localparam logic [11:0] RegErrAddrLo = 12'h404;
  localparam logic [11:0] RegErrAddrHi = 12'h408;
  localparam logic [11:0] RegErrInfo = 12'h40C;
  localparam logic [11:0] RegIrqStatus = 12'h500;
  localparam logic [11:0] RegIrqEnable = 12'h504;

  function automatic logic [11:0] reg_err_count(int cls);
    return 12'h440 + 12'(4 * cls);
  endfunction

  // Writable fields of the plain read-write registers
  typedef struct {
    logic [11:0] offset;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$];

  // Clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  logic init_done = 1'b0;
  int unsigned pclk_half = 3700;
  longint unsigned cycle = 0;
  longint unsigned pcycle = 0;

  initial forever #1000 clk = ~clk;
  initial begin
    void'($value$plusargs("pclk_half=%d", pclk_half));
    forever #(pclk_half) pclk = ~pclk;
  end
  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge pclk) pcycle <= pcycle + 1;

  // The reset sequencer runs for InitCycles after the core reset
  int unsigned init_count = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= 0;
      init_done  <= 1'b0;
    end else if (init_count < InitCycles) begin
      init_count <= init_count + 1;
    end else begin
      init_done <= 1'b1;
    end
  end

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Engines
  csr_cfg_t csr;
  logic flip_req_valid;
  logic flip_req_ready = 1'b0;
  flip_req_t flip_req;
  flip_status_t flip_status = '0;
  logic query_valid;
  logic query_ready = 1'b0;
  granule_id_t query_granule;
  logic answer_valid = 1'b0;
  logic answer_device = 1'b0;
  logic maint_valid;
  logic maint_ready = 1'b0;
  maint_cmd_t maint_cmd;
  maint_status_t maint_status = '0;
  walk_stats_t walk_stats = '0;
  logic walk_stats_clear;
  int unsigned walk_clears = 0;
  logic [ErrSources-1:0] err_valid = '0;
  err_event_t [ErrSources-1:0] err = '0;
  logic irq;

  au_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_i         (init_done),
      .pclk_i              (pclk),
      .presetn_i           (presetn),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (3'b000),
      .pready_o            (pready),
      .prdata_o            (prdata),
      .pslverr_o           (pslverr),
      .csr_o               (csr),
      .flip_req_valid_o    (flip_req_valid),
      .flip_req_ready_i    (flip_req_ready),
      .flip_req_o          (flip_req),
      .flip_status_i       (flip_status),
      .bias_query_valid_o  (query_valid),
      .bias_query_ready_i  (query_ready),
      .bias_query_o        (query_granule),
      .bias_answer_valid_i (answer_valid),
      .bias_answer_device_i(answer_device),
      .maint_cmd_valid_o   (maint_valid),
      .maint_cmd_ready_i   (maint_ready),
      .maint_cmd_o         (maint_cmd),
      .maint_status_i      (maint_status),
      .walk_stats_i        (walk_stats),
      .walk_stats_clear_o  (walk_stats_clear),
      .err_valid_i         (err_valid),
      .err_i               (err),
      .irq_o               (irq)
  );

  // Watchdog
  longint unsigned max_cycles = 400_000;
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("FAIL watchdog: cycle limit %0d reached", max_cycles);
      $fatal(1, "watchdog");
    end
  end

  // Seeded generator
  longint unsigned rng_state = 64'h1234_5678;
  function automatic longint unsigned next64();
    longint unsigned z;
    rng_state += 64'h9e37_79b9_7f4a_7c15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic int below(int limit);
    return int'(next64() % longint'(limit));
  endfunction

  // One APB transfer; returns the read data, PSLVERR and the pclk cycles it took
  logic [31:0] last_rdata;
  bit last_error;
  int last_wait;

  task automatic apb(bit is_write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    @(negedge pclk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = is_write;
    paddr = addr;
    pwdata = wdata;
    pstrb = is_write ? strb : 4'h0;
    @(negedge pclk);
    penable = 1'b1;
    last_wait = 0;
    while (!pready) begin
      @(negedge pclk);
      last_wait++;
    end
    last_rdata = prdata;
    last_error = pslverr;
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
    pwdata = '0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    apb(1'b1, addr, data, strb);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    apb(1'b0, addr, '0, '0);
    data = last_rdata;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    read_reg(addr, data);
    check(!last_error && data === expected, $sformatf(
          "%s: read 0x%03h gave 0x%08h err %0d, expected 0x%08h", what, addr, data, last_error,
          expected));
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] data, bit error, string what,
                              logic [3:0] strb = 4'hf);
    write_reg(addr, data, strb);
    check(last_error == error, $sformatf("%s: write 0x%03h answered PSLVERR %0d, expected %0d",
                                         what, addr, last_error, error));
  endtask

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Expected identification values, from the specification
  function automatic logic [31:0] id_value(logic [11:0] offset);
    case (offset)
      RegId: return 32'hA0DC_0100;
      RegGeometry:
      return (32'(Cfg.NumPorts) << 24) | (32'(Cfg.NumBanks) << 16) |
          (32'($clog2(Cfg.NumSets)) << 8) | 32'(Cfg.NumWays);
      RegResources:
      return (32'(Cfg.MshrMerges) << 24) | (32'(Cfg.NumEvicts) << 16) | 32'(Cfg.NumMshrs);
      RegWidths:
      return (32'(Cfg.H2dRspLanes) << 20) | (32'(Cfg.D2hReqLanes) << 16) |
          (32'(Cfg.MemDataWidth / 8) << 8) | 32'(Cfg.PortDataWidth / 8);
      RegBiasGranules: return 32'(Cfg.BiasGranules);
      default: return 32'h0;
    endcase
  endfunction

  // Expected error log
  int unsigned expected_count[Classes];
  bit expected_valid;
  bit expected_overflow;
  int unsigned expected_class;
  int unsigned expected_source;
  longint unsigned expected_addr;
  int unsigned expected_info;
  logic [18:0] expected_irq_status;

  function automatic void model_clear();
    foreach (expected_count[c]) expected_count[c] = 0;
    expected_valid = 0;
    expected_overflow = 0;
    expected_class = 0;
    expected_source = 0;
    expected_addr = 0;
    expected_info = 0;
    expected_irq_status = '0;
  endfunction

  // Drive one cycle of events and update the model
  task automatic inject(logic [ErrSources-1:0] valid, err_event_t events[ErrSources]);
    int live = 0;
    @(negedge clk);
    err_valid = valid;
    for (int s = 0; s < ErrSources; s++) err[s] = events[s];
    @(negedge clk);
    err_valid = '0;
    err = '0;
    for (int s = 0; s < ErrSources; s++) begin
      if (valid[s]) begin
        int cls = int'(events[s].cls);
        if (expected_count[cls] < 16'hffff) expected_count[cls]++;
        expected_irq_status[cls] = 1'b1;
        if (!expected_valid) begin
          expected_valid = 1;
          expected_class = cls;
          expected_source = s;
          expected_addr = longint'(events[s].addr);
          expected_info = int'(events[s].info);
        end else begin
          expected_overflow = 1;
        end
      end
    end
  endtask

  function automatic err_event_t make_event(err_class_e cls);
    err_event_t value;
    value.cls  = cls;
    value.addr = line_addr_t'(next64());
    value.info = 16'(next64());
    return value;
  endfunction

  task automatic check_log(string what);
    logic [31:0] status = {
      20'd0, 4'(expected_source), 4'(expected_class), 2'b00, expected_overflow, expected_valid
    };
    expect_read(RegErrStatus, status, {what, ": ERR_STATUS"});
    if (expected_valid) begin
      expect_read(RegErrAddrLo, {expected_addr[25:0], 6'd0}, {what, ": ERR_ADDR_LO"});
      expect_read(RegErrAddrHi, {12'd0, expected_addr[45:26]}, {what, ": ERR_ADDR_HI"});
      expect_read(RegErrInfo, {16'd0, 16'(expected_info)}, {what, ": ERR_INFO"});
    end
    for (int c = 1; c < Classes; c++) begin
      expect_read(reg_err_count(c), expected_count[c], $sformatf("%s: ERR_COUNT%0d", what, c));
    end
    expect_read(RegIrqStatus, {13'd0, expected_irq_status}, {what, ": IRQ_STATUS"});
  endtask

  // Core and APB resets
  task automatic core_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clocks(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic apb_reset(int cycles);
    @(negedge pclk);
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge pclk);
    presetn = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
    clocks(2);
  endtask

  // Reset values and identification
  task automatic test_reset_values();
    progress("reset values");
    expect_read(RegId, id_value(RegId), "ID");
    expect_read(RegGeometry, id_value(RegGeometry), "GEOMETRY");
    expect_read(RegResources, id_value(RegResources), "RESOURCES");
    expect_read(RegWidths, id_value(RegWidths), "WIDTHS");
    expect_read(RegBiasGranules, id_value(RegBiasGranules), "BIAS_GRANULES");
    foreach (rw_regs[i]) expect_read(rw_regs[i].offset, 32'h0, "reset value");
    expect_read(RegFlipStatus, 32'h0, "FLIP_STATUS reset");
    expect_read(RegBiasQuery, 32'h0, "BIAS_QUERY reset");
    expect_read(RegMaintCmd, 32'h0, "MAINT_CMD reset");
    expect_read(RegMaintStatus, 32'h0, "MAINT_STATUS reset");
    expect_read(RegErrStatus, 32'h0, "ERR_STATUS reset");
    expect_read(RegErrAddrLo, 32'h0, "ERR_ADDR_LO reset");
    expect_read(RegErrAddrHi, 32'h0, "ERR_ADDR_HI reset");
    expect_read(RegErrInfo, 32'h0, "ERR_INFO reset");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS reset");
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE reset");
    for (int c = 1; c < Classes; c++) expect_read(reg_err_count(c), 32'h0, "ERR_COUNT reset");
    check(csr == '0, "configuration output not at its reset value");
    check(!irq, "interrupt high after reset");
  endtask

  // Writable fields, reserved bits and byte strobes
  task automatic test_read_write();
    progress("read and write of every plain field, with byte strobes");
    foreach (rw_regs[i]) begin
      logic [31:0] value = 32'(next64());
      expect_write(rw_regs[i].offset, value, 1'b0, "full write");
      expect_read(rw_regs[i].offset, value & rw_regs[i].mask, "full write read back");
      expect_write(rw_regs[i].offset, ~value, 1'b0, "inverted write");
      expect_read(rw_regs[i].offset, ~value & rw_regs[i].mask, "inverted write read back");
      value = ~value & rw_regs[i].mask;
      for (int strobe = 1; strobe < 15; strobe++) begin
        logic [31:0] next = 32'(next64());
        logic [31:0] lanes;
        for (int lane = 0; lane < 4; lane++) lanes[lane*8+:8] = {8{strobe[lane]}};
        expect_write(rw_regs[i].offset, next, 1'b0, "strobed write", 4'(strobe));
        value = ((value & ~lanes) | (next & lanes)) & rw_regs[i].mask;
        expect_read(rw_regs[i].offset, value, $sformatf("strobe 0x%0h", strobe));
      end
      expect_write(rw_regs[i].offset, 32'h0, 1'b0, "clear");
    end

    progress("configuration outputs follow the registers");
    expect_write(RegCacheCtrl, 32'h1, 1'b0, "CLEAN_EVICT");
    expect_write(RegDmBaseLo, 32'hffe0_0000, 1'b0, "DM_BASE_LO");
    expect_write(RegDmBaseHi, 32'h000a_bcde, 1'b0, "DM_BASE_HI");
    expect_write(RegDmSize, 32'h0000_0123, 1'b0, "DM_SIZE");
    expect_write(RegDmInterleave, 32'h0000_0009, 1'b0, "DM_INTERLEAVE");
    expect_write(RegBiasGranule, 32'h0000_0005, 1'b0, "BIAS_GRANULE");
    check(csr.clean_evict == 1'b1, "csr clean_evict");
    check(csr.dm_base == line_addr_t'(64'habcde_ffe0_0000 >> 6), $sformatf(
          "csr dm_base 0x%0h", csr.dm_base));
    check(csr.dm_size == 20'h123, "csr dm_size");
    check(csr.interleave == 4'h9, "csr interleave");
    check(csr.granule == 3'h5, "csr granule");

    progress("read-only registers ignore writes");
    expect_write(RegId, 32'h1234_5678, 1'b0, "write to ID");
    expect_read(RegId, id_value(RegId), "ID after a write");
    expect_write(RegGeometry, 32'hffff_ffff, 1'b0, "write to GEOMETRY");
    expect_read(RegGeometry, id_value(RegGeometry), "GEOMETRY after a write");
    expect_write(RegErrAddrLo, 32'hffff_ffff, 1'b0, "write to ERR_ADDR_LO");
    expect_read(RegErrAddrLo, 32'h0, "ERR_ADDR_LO after a write");
    expect_write(RegMaintStatus, 32'hffff_ffff, 1'b0, "write to MAINT_STATUS");
    expect_read(RegMaintStatus, 32'h0, "MAINT_STATUS after a write");
  endtask

  // Unmapped offsets
  task automatic test_unmapped();
    logic [11:0] holes[] = '{
        12'h014,
        12'h0fc,
        12'h118,
        12'h20c,
        12'h31c,
        12'h410,
        12'h43c,
        12'h440,
        12'h480,
        12'h508,
        12'h800,
        12'hffc
    };
    progress("unmapped offsets answer PSLVERR");
    foreach (holes[i]) begin
      apb(1'b0, holes[i], '0, '0);
      check(last_error && last_rdata == 32'h0, $sformatf(
            "read of unmapped 0x%03h: err %0d data 0x%08h", holes[i], last_error, last_rdata));
      expect_write(holes[i], 32'hffff_ffff, 1'b1, "write to unmapped offset");
    end
    progress("byte offsets within a register address the register");
    expect_read(RegId | 12'h3, id_value(RegId), "ID at offset 3");
  endtask

  // Out-of-range values
  task automatic test_refused();
    logic [19:0] max_size;
    progress("out-of-range granule sizes and windows are refused");
    expect_write(RegDmSize, 32'h0, 1'b0, "empty window");
    expect_write(RegBiasGranule, 32'h0, 1'b0, "64 KiB granule");
    expect_write(RegBiasGranule, 32'h6, 1'b1, "granule shift 6");
    expect_write(RegBiasGranule, 32'h7, 1'b1, "granule shift 7");
    expect_read(RegBiasGranule, 32'h0, "granule after refused writes");

    // At 64 KiB granules, a window unit of 2 MiB is 32 granules
    max_size = 20'(Cfg.BiasGranules / 32);
    expect_write(RegDmSize, 32'(max_size), 1'b0, "largest window at 64 KiB");
    expect_write(RegDmSize, 32'(max_size) + 1, 1'b1, "window past the table");
    expect_read(RegDmSize, 32'(max_size), "size after a refused write");
    expect_write(RegDmSize, 32'h000f_ffff, 1'b1, "largest size at 64 KiB");
    expect_write(RegBiasGranule, 32'h5, 1'b0, "2 MiB granule");
    expect_write(RegDmSize, 32'(Cfg.BiasGranules), 1'b0, "largest window at 2 MiB");
    expect_write(RegBiasGranule, 32'h4, 1'b1, "smaller granule with a full table");
    expect_read(RegBiasGranule, 32'h5, "granule after a refused write");
    expect_write(RegDmSize, 32'h0, 1'b0, "empty window");
    expect_write(RegBiasGranule, 32'h0, 1'b0, "64 KiB granule");

    progress("flip, query and maintenance refusals");
    expect_write(RegFlipReq, 32'h8000_0000, 1'b1, "flip with an empty window");
    expect_read(RegFlipReq, 32'h0, "FLIP_REQ after a refused start");
    expect_write(RegBiasQuery, 32'h0000_0000, 1'b1, "query with an empty window");
    expect_write(RegDmSize, 32'h2, 1'b0, "window of two units");
    expect_write(RegFlipReq, 32'h8000_0040, 1'b1, "flip of granule 64 of 64");
    expect_write(RegFlipReq, 32'h8001_003f, 1'b0, "flip of granule 63 to device");
    check(flip_req_valid && flip_req.granule == 16'h3f && flip_req.to_device,
          "flip request not presented");
    expect_read(RegFlipStatus, 32'h1, "flip pending");
    expect_write(RegFlipReq, 32'h8000_0001, 1'b1, "second flip while pending");
    expect_read(RegFlipReq, 32'h0001_003f, "FLIP_REQ after a refused start");
    expect_write(RegFlipReq, 32'h0000_0005, 1'b0, "fields without start");
    check(flip_req.granule == 16'h3f, "pending flip changed by a later write");
    expect_write(RegBiasQuery, 32'h0000_0040, 1'b1, "query of granule 64 of 64");
    expect_write(RegBiasQuery, 32'h0000_0003, 1'b0, "query of granule 3");
    expect_write(RegBiasQuery, 32'h0000_0004, 1'b1, "second query while pending");
    expect_read(RegBiasQuery, 32'h2000_0003, "query pending");

    expect_write(RegMaintCmd, 32'h8000_0010, 1'b1, "maintenance with OP 0");
    expect_write(RegMaintCmd, 32'h8000_0001, 1'b1, "range of zero lines");
    expect_write(RegMaintLinesLo, 32'h0000_0010, 1'b0, "16 lines");
    expect_write(RegMaintBaseLo, 32'hffff_ffc0, 1'b0, "base low");
    expect_write(RegMaintBaseHi, 32'h000f_ffff, 1'b0, "base at the top line");
    clocks(4);
    expect_write(RegMaintCmd, 32'h8000_0003, 1'b1, "range past the address space");
    expect_read(RegMaintCmd, 32'h0, "MAINT_CMD after a refused start");
    expect_write(RegMaintCmd, 32'h8000_0012, 1'b0, "whole-cache invalidate");
    check(maint_valid && maint_cmd.op == MaintInvalidate && maint_cmd.whole,
          "maintenance command not presented");
    expect_write(RegMaintCmd, 32'h8000_0012, 1'b1, "second command while pending");
    expect_read(RegMaintStatus, 32'h1, "maintenance pending");
    expect_write(RegMaintBaseHi, 32'h000f_fffe, 1'b0, "base below the top");
    expect_write(RegMaintLinesLo, 32'h0400_0000, 1'b0, "lines to the end");
    expect_write(RegMaintLinesLo, 32'h0000_0001, 1'b0, "lines to the end");
    expect_write(RegMaintLinesHi, 32'h0000_0000, 1'b0, "lines high");
  endtask

  always @(posedge clk) begin
    if (rst_n && walk_stats_clear) walk_clears++;
  end

  // Walk figures read through and cleared by bit 31
  task automatic test_walk_stats();
    int unsigned clears;
    progress("walk step figures");
    expect_read(RegWalkStats, 32'h0, "WALK_STATS reset");
    walk_stats = '{busy_retries: 15'h5a5a, longest_wait: 16'hc3e1};
    expect_read(RegWalkStats, 32'h5a5a_c3e1, "WALK_STATS fields");
    clears = walk_clears;
    expect_write(RegWalkStats, 32'h7fff_ffff, 1'b0, "write to WALK_STATS without the clear bit");
    check(walk_clears == clears, "a write without the clear bit cleared the walk figures");
    expect_write(RegWalkStats, 32'h8000_0000, 1'b0, "clear without its strobe", 4'h7);
    check(walk_clears == clears, "a clear without the strobe of its byte cleared the figures");
    expect_write(RegWalkStats, 32'h8000_0000, 1'b0, "clear of WALK_STATS");
    check(walk_clears == clears + 1, "one clear pulse for the write of the clear bit");
    expect_read(RegWalkStats, 32'h5a5a_c3e1, "WALK_STATS read back from the walker");
    walk_stats = '0;
  endtask

  // Engines take and report
  task automatic test_engines();
    logic [31:0] data;
    progress("engines take the pending commands and report");
    @(negedge clk);
    flip_req_ready = 1'b1;
    maint_ready = 1'b1;
    query_ready = 1'b1;
    @(negedge clk);
    flip_req_ready = 1'b0;
    maint_ready = 1'b0;
    query_ready = 1'b0;
    check(!flip_req_valid && !maint_valid && !query_valid, "commands still presented after ready");
    flip_status.busy = 1'b1;
    maint_status.busy = 1'b1;
    expect_read(RegFlipStatus, 32'h2, "flip busy");
    expect_read(RegMaintStatus, 32'h2, "maintenance busy");
    expect_read(RegBiasQuery, 32'h2000_0003, "query waits for its answer");

    @(negedge clk);
    answer_valid = 1'b1;
    answer_device = 1'b1;
    @(negedge clk);
    answer_valid = 1'b0;
    answer_device = 1'b0;
    expect_read(RegBiasQuery, 32'hc000_0003, "query answered device");

    @(negedge clk);
    flip_status = '{busy: 1'b0, done: 1'b1, cancelled: 1'b0, granule: 16'h3f};
    maint_status = '{busy: 1'b0, done: 1'b1};
    @(negedge clk);
    flip_status = '0;
    maint_status = '0;
    expect_read(RegFlipStatus, 32'h003f_0000, "flip done");
    expect_read(RegIrqStatus, 32'h0003_0000, "done status bits");
    check(!irq, "interrupt without an enable");
    expect_write(RegIrqEnable, 32'h0002_0000, 1'b0, "enable flip done");
    clocks(2);
    check(irq, "interrupt for an enabled flip done");
    expect_write(RegIrqStatus, 32'h0001_0000, 1'b0, "clear maintenance done");
    check(irq, "interrupt dropped by clearing another bit");
    expect_write(RegIrqStatus, 32'h0002_0000, 1'b0, "clear flip done");
    clocks(2);
    check(!irq, "interrupt after its status bit was cleared");
    expect_read(RegIrqStatus, 32'h0, "status after clears");

    progress("a cancelled flip");
    expect_write(RegFlipReq, 32'h8000_0007, 1'b0, "flip of granule 7");
    expect_write(RegIrqEnable, 32'h0004_0000, 1'b0, "enable flip cancelled");
    @(negedge clk);
    flip_req_ready = 1'b1;
    @(negedge clk);
    flip_req_ready = 1'b0;
    flip_status = '{busy: 1'b0, done: 1'b0, cancelled: 1'b1, granule: 16'h7};
    @(negedge clk);
    flip_status = '0;
    clocks(2);
    check(irq, "interrupt for a cancelled flip");
    expect_read(RegFlipStatus, 32'h0007_0004, "flip cancelled");
    expect_read(RegIrqStatus, 32'h0004_0000, "cancel status bit");
    expect_write(RegIrqStatus, 32'hffff_ffff, 1'b0, "clear every status bit");
    expect_write(RegIrqEnable, 32'h0, 1'b0, "disable");
    check(!irq, "interrupt after clearing");

    progress("a range command carries its base and count");
    expect_write(RegMaintBaseLo, 32'h1234_5640, 1'b0, "base low");
    expect_write(RegMaintBaseHi, 32'h0000_0abc, 1'b0, "base high");
    expect_write(RegMaintLinesLo, 32'h0000_0100, 1'b0, "256 lines");
    expect_write(RegMaintLinesHi, 32'h0000_0001, 1'b0, "lines high");
    clocks(4);
    expect_write(RegMaintCmd, 32'h8000_0001, 1'b0, "clean the range");
    check(maint_valid && maint_cmd.op == MaintClean && !maint_cmd.whole &&
          maint_cmd.base == line_addr_t'(64'h0abc_1234_5640 >> 6) &&
          maint_cmd.lines == line_addr_t'(64'h1_0000_0100), "range command payload");
    read_reg(RegMaintCmd, data);
    check(data == 32'h1, "MAINT_CMD keeps OP and reads START as zero");
    @(negedge clk);
    maint_ready = 1'b1;
    @(negedge clk);
    maint_ready = 1'b0;
  endtask

  // Window units of 2 MiB below 2^52
  localparam longint unsigned TopUnits = 64'h8000_0000;

  // Set the window from its distance to 2^52 in 2 MiB units
  task automatic set_window(longint unsigned units_left, int unsigned size, int unsigned shift);
    longint unsigned base_units;
    base_units = TopUnits - units_left;
    expect_write(RegDmSize, 32'h0, 1'b0, "empty window");
    expect_write(RegBiasGranule, 32'(shift), 1'b0, "granule size");
    expect_write(RegDmBaseLo, 32'(base_units[10:0]) << 21, 1'b0, "DM_BASE_LO");
    expect_write(RegDmBaseHi, 32'(base_units >> 11), 1'b0, "DM_BASE_HI");
    expect_write(RegDmSize, 32'(size), 1'b0, "window size");
  endtask

  // Granules of the window that lie below 2^52
  function automatic longint unsigned granules_below_top(longint unsigned units_left,
                                                         int unsigned size, int unsigned shift);
    longint unsigned held_units;
    held_units = (longint'(size) < units_left) ? longint'(size) : units_left;
    return held_units << (5 - shift);
  endfunction

  // Take the pending flip, and take and answer the pending query
  task automatic take_flip();
    @(negedge clk);
    flip_req_ready = 1'b1;
    @(negedge clk);
    flip_req_ready = 1'b0;
    check(!flip_req_valid, "flip still presented after ready");
  endtask

  task automatic answer_query();
    @(negedge clk);
    query_ready = 1'b1;
    @(negedge clk);
    query_ready = 1'b0;
    answer_valid = 1'b1;
    @(negedge clk);
    answer_valid = 1'b0;
    check(!query_valid, "query still presented after ready");
  endtask

  // The last granule below 2^52 is accepted and the first past it refused
  task automatic check_window_end(longint unsigned units_left, int unsigned size,
                                  int unsigned shift);
    longint unsigned count;
    string what;
    count = granules_below_top(units_left, size, shift);
    what = $sformatf("%0d units below 2^52, size %0d, shift %0d, %0d granules", units_left, size,
                     shift, count);
    set_window(units_left, size, shift);
    if (count <= 64'hffff) begin
      expect_write(RegFlipReq, 32'h8001_0000 | 32'(count), 1'b1, {"flip past the end: ", what});
      check(!flip_req_valid, {"flip past the end presented: ", what});
      expect_write(RegBiasQuery, 32'(count), 1'b1, {"query past the end: ", what});
    end
    expect_write(RegFlipReq, 32'h8001_0000 | 32'(count - 1), 1'b0,
                 {"flip of the last granule: ", what});
    check(flip_req_valid && flip_req.granule == granule_id_t'(count - 1) && flip_req.to_device,
          {"last granule flip not presented: ", what});
    take_flip();
    expect_write(RegBiasQuery, 32'(count - 1), 1'b0, {"query of the last granule: ", what});
    check(query_valid && query_granule == granule_id_t'(count - 1),
          {"last granule query not presented: ", what});
    answer_query();
  endtask

  // A window that extends past 2^52 ends there
  task automatic test_window_top();
    logic [31:0] base_lo, base_hi, size, shift, flip_fields;
    int unsigned max_size;
    progress("windows that reach 2^52 hold only the granules below it");
    read_reg(RegDmBaseLo, base_lo);
    read_reg(RegDmBaseHi, base_hi);
    read_reg(RegDmSize, size);
    read_reg(RegBiasGranule, shift);
    max_size = Cfg.BiasGranules / 32;

    // Base 4 MiB below 2^52, four units, 64 KiB granules: 64 of 128 below
    set_window(2, 4, 0);
    read_reg(RegFlipReq, flip_fields);
    expect_write(RegFlipReq, 32'h8001_0046, 1'b1, "flip of granule 70 past 2^52");
    expect_read(RegFlipReq, flip_fields, "FLIP_REQ after a refused start");
    expect_write(RegBiasQuery, 32'h0000_0046, 1'b1, "query of granule 70 past 2^52");
    expect_write(RegFlipReq, 32'h8000_0040, 1'b1, "flip of granule 64 at 2^52");

    // The size check keeps its DM_SIZE figure however much lies past 2^52
    expect_write(RegDmSize, 32'(max_size), 1'b0, "largest window at 64 KiB near 2^52");
    expect_write(RegDmSize, 32'(max_size + 1), 1'b1, "window past the table near 2^52");
    expect_write(RegBiasGranule, 32'h1, 1'b0, "128 KiB granule near 2^52");
    expect_write(RegDmSize, 32'(2 * max_size), 1'b0, "largest window at 128 KiB near 2^52");
    expect_write(RegBiasGranule, 32'h0, 1'b1, "smaller granule with a full table near 2^52");

    // Check ends around 2^52 and around a 2 TiB carry of the base
    check_window_end(2, 4, 0);
    check_window_end(2, 4, 5);
    check_window_end(1, 1, 5);
    check_window_end(1, 1, 0);
    check_window_end(1, 3, 2);
    check_window_end(4, 4, 0);
    check_window_end(4, 3, 0);
    check_window_end(4096, 4, 0);
    check_window_end(64'h10_0001, 5, 0);
    check_window_end(64'h0f_ffff, 5, 0);
    check_window_end(3, max_size, 0);
    check_window_end(300, Cfg.BiasGranules, 5);
    check_window_end(TopUnits, 7, 1);
    check_window_end(TopUnits, Cfg.BiasGranules, 5);

    // Check random windows, half of them reaching past 2^52
    for (int i = 0; i < 24; i++) begin
      int unsigned rand_shift;
      int unsigned rand_size;
      longint unsigned units_left;
      rand_shift = below(6);
      rand_size = 1 + below(int'(Cfg.BiasGranules >> (5 - rand_shift)));
      if (below(2) == 0) begin
        units_left = 1 + longint'(below(int'(rand_size)));
      end else begin
        units_left = 1 + (next64() % TopUnits);
      end
      check_window_end(units_left, rand_size, rand_shift);
    end

    // Restore the window of the earlier tests
    expect_write(RegDmSize, 32'h0, 1'b0, "empty window");
    expect_write(RegBiasGranule, shift, 1'b0, "granule size restored");
    expect_write(RegDmBaseLo, base_lo, 1'b0, "DM_BASE_LO restored");
    expect_write(RegDmBaseHi, base_hi, 1'b0, "DM_BASE_HI restored");
    expect_write(RegDmSize, size, 1'b0, "DM_SIZE restored");
  endtask

  // Error log
  task automatic test_error_log();
    err_event_t events[ErrSources];
    logic [ErrSources-1:0] valid;
    progress("first error, counters and overflow");
    expect_write(RegErrStatus, 32'h3, 1'b0, "clear the record");
    for (int c = 1; c < Classes; c++) expect_write(reg_err_count(c), 32'hffff, 1'b0, "clear count");
    expect_write(RegIrqStatus, 32'hffff_ffff, 1'b0, "clear status");
    model_clear();
    check_log("empty log");

    foreach (events[s]) events[s] = '0;
    events[ErrSrcArray] = make_event(ErrDataUncorrectable);
    inject(10'(1 << ErrSrcArray), events);
    check_log("one event");

    events[ErrSrcEvict] = make_event(ErrVictimPoisoned);
    inject(10'(1 << ErrSrcEvict), events);
    check_log("second event overflows");

    progress("clearing the record lets the next event in");
    expect_write(RegErrStatus, 32'h1, 1'b0, "clear VALID");
    expected_valid = 0;
    check_log("record cleared, overflow kept");
    expect_write(RegErrStatus, 32'h2, 1'b0, "clear OVERFLOW");
    expected_overflow = 0;
    events[ErrSrcTag] = make_event(ErrTagCorrected);
    inject(10'(1 << ErrSrcTag), events);
    check_log("new first event");

    progress("several events in one cycle");
    expect_write(RegErrStatus, 32'h3, 1'b0, "clear");
    expected_valid = 0;
    expected_overflow = 0;
    for (int s = 0; s < ErrSources; s++) events[s] = make_event(err_class_e'(1 + below(9)));
    valid = 10'b10_1010_1000;
    inject(valid, events);
    check_log("lowest source recorded");

    progress("random events from every source");
    repeat (40) begin
      for (int s = 0; s < ErrSources; s++) events[s] = make_event(err_class_e'(1 + below(9)));
      valid = 10'(next64()) & 10'(next64());
      inject(valid, events);
    end
    check_log("random events");

    progress("counters clear bit by bit");
    begin
      int c = int'(events[0].cls);
      expect_write(reg_err_count(c), 32'h0000_0001, 1'b0, "clear bit 0");
      expected_count[c] &= ~1;
      expect_write(reg_err_count(c), 32'h0000_0100, 1'b0, "clear bit 8 by the upper byte", 4'h2);
      expected_count[c] &= ~32'h100;
      expect_write(reg_err_count(c), 32'h0000_0002, 1'b0, "strobe off, nothing cleared", 4'h2);
      check_log("partial clears");
    end

    progress("counters saturate");
    for (int s = 0; s < ErrSources; s++) events[s] = make_event(ErrProtocol);
    repeat (6600) inject('1, events);
    check_log("saturated counter");
    check(expected_count[ErrProtocol] == 16'hffff, "model did not saturate");

    progress("error interrupt by class");
    expect_write(RegIrqStatus, 32'hffff_ffff, 1'b0, "clear status");
    expected_irq_status = '0;
    expect_write(RegIrqEnable, 32'(1) << ErrGoError, 1'b0, "enable GO_ERROR");
    foreach (events[s]) events[s] = '0;
    events[ErrSrcMshr] = make_event(ErrPoisonedFill);
    inject(10'(1 << ErrSrcMshr), events);
    clocks(6);
    check(!irq, "interrupt for a class that is not enabled");
    events[ErrSrcHost] = make_event(ErrGoError);
    inject(10'(1 << ErrSrcHost), events);
    clocks(6);
    check(irq, "no interrupt for an enabled class");
    check_log("interrupt status");
    expect_write(RegIrqEnable, 32'h0, 1'b0, "disable");
    clocks(2);
    check(!irq, "interrupt with its enable cleared");
    expect_write(RegIrqStatus, 32'hffff_ffff, 1'b0, "clear status");
    expected_irq_status = '0;
  endtask

  // APB reset alone in mid-access: the crossing access is performed once
  task automatic test_apb_reset();
    logic [31:0] data;
    int flips;
    progress("APB reset alone while accesses cross");
    expect_write(RegDmSize, 32'h1, 1'b0, "window");
    expect_write(RegCacheCtrl, 32'h1, 1'b0, "CLEAN_EVICT");
    for (int delay = 0; delay < 12; delay++) begin
      // Start a flip once the handshake is free, and cut the APB side a
      // few pclk cycles after its request has been raised
      flips = 0;
      clocks(12);
      fork
        begin
          @(negedge pclk);
          psel = 1'b1;
          penable = 1'b0;
          pwrite = 1'b1;
          paddr = RegFlipReq;
          pwdata = 32'h8000_0000 | 32'(delay);
          pstrb = 4'hf;
          @(negedge pclk);
          penable = 1'b1;
          repeat (delay) @(negedge pclk);
        end
      join
      apb_reset(2 + delay % 3);
      // The first access after the release: it must wait for the crossing
      expect_read(RegCacheCtrl, 32'h1, "first access after the APB reset");
      expect_read(RegFlipStatus, 32'h0007_0005, "the cut flip was performed");
      expect_read(RegFlipReq, 32'(delay), "FLIP_REQ holds the cut write");
      @(negedge clk);
      flip_req_ready = 1'b1;
      @(negedge clk);
      flip_req_ready = 1'b0;
      flips++;
      check(flip_req.granule == 16'(delay), "flip of the cut write");
      clocks(4);
      check(!flip_req_valid, "cut flip was requested twice");
      expect_read(RegFlipStatus, 32'h0007_0004, "no second flip");
    end
    expect_read(RegDmSize, 32'h1, "register kept over APB resets");
    check(csr.clean_evict, "configuration kept over APB resets");
  endtask

  // Core reset alone in mid-access: answered before, or performed once after
  task automatic test_core_reset();
    logic [31:0] data;
    longint unsigned started;
    int lost;
    int performed;
    lost = 0;
    performed = 0;
    progress("core reset alone while accesses wait and cross");
    for (int delay = 0; delay < 40; delay += 2) begin
      bit answered_in_reset;
      expect_write(RegDmInterleave, 32'h0, 1'b0, "interleave cleared");
      answered_in_reset = 0;
      fork
        write_reg(RegDmInterleave, 32'h5);
        begin
          repeat (delay) @(negedge clk);
          core_reset(6);
        end
      join_any
      // The write ends either before the sequencer is done or after it
      wait fork;
      answered_in_reset = !init_done;
      check(!last_error, "write answered with PSLVERR across a core reset");
      read_reg(RegDmInterleave, data);
      if (data == 32'h5) begin
        performed++;
        check(!answered_in_reset, "write answered during the sequencer was performed after it");
      end else begin
        lost++;
        check(data == 32'h0, $sformatf("interleave 0x%0h after a core reset", data));
      end
    end
    note_counts(lost, performed);

    progress("access in the first cycle after the core reset");
    expect_write(RegCacheCtrl, 32'h1, 1'b0, "CLEAN_EVICT");
    core_reset(5);
    started = cycle;
    fork
      read_reg(RegCacheCtrl, data);
      begin
        while (!init_done) begin
          @(posedge clk);
          check(!pready, "PREADY while the reset sequencer runs");
        end
      end
    join
    check(data == 32'h0 && !last_error, "first access after the core reset");
    check(cycle - started >= InitCycles, "first access answered before the sequencer ended");
  endtask

  task automatic note_counts(int lost, int performed);
    progress($sformatf("core reset sweep: %0d writes lost with the registers, %0d performed after",
                       lost, performed));
    check(lost > 0 && performed > 0, "sweep did not reach both outcomes");
  endtask

  task automatic test_first_cycle_after_apb_reset();
    progress("access in the first cycle after the APB reset");
    expect_write(RegDmInterleave, 32'h3, 1'b0, "interleave");
    @(negedge pclk);
    presetn = 1'b0;
    repeat (3) @(negedge pclk);
    presetn = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = RegDmInterleave;
    pstrb = 4'h0;
    @(negedge pclk);
    penable = 1'b1;
    while (!pready) @(negedge pclk);
    check(prdata == 32'h3 && !pslverr, "first access after the APB reset");
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state ^= seed;
    rw_regs = '{
        '{RegCacheCtrl, 32'h0000_0001},
        '{RegDmBaseLo, 32'hffe0_0000},
        '{RegDmBaseHi, 32'h000f_ffff},
        '{RegDmInterleave, 32'h0000_000f},
        '{RegMaintBaseLo, 32'hffff_ffc0},
        '{RegMaintBaseHi, 32'h000f_ffff},
        '{RegMaintLinesLo, 32'hffff_ffff},
        '{RegMaintLinesHi, 32'h0000_3fff},
        '{RegIrqEnable, 32'h0007_fffe}
    };
    progress($sformatf("start: %0d ways, pclk half period %0d ps against 1000 ps", Cfg.NumWays,
                       pclk_half));
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    presetn = 1'b1;

    // PREADY stays low while the sequencer runs
    fork
      apb(1'b0, RegId, '0, '0);
      while (!init_done) begin
        @(posedge pclk);
        check(!pready, "PREADY before the reset sequencer ended");
      end
    join
    check(last_rdata == id_value(RegId), "first read after power-up");

    test_reset_values();
    test_read_write();
    test_unmapped();
    test_refused();
    test_engines();
    test_walk_stats();
    test_window_top();
    test_error_log();
    test_apb_reset();
    test_first_cycle_after_apb_reset();
    test_core_reset();
    model_clear();
    check_log("log empty after the core reset");
    finish();
  end

endmodule
