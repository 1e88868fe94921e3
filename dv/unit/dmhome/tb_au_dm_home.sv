// Device-memory home unit test

module tb_au_dm_home;

  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::*;
  import au_dm_pkg::*;

  localparam au_cfg_t Cfg = AuCfgDefault;
`ifdef AU_TB_TRACKERS
  localparam int unsigned Trackers = `AU_TB_TRACKERS;
`else
  localparam int unsigned Trackers = Cfg.HomeTrackers;
`endif
  localparam longint unsigned BaseLine = 64'h0000_0008_0000_0000 >> 6;

  // Tracker classes of the device-memory home document
  localparam int unsigned ReadReserve = Trackers / 4;
  localparam int unsigned WriteReserve = Trackers / 4;
  localparam int unsigned DrsLimit = Trackers - WriteReserve;
  localparam int unsigned NdrLimit = Trackers - ReadReserve;
  localparam int unsigned MemQueueDepth = 4;

  // Bookkeeping
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  function automatic void progress(string what);
    $display("[cycle %0d] %s", cycle, what);
  endfunction

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  csr_cfg_t     csr = '0;
  logic         m2s_req_valid = 1'b0;
  m2s_req_t     m2s_req = '0;
  logic         m2s_req_credit;
  logic         m2s_rwd_valid = 1'b0;
  m2s_rwd_t     m2s_rwd = '0;
  logic         m2s_rwd_credit;
  logic         s2m_ndr_valid;
  s2m_ndr_t     s2m_ndr;
  logic         s2m_ndr_credit = 1'b0;
  logic         s2m_drs_valid;
  s2m_drs_t     s2m_drs;
  logic         s2m_drs_credit = 1'b0;
  logic         lookup_valid;
  granule_id_t  lookup_granule;
  logic         lookup_caching;
  logic         lookup_hold = 1'b0;
  logic         answer_valid = 1'b0;
  logic         answer_device = 1'b0;
  logic [1:0]   answer_flip = '0;
  logic         flip_valid;
  granule_id_t  flip_granule;
  logic         flip_ready = 1'b0;
  logic         flip_end_valid = 1'b0;
  granule_id_t  flip_end_granule = '0;
  logic         host_op_valid;
  logic         host_op_ready = 1'b0;
  pipe_op_t     host_op;
  logic         result_valid = 1'b0;
  pipe_result_t result = '0;
  logic         host_line_valid = 1'b0;
  host_line_t   host_line = '0;
  line_addr_t   conflict_addr = '0;
  tracker_id_t  conflict_tracker = '0;
  logic         conflict_hit;
  logic         conflict_write_hit;
  logic         release_valid;
  line_addr_t   release_addr;
  logic         block_valid = 1'b0;
  line_addr_t   block_base = '0;
  line_addr_t   block_mask = '0;
  logic         in_granule;
  logic         m2s_cancel;
  logic         pending_in_granule;
  logic         intake_stalled;
  logic         mem_rd_req_valid;
  logic         mem_rd_req_ready = 1'b0;
  mem_req_t     mem_rd_req;
  logic         mem_wr_req_valid;
  logic         mem_wr_req_ready = 1'b0;
  mem_req_t     mem_wr_req;
  logic         mem_rd_rsp_valid = 1'b0;
  logic         mem_rd_rsp_ready;
  mem_rd_rsp_t  mem_rd_rsp = '0;
  logic         mem_wr_rsp_valid = 1'b0;
  logic         mem_wr_rsp_ready;
  mem_wr_rsp_t  mem_wr_rsp = '0;
  logic         err_valid;
  err_event_t   err;

  au_dm_home #(
      .Cfg     (Cfg),
      .Trackers(Trackers)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .init_done_i          (init_done),
      .cfg_i                (csr),
      .m2s_req_valid_i      (m2s_req_valid),
      .m2s_req_i            (m2s_req),
      .m2s_req_credit_o     (m2s_req_credit),
      .m2s_rwd_valid_i      (m2s_rwd_valid),
      .m2s_rwd_i            (m2s_rwd),
      .m2s_rwd_credit_o     (m2s_rwd_credit),
      .s2m_ndr_valid_o      (s2m_ndr_valid),
      .s2m_ndr_o            (s2m_ndr),
      .s2m_ndr_credit_i     (s2m_ndr_credit),
      .s2m_drs_valid_o      (s2m_drs_valid),
      .s2m_drs_o            (s2m_drs),
      .s2m_drs_credit_i     (s2m_drs_credit),
      .home_lookup_valid_o  (lookup_valid),
      .home_lookup_granule_o(lookup_granule),
      .home_lookup_caching_o(lookup_caching),
      .home_lookup_hold_i   (lookup_hold),
      .home_lookup_valid_i  (answer_valid),
      .home_lookup_device_i (answer_device),
      .home_lookup_flip_i   (answer_flip),
      .home_flip_valid_o    (flip_valid),
      .home_flip_granule_o  (flip_granule),
      .home_flip_ready_i    (flip_ready),
      .flip_end_valid_i     (flip_end_valid),
      .flip_end_granule_i   (flip_end_granule),
      .host_op_valid_o      (host_op_valid),
      .host_op_ready_i      (host_op_ready),
      .host_op_o            (host_op),
      .result_valid_i       (result_valid),
      .result_i             (result),
      .host_line_valid_i    (host_line_valid),
      .host_line_i          (host_line),
      .lookup_addr_i        (conflict_addr),
      .lookup_tracker_i     (conflict_tracker),
      .lookup_hit_o         (conflict_hit),
      .lookup_write_hit_o   (conflict_write_hit),
      .release_valid_o      (release_valid),
      .release_addr_o       (release_addr),
      .block_valid_i        (block_valid),
      .block_base_i         (block_base),
      .block_mask_i         (block_mask),
      .in_granule_o         (in_granule),
      .m2s_cancel_o         (m2s_cancel),
      .pending_in_granule_o (pending_in_granule),
      .intake_stalled_o     (intake_stalled),
      .mem_rd_req_valid_o   (mem_rd_req_valid),
      .mem_rd_req_ready_i   (mem_rd_req_ready),
      .mem_rd_req_o         (mem_rd_req),
      .mem_wr_req_valid_o   (mem_wr_req_valid),
      .mem_wr_req_ready_i   (mem_wr_req_ready),
      .mem_wr_req_o         (mem_wr_req),
      .mem_rd_rsp_valid_i   (mem_rd_rsp_valid),
      .mem_rd_rsp_ready_o   (mem_rd_rsp_ready),
      .mem_rd_rsp_i         (mem_rd_rsp),
      .mem_wr_rsp_valid_i   (mem_wr_rsp_valid),
      .mem_wr_rsp_ready_o   (mem_wr_rsp_ready),
      .mem_wr_rsp_i         (mem_wr_rsp),
      .err_valid_o          (err_valid),
      .err_o                (err)
  );

  // Knobs
  int unsigned send_pct = 50;
  int unsigned ready_pct = 80;
  int unsigned latency_max = 30;
  int unsigned flip_time = 40;
  int unsigned retry_pct = 20;
  int unsigned line_retry_pct = 0;
  int unsigned hold_pct = 5;
  bit          flip_stopped = 1'b0;
  bit          hold_s2m = 1'b0;
  bit          hold_ndr = 1'b0;
  bit          hold_drs = 1'b0;
  bit          hold_mem_reads = 1'b0;
  bit          hold_mem_writes = 1'b0;
  bit          stop_mem_reads = 1'b0;
  bit          stop_mem_writes = 1'b0;
  bit          hold_read_answers = 1'b0;
  bit          hold_line_returns = 1'b0;
  bit          same_line_ok = 1'b0;
  int unsigned read_latency_extra = 0;
  int unsigned write_latency_extra = 0;
  bit          stream_reads = 1'b0;
  bit          stream_writes = 1'b0;
  int unsigned stream_pct[2] = '{100, 100};
  int unsigned window_units = 8;
  int          block_pin = -1;

  function automatic line_data_t initial_line(longint unsigned line);
    line_data_t value;
    for (int word = 0; word < WordsPerLine; word++) begin
      value[word*64+:64] = (line * 64'hd6e8_feb8_6659_fd93) ^ (64'(word) << 48);
    end
    return value;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineBits / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // Window rule of the interface specification, written apart from the design
  function automatic bit expect_inside(longint unsigned line);
    longint unsigned offset;
    longint unsigned limit;
    if (line < BaseLine) return 1'b0;
    offset = line - BaseLine;
    limit = longint'(csr.dm_size) << 15;
    if (offset >= limit) return 1'b0;
    return (offset >> (10 + int'(csr.granule))) < Cfg.BiasGranules;
  endfunction

  function automatic int unsigned expect_granule(longint unsigned line);
    return int'((line - BaseLine) >> (10 + int'(csr.granule)));
  endfunction

  // Memory, cache and bias models
  typedef struct {
    line_data_t data;
    bit poison;
  } stored_t;
  stored_t memory[longint unsigned];
  stored_t dirty[longint unsigned];
  longint unsigned held[longint unsigned];
  bit held_write[longint unsigned];
  int unsigned held_tracker[longint unsigned];
  bit device_bias[int unsigned];
  int unsigned flip_state[int unsigned];
  longint unsigned flip_done_at[int unsigned];
  longint unsigned error_line = 0;

  function automatic stored_t memory_read(longint unsigned line);
    if (memory.exists(line)) return memory[line];
    return '{data: initial_line(line), poison: 1'b0};
  endfunction

  function automatic void merge(ref stored_t value, input line_data_t data, input line_mask_t mask,
                                input bit poison);
    for (int b = 0; b < LineBytes; b++) begin
      if (mask[b]) value.data[b*8+:8] = data[b*8+:8];
    end
    value.poison = (mask == '1) ? poison : (value.poison | poison);
  endfunction

  // Outstanding M2S requests, by tag
  typedef struct {
    bit is_write;
    bit is_inv;
    bit caching;
    longint unsigned line;
    bit in_window;
    longint unsigned sent;
    line_data_t data;
    line_mask_t mask;
    bit poison;
    // A host operation was sent for it, or the host-path master took it
    bit via_pipe;
    bit taken;
    longint unsigned taken_at;
  } request_t;
  request_t outstanding[int unsigned];
  bit line_busy[longint unsigned];
  int unsigned next_tag = 0;
  int unsigned req_credits = 0;
  int unsigned rwd_credits = 0;
  int unsigned req_credits_total = 0;
  int unsigned rwd_credits_total = 0;
  int unsigned requests_left = 0;
  int unsigned sent_count = 0;
  int unsigned answered_count = 0;
  int unsigned dropped_count = 0;
  int unsigned outside_count = 0;
  int unsigned error_events = 0;
  int unsigned flips_started = 0;
  int unsigned flips_cancelled = 0;
  int unsigned host_ops = 0;
  int unsigned retries = 0;
  int unsigned dirty_supplied = 0;
  longint unsigned pool[$];
  int unsigned answered_by_tag[int unsigned];
  longint unsigned answered_at[int unsigned];

  // Build a request over the pool
  function automatic request_t make_request(output bit valid);
    request_t request;
    longint unsigned line;
    valid = 1'b0;
    request = '{default: 0};
    for (int attempt = 0; attempt < 8 && !valid; attempt++) begin
      line = pool[$urandom_range(pool.size() - 1)];
      if (!line_busy.exists(line) || !line_busy[line]) valid = 1'b1;
    end
    if (!valid) return request;
    request.line = line;
    request.in_window = expect_inside(line);
    case ($urandom_range(9))
      0, 1, 2: request.is_write = 1'b1;
      3: request.is_inv = 1'b1;
      default: ;
    endcase
    request.caching = ($urandom_range(2) == 0);
    if (request.is_write) begin
      request.data = random_line();
      request.mask = ($urandom_range(1) == 0) ? '1 : line_mask_t'({$urandom, $urandom});
      request.poison = ($urandom_range(15) == 0);
    end
    return request;
  endfunction

  function automatic m2s_snp_type_e snoop_type(request_t request);
    if (request.caching) return ($urandom_range(1) == 0) ? MemSnpData : MemSnpInv;
    return ($urandom_range(1) == 0) ? MemSnpCur : MemSnpNone;
  endfunction

  request_t directed[$];
  bit req_sent = 1'b0;
  bit rwd_sent = 1'b0;

  // M2S messages with an opcode their channel does not carry. The home must
  // drop each one, return its credit and log it, and answer and perform
  // nothing for it, so none is kept among the outstanding requests.
  typedef struct {
    bit rwd;
    int unsigned opcode;
    m2s_snp_type_e snoop;
    longint unsigned line;
    line_mask_t mask;
    longint unsigned sent;
  } malformed_t;
  malformed_t bad_req_queue[$];
  malformed_t bad_rwd_queue[$];
  malformed_t malformed[int unsigned];
  int unsigned malformed_pct = 0;
  int unsigned malformed_sent = 0;
  int unsigned malformed_logged = 0;
  int unsigned malformed_reset = 0;
  int unsigned outside_events = 0;
  int unsigned lookups = 0;

  function automatic malformed_t random_malformed(bit rwd, longint unsigned line);
    malformed_t message;
    message.rwd = rwd;
    message.opcode = rwd ? $urandom_range(3, 2) : 3;
    message.snoop = m2s_snp_type_e'($urandom_range(3));
    message.line = line;
    message.mask = ($urandom_range(1) == 0) ? '1 : line_mask_t'({$urandom, $urandom});
    message.sent = 0;
    return message;
  endfunction

  // Stream lines: reads in granule 28 and writes in granule 30, one after
  // another round the granule
  int unsigned stream_next[2] = '{0, 0};

  function automatic longint unsigned stream_line(bit is_write);
    longint unsigned line;
    line = BaseLine + (64'(is_write ? 30 : 28) << (10 + int'(csr.granule))) +
        64'(stream_next[is_write]);
    stream_next[is_write] = (stream_next[is_write] + 1) % (1 << (10 + int'(csr.granule)));
    return line;
  endfunction

  function automatic int unsigned stream_record(request_t request);
    int unsigned tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % 65536;
    request.sent = cycle;
    outstanding[tag] = request;
    line_busy[request.line] = 1'b1;
    sent_count++;
    return tag;
  endfunction

  bit refresh_device = 1'b0;
  int unsigned device_flips = 0;

  function automatic bit granule_idle(int unsigned granule);
    foreach (outstanding[tag]) begin
      if (outstanding[tag].in_window && expect_granule(outstanding[tag].line) == granule) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Host: send M2S requests while credits last
  always @(posedge clk) begin
    if (rst_n) begin
      if (m2s_req_credit) begin
        req_credits++;
        req_credits_total++;
      end
      if (m2s_rwd_credit) begin
        rwd_credits++;
        rwd_credits_total++;
      end
      check(req_credits <= Cfg.M2sReqCredits && rwd_credits <= Cfg.M2sRwdCredits,
            "M2S credits beyond the buffer depth");
      check(init_done || !(m2s_req_credit || m2s_rwd_credit), "M2S credit before the sequencer ends");
      m2s_req_valid <= 1'b0;
      m2s_rwd_valid <= 1'b0;
      req_sent = 1'b0;
      rwd_sent = 1'b0;

      // Software flips an idle granule back to device bias now and then
      if (refresh_device && (cycle % 40 == 0)) begin
        int unsigned granule;
        granule = 8;
        for (int candidate = 0; candidate < 8; candidate++) begin
          if (granule == 8 && !is_device(candidate) && flip_of(candidate) == 0 &&
              granule_idle(candidate)) begin
            granule = candidate;
          end
        end
        if (granule < 8) begin
          device_bias[granule] = 1'b1;
          foreach (pool[index]) begin
            if (expect_granule(pool[index]) == granule && $urandom_range(1) == 0) begin
              dirty[pool[index]] = '{data: random_line(), poison: ($urandom_range(7) == 0)};
            end
          end
          device_flips++;
        end
      end
      if ((directed.size() > 0 || (requests_left > 0 && $urandom_range(99) < send_pct))) begin
        request_t request;
        bit valid;
        if (directed.size() > 0) begin
          request = directed[0];
          valid = same_line_ok || !(line_busy.exists(request.line) && line_busy[request.line]);
        end else begin
          request = make_request(valid);
        end
        if (valid && (request.is_write ? rwd_credits > 0 : req_credits > 0)) begin
          int unsigned tag;
          tag = next_tag;
          next_tag = (next_tag + 1) % 65536;
          if (directed.size() > 0) void'(directed.pop_front());
          else requests_left--;
          request.sent = cycle;
          outstanding[tag] = request;
          line_busy[request.line] = 1'b1;
          sent_count++;
          if (!request.in_window) outside_count++;
          if (request.is_write) begin
            rwd_credits--;
            rwd_sent = 1'b1;
            m2s_rwd_valid <= 1'b1;
            m2s_rwd <= '{opcode: (request.mask == '1) ? MemWr : MemWrPtl,
                         snp_type: snoop_type(request), tag: mem_tag_t'(tag),
                         addr: line_addr_t'(request.line), poison: request.poison,
                         mask: request.mask, data: request.data};
          end else begin
            req_credits--;
            req_sent = 1'b1;
            m2s_req_valid <= 1'b1;
            m2s_req <= '{opcode: request.is_inv ? MemInv : MemRd, snp_type: snoop_type(request),
                         tag: mem_tag_t'(tag), addr: line_addr_t'(request.line)};
          end
        end
      end

      // Streams of MemRd and MemWr, each on a channel left free in this cycle
      if (stream_reads && !req_sent && req_credits > 0 && $urandom_range(99) < stream_pct[0]) begin
        request_t request;
        int unsigned tag;
        request = simple(stream_line(1'b0), 1'b0, 1'b0);
        if (!line_busy.exists(request.line) || !line_busy[request.line]) begin
          tag = stream_record(request);
          req_credits--;
          req_sent = 1'b1;
          m2s_req_valid <= 1'b1;
          m2s_req <= '{opcode: MemRd, snp_type: MemSnpNone, tag: mem_tag_t'(tag),
                       addr: line_addr_t'(request.line)};
        end
      end
      if (stream_writes && !rwd_sent && rwd_credits > 0 && $urandom_range(99) < stream_pct[1]) begin
        request_t request;
        int unsigned tag;
        request = simple(stream_line(1'b1), 1'b1, 1'b0);
        if (!line_busy.exists(request.line) || !line_busy[request.line]) begin
          tag = stream_record(request);
          rwd_credits--;
          rwd_sent = 1'b1;
          m2s_rwd_valid <= 1'b1;
          m2s_rwd <= '{opcode: MemWr, snp_type: MemSnpNone, tag: mem_tag_t'(tag),
                       addr: line_addr_t'(request.line), poison: 1'b0, mask: request.mask,
                       data: request.data};
        end
      end

      // Malformed messages, queued or random, each on a channel left free
      for (int channel = 0; channel < 2; channel++) begin
        bit channel_free;
        bit have;
        malformed_t message;
        channel_free = (channel == 0) ? (!req_sent && req_credits > 0) :
            (!rwd_sent && rwd_credits > 0);
        have = 1'b0;
        if (channel_free && channel == 0 && bad_req_queue.size() > 0) begin
          message = bad_req_queue.pop_front();
          have = 1'b1;
        end else if (channel_free && channel == 1 && bad_rwd_queue.size() > 0) begin
          message = bad_rwd_queue.pop_front();
          have = 1'b1;
        end else if (channel_free && requests_left > 0 && $urandom_range(99) < malformed_pct) begin
          longint unsigned line;
          line = pool[$urandom_range(pool.size() - 1)];
          if (!line_busy.exists(line) || !line_busy[line]) begin
            message = random_malformed(channel == 1, line);
            have = 1'b1;
          end
        end
        if (have) begin
          int unsigned tag;
          tag = next_tag;
          next_tag = (next_tag + 1) % 65536;
          message.sent = cycle;
          malformed[tag] = message;
          line_busy[message.line] = 1'b1;
          malformed_sent++;
          if (channel == 0) begin
            req_credits--;
            m2s_req_valid <= 1'b1;
            m2s_req <= '{opcode: m2s_req_opcode_e'(message.opcode), snp_type: message.snoop,
                         tag: mem_tag_t'(tag), addr: line_addr_t'(message.line)};
          end else begin
            rwd_credits--;
            m2s_rwd_valid <= 1'b1;
            m2s_rwd <= '{opcode: m2s_rwd_opcode_e'(message.opcode), snp_type: message.snoop,
                         tag: mem_tag_t'(tag), addr: line_addr_t'(message.line), poison: 1'b0,
                         mask: message.mask, data: random_line()};
          end
        end
      end
    end
  end

  // The intake may report a stall only once the host has had a message in
  // one of the home's M2S buffers for 256 cycles
  localparam longint unsigned StallCycles = 256;
  longint unsigned req_held_from = 0;
  longint unsigned rwd_held_from = 0;
  int unsigned stalled_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_held_from = cycle;
      rwd_held_from = cycle;
    end else begin
      if (req_credits == Cfg.M2sReqCredits) req_held_from = cycle;
      if (rwd_credits == Cfg.M2sRwdCredits) rwd_held_from = cycle;
      if (intake_stalled) begin
        stalled_cycles++;
        check(cycle - req_held_from >= StallCycles || cycle - rwd_held_from >= StallCycles,
              $sformatf("intake stalled with M2S messages held for %0d and %0d cycles",
                        cycle - req_held_from, cycle - rwd_held_from));
      end
    end
  end

  // Host: check S2M responses and return their credits
  // The controller's initial S2M credits, returned after reset
  localparam int unsigned S2mCredits = 8;
  int unsigned ndr_credit_owed = S2mCredits;
  int unsigned drs_credit_owed = S2mCredits;

  function automatic void finish_request(int unsigned tag);
    line_busy[outstanding[tag].line] = 1'b0;
    outstanding.delete(tag);
    answered_count++;
    answered_at[tag] = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (s2m_drs_valid) begin
        int unsigned tag;
        tag = int'(s2m_drs.tag);
        drs_credit_owed++;
        check(outstanding.exists(tag) && !outstanding[tag].is_write && !outstanding[tag].is_inv,
              $sformatf("DRS for tag %0d that has no read outstanding", tag));
        if (outstanding.exists(tag)) begin
          request_t request;
          request = outstanding[tag];
          if (!request.in_window || (request.line == error_line && !dirty.exists(request.line))) begin
            check(s2m_drs.poison, $sformatf("DRS of line %h must be poisoned", request.line));
            if (!request.in_window) check(s2m_drs.data == '0, "DRS outside the window carries zeros");
          end else begin
            stored_t expected;
            if (dirty.exists(request.line)) begin
              expected = dirty[request.line];
              dirty_supplied++;
            end else begin
              expected = memory_read(request.line);
            end
            check(s2m_drs.data == expected.data && s2m_drs.poison == expected.poison,
                  $sformatf("DRS data of line %h (tag %0d)", request.line, tag));
          end
          finish_request(tag);
        end
      end
      if (s2m_ndr_valid) begin
        int unsigned tag;
        tag = int'(s2m_ndr.tag);
        ndr_credit_owed++;
        check(s2m_ndr.opcode == Cmp, "NDR opcode is Cmp");
        check(outstanding.exists(tag) && (outstanding[tag].is_write || outstanding[tag].is_inv),
              $sformatf("NDR for tag %0d that has no write or MemInv outstanding", tag));
        if (outstanding.exists(tag)) finish_request(tag);
      end
      s2m_drs_credit <= 1'b0;
      s2m_ndr_credit <= 1'b0;
      if (!hold_s2m && !hold_drs && drs_credit_owed > 0) begin
        s2m_drs_credit <= 1'b1;
        drs_credit_owed--;
      end
      if (!hold_s2m && !hold_ndr && ndr_credit_owed > 0) begin
        s2m_ndr_credit <= 1'b1;
        ndr_credit_owed--;
      end
    end
  end

  // Bias table: lookups answered two cycles later, flips with their own time.
  // A caching lookup that finds a flip to device bias of a host-bias granule
  // cancels it, as the table does, in the cycle the answer is made. The table
  // holds the home's lookups now and then for its own bias read.
  logic [1:0] lookup_pipe_valid;
  granule_id_t lookup_pipe_granule[2];
  logic lookup_pipe_caching;
  bit hold_last = 1'b0;
  bit flip_cancel_seen[int unsigned];

  function automatic bit is_device(int unsigned granule);
    return device_bias.exists(granule) && device_bias[granule];
  endfunction

  function automatic int unsigned flip_of(int unsigned granule);
    return flip_state.exists(granule) ? flip_state[granule] : 0;
  endfunction

  // Flip a granule to host bias in the model: write back and drop its dirty lines
  function automatic void flush_granule(int unsigned granule);
    longint unsigned lines[$];
    foreach (dirty[line]) begin
      if (expect_granule(line) == granule) lines.push_back(line);
    end
    foreach (lines[index]) begin
      memory[lines[index]] = dirty[lines[index]];
      dirty.delete(lines[index]);
    end
  endfunction

  function automatic bit granule_held(int unsigned granule);
    foreach (held[line]) begin
      if (expect_granule(line) == granule) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_pipe_valid <= '0;
    end else begin
      lookup_pipe_valid <= {lookup_pipe_valid[0], lookup_valid};
      lookup_pipe_granule[0] <= lookup_granule;
      lookup_pipe_granule[1] <= lookup_pipe_granule[0];
      lookup_pipe_caching <= lookup_valid && lookup_caching;
      check(!(hold_last && lookup_valid), "lookup in the cycle after the table's hold");
      hold_last = lookup_hold;
      lookup_hold <= ($urandom_range(99) < hold_pct);
      if (lookup_pipe_valid[0] && lookup_pipe_caching &&
          flip_of(int'(lookup_pipe_granule[0])) == 2 && !is_device(int'(lookup_pipe_granule[0])) &&
          !flip_cancel_seen.exists(int'(lookup_pipe_granule[0]))) begin
        flip_cancel_seen[int'(lookup_pipe_granule[0])] = 1'b1;
        flip_done_at[int'(lookup_pipe_granule[0])] = cycle + 1 + $urandom_range(flip_time);
        flips_cancelled++;
      end
      answer_valid <= lookup_pipe_valid[0];
      answer_device <= is_device(int'(lookup_pipe_granule[0]));
      answer_flip <= 2'(flip_of(int'(lookup_pipe_granule[0])));
      if (lookup_valid) begin
        check(int'(lookup_granule) < Cfg.BiasGranules, "lookup granule inside the bias table");
        lookups++;
      end

      // Take a flip request
      if (flip_valid && flip_ready) begin
        int unsigned granule;
        granule = int'(flip_granule);
        // A caching read cancels a flip to device bias with its lookup and
        // sends no flip request for it
        check(flip_of(granule) != 2, $sformatf(
              "flip request for granule %0d, whose flip to device bias runs", granule));
        if (flip_of(granule) == 0) begin
          flip_state[granule] = 1;
          flip_done_at[granule] = cycle + 1 + $urandom_range(flip_time, flip_time / 2);
          flips_started++;
        end
      end
      flip_ready <= !flip_stopped && ($urandom_range(99) < ready_pct);

      // Count flip ends that meet a lookup of their granule in flight
      if (flip_end_valid && ((lookup_valid && lookup_granule == flip_end_granule) ||
                             (lookup_pipe_valid[0] && lookup_pipe_granule[0] == flip_end_granule) ||
                             (lookup_pipe_valid[1] && lookup_pipe_granule[1] == flip_end_granule)))
      begin
        stale_lookups++;
      end

      // End one flip a cycle
      flip_end_valid <= 1'b0;
      begin
        bit ended;
        ended = 1'b0;
        foreach (flip_done_at[granule]) begin
          if (!ended && flip_done_at[granule] <= cycle && !granule_held(granule) &&
              !granule_in_pipe(granule)) begin
            if (flip_of(granule) == 1) begin
              flush_granule(granule);
              device_bias[granule] = 1'b0;
            end
            // A cancelled flip to device bias leaves host bias
            flip_state[granule] = 0;
            flip_done_at.delete(granule);
            flip_cancel_seen.delete(granule);
            flip_end_valid <= 1'b1;
            flip_end_granule <= granule_id_t'(granule);
            ended = 1'b1;
          end
        end
      end
    end
  end

  // Tag pipeline: S3 outcome, then the line. An operation records at its
  // accept whether a host write of another tracker held its line, or any line.
  typedef struct {
    int unsigned tracker;
    longint unsigned line;
    bit is_write;
    longint unsigned due;
    bit line_write_held;
    bit any_write_held;
    int unsigned releases_before;
  } pipe_event_t;
  pipe_event_t results[$];
  pipe_event_t lines[$];

  // Releases of lines held by host writes, and the trackers sent back with
  // WaitLine, with the release count one cycle before their operation was
  // first offered. The home notes releases from the cycle it loads the
  // operation, which can be before the accept.
  int unsigned write_releases = 0;
  int unsigned releases_prev = 0;
  int unsigned releases_at_offer = 0;
  bit offering = 1'b0;
  int unsigned parked[int unsigned];
  int unsigned pipe_granule[int unsigned];
  int unsigned line_retries = 0;
  int unsigned line_conflicts = 0;
  int unsigned parked_wakes = 0;

  function automatic bit write_held_line(longint unsigned line, int unsigned tracker);
    return held.exists(line) && held_write[line] && (held_tracker[line] != tracker) &&
        (held[line] + 2 <= cycle);
  endfunction

  function automatic bit any_write_held();
    foreach (held[line]) begin
      if (held_write[line] && (held[line] + 2 <= cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A flip's walk takes far longer than a host operation's retry or its wake
  // behind a held line, so the model ends no flip of a granule while a host
  // operation of it is in the pipeline or waits to be sent again
  function automatic bit granule_in_pipe(int unsigned granule);
    foreach (pipe_granule[tracker]) begin
      if (pipe_granule[tracker] == granule) return 1'b1;
    end
    return 1'b0;
  endfunction
  int unsigned holds_open = 0;
  int unsigned granule_hits = 0;
  int unsigned port_cancels = 0;
  int unsigned stale_lookups = 0;

  // Find the outstanding request of a line, of any kind, a write (1) or a
  // read or MemInv (0). A read can be sent to the line of a write whose Cmp
  // is still owed.
  function automatic int find_tag(longint unsigned line, int kind = -1);
    foreach (outstanding[tag]) begin
      if (outstanding[tag].line == line && (kind < 0 || int'(outstanding[tag].is_write) == kind)) begin
        return int'(tag);
      end
    end
    return -1;
  endfunction

  // Expected memory write of each line, taken when the pipeline hands the line over
  stored_t expect_write[longint unsigned];
  line_mask_t expect_write_mask[longint unsigned];

  always @(posedge clk) begin
    if (rst_n) begin
      // The conflict answers reflect lines whose outcome arrived two edges
      // ago. The write answer counts host writes of trackers other than the
      // one that asks.
      if (init_done) begin
        bit expected;
        expected = held.exists(longint'(conflict_addr)) &&
            (held[longint'(conflict_addr)] + 2 <= cycle);
        check(conflict_hit == expected, $sformatf("conflict lookup of line %h answered %0d",
                                                  conflict_addr, conflict_hit));
        expected = write_held_line(longint'(conflict_addr), int'(conflict_tracker));
        check(conflict_write_hit == expected, $sformatf(
              "write conflict lookup of line %h for tracker %0d answered %0d", conflict_addr,
              conflict_tracker, conflict_write_hit));
      end

      // The blocked-granule answer, with the same two-edge delay
      if (init_done) begin
        bit expected;
        expected = 1'b0;
        foreach (held[line]) begin
          if (block_valid && ((line_addr_t'(line) & block_mask) == block_base) &&
              (held[line] + 2 <= cycle)) begin
            expected = 1'b1;
          end
        end
        check(in_granule == expected, $sformatf("lines held in the blocked granule %h answered %0d",
                                                block_base, in_granule));
        if (in_granule) granule_hits++;
        // A caching read of the flip's line range at the port
        expected = m2s_req_valid && (m2s_req.opcode inside {MemRd, MemInv}) &&
            (m2s_req.snp_type == MemSnpData || m2s_req.snp_type == MemSnpInv) &&
            ((m2s_req.addr & block_mask) == block_base);
        check(m2s_cancel == expected, $sformatf("port cancel for line %h answered %0d", m2s_req.addr,
                                                m2s_cancel));
        if (m2s_cancel) port_cancels++;
      end
      begin
        int unsigned granule;
        granule = (block_pin >= 0) ? block_pin : $urandom_range(7);
        block_valid <= (block_pin >= 0) || ($urandom_range(1) == 0);
        block_mask <= line_addr_t'('1) << (10 + int'(csr.granule));
        block_base <= line_addr_t'(BaseLine + (longint'(granule) << (10 + int'(csr.granule))));
      end

      if (host_op_valid && !offering) begin
        offering = 1'b1;
        releases_at_offer = releases_prev;
      end
      if (host_op_valid && host_op_ready) begin
        int tag;
        tag = find_tag(longint'(host_op.addr));
        check(tag >= 0, $sformatf("host operation for line %h with no request", host_op.addr));
        if (tag >= 0) outstanding[tag].via_pipe = 1'b1;
        host_ops++;
        check(host_op.source == SrcHost && (host_op.kind == OpHostRead || host_op.kind == OpHostWrite),
              "host operation source and kind");
        check(is_device(expect_granule(longint'(host_op.addr))),
              $sformatf("host operation for line %h of a host-bias granule", host_op.addr));
        // A tracker sent back behind a held line waits for a host write's release
        if (parked.exists(int'(host_op.tracker))) begin
          check(write_releases > parked[int'(host_op.tracker)], $sformatf(
                "tracker %0d sent its operation again with no host write released",
                host_op.tracker));
          parked.delete(int'(host_op.tracker));
          parked_wakes++;
        end
        pipe_granule[int'(host_op.tracker)] = expect_granule(longint'(host_op.addr));
        results.push_back('{
            tracker: int'(host_op.tracker),
            line: longint'(host_op.addr),
            is_write: host_op.kind == OpHostWrite,
            due: cycle + 3 + $urandom_range(4),
            line_write_held: write_held_line(longint'(host_op.addr), int'(host_op.tracker)),
            any_write_held: any_write_held(),
            releases_before: releases_at_offer
        });
        offering = 1'b0;
      end
      host_op_ready <= ($urandom_range(99) < ready_pct);

      result_valid <= 1'b0;
      if (results.size() > 0 && results[0].due <= cycle) begin
        pipe_event_t event_entry;
        event_entry = results.pop_front();
        result_valid <= 1'b1;
        result.op.source <= SrcHost;
        result.op.tracker <= tracker_id_t'(event_entry.tracker);
        result.op.addr <= line_addr_t'(event_entry.line);
        // A line held by another tracker's host write always retries, and
        // other operations are sent back the same way now and then while a
        // host write holds a line, whose release will wake them
        if (event_entry.line_write_held ||
            (event_entry.any_write_held && $urandom_range(99) < line_retry_pct)) begin
          result.outcome <= OutcomeRetry;
          result.reason <= WaitLine;
          parked[event_entry.tracker] = event_entry.releases_before;
          line_retries++;
          if (event_entry.line_write_held) line_conflicts++;
          retries++;
        end else if ($urandom_range(99) < retry_pct) begin
          result.outcome <= OutcomeRetry;
          result.reason <= WaitMshr;
          retries++;
        end else begin
          result.outcome <= OutcomeDone;
          result.reason <= WaitNone;
          pipe_granule.delete(event_entry.tracker);
          event_entry.due = cycle + 1 + $urandom_range(6);
          lines.push_back(event_entry);
          held[event_entry.line] = cycle;
          held_write[event_entry.line] = event_entry.is_write;
          held_tracker[event_entry.line] = event_entry.tracker;
          holds_open++;
        end
      end

      host_line_valid <= 1'b0;
      if (!hold_line_returns && lines.size() > 0 && lines[0].due <= cycle) begin
        pipe_event_t event_entry;
        host_line_t value;
        event_entry = lines.pop_front();
        value = '0;
        value.tracker = tracker_id_t'(event_entry.tracker);
        if (dirty.exists(event_entry.line)) begin
          value.dirty = 1'b1;
          value.poison = dirty[event_entry.line].poison;
          value.data = dirty[event_entry.line].data;
        end else begin
          value.data = random_line();
        end
        // A write drops the cached copy and merges the host bytes over it
        if (event_entry.is_write) begin
          int tag;
          stored_t merged;
          tag = find_tag(event_entry.line, 1);
          check(tag >= 0, $sformatf("host write operation for line %h without a write",
                                    event_entry.line));
          if (tag >= 0 && value.dirty) begin
            merged = dirty[event_entry.line];
            merge(merged, outstanding[tag].data, outstanding[tag].mask, outstanding[tag].poison);
            expect_write[event_entry.line] = merged;
            expect_write_mask[event_entry.line] = '1;
            dirty.delete(event_entry.line);
          end else if (tag >= 0) begin
            expect_write[event_entry.line] = '{data: outstanding[tag].data,
                                               poison: outstanding[tag].poison};
            expect_write_mask[event_entry.line] = outstanding[tag].mask;
          end
        end
        host_line_valid <= 1'b1;
        host_line <= value;
      end

      // Lines held by host accesses
      releases_prev = write_releases;
      if (release_valid) begin
        check(held.exists(longint'(release_addr)), $sformatf("release of line %h not held",
                                                              release_addr));
        if (held_write.exists(longint'(release_addr)) && held_write[longint'(release_addr)]) begin
          write_releases++;
        end
        held.delete(longint'(release_addr));
        held_write.delete(longint'(release_addr));
        held_tracker.delete(longint'(release_addr));
        holds_open--;
      end
      if (held.size() > 0 && $urandom_range(1) == 0) begin
        longint unsigned keys[$];
        longint unsigned key;
        keys.delete();
        foreach (held[line]) keys.push_back(line);
        key = keys[$urandom_range(keys.size() - 1)];
        conflict_addr <= line_addr_t'(key);
        conflict_tracker <= ($urandom_range(1) == 0) ? tracker_id_t'(held_tracker[key]) :
            tracker_id_t'($urandom_range(Trackers - 1));
      end else begin
        conflict_addr <= line_addr_t'(pool[$urandom_range(pool.size() - 1)]);
        conflict_tracker <= tracker_id_t'($urandom_range(Trackers - 1));
      end
    end
  end

  // Memory behind the host-path master
  typedef struct {
    mem_req_t request;
    longint unsigned due;
  } mem_pending_t;
  mem_pending_t mem_reads[$];
  mem_pending_t mem_writes[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_wr_req_valid && mem_wr_req_ready) begin
        longint unsigned line;
        stored_t expected;
        line_mask_t expected_mask;
        int tag;
        line = longint'(mem_wr_req.addr);
        check(expect_inside(line) && !is_device(expect_granule(line)) ||
              held.exists(line), $sformatf("memory access to line %h", line));
        check(mem_wr_req.write, $sformatf("read of line %h on the write path", line));
        tag = find_tag(line, 1);
        if (expect_write.exists(line)) begin
          expected = expect_write[line];
          expected_mask = expect_write_mask[line];
          expect_write.delete(line);
        end else if (tag >= 0) begin
          expected = '{data: outstanding[tag].data, poison: outstanding[tag].poison};
          expected_mask = outstanding[tag].mask;
        end
        check(tag >= 0 && outstanding[tag].is_write, $sformatf("memory write of line %h", line));
        if (tag >= 0) begin
          outstanding[tag].taken = 1'b1;
          outstanding[tag].taken_at = cycle;
        end
        check(mem_wr_req.mask == expected_mask && mem_wr_req.poison == expected.poison,
              $sformatf("memory write mask and poison of line %h", line));
        for (int b = 0; b < LineBytes; b++) begin
          if (expected_mask[b]) begin
            check(mem_wr_req.data[b*8+:8] == expected.data[b*8+:8],
                  $sformatf("memory write byte %0d of line %h", b, line));
          end
        end
        mem_writes.push_back('{request: mem_wr_req,
                               due: cycle + 1 + write_latency_extra + $urandom_range(latency_max)});
      end
      if (mem_rd_req_valid && mem_rd_req_ready) begin
        longint unsigned line;
        line = longint'(mem_rd_req.addr);
        check(expect_inside(line) && !is_device(expect_granule(line)) ||
              held.exists(line), $sformatf("memory access to line %h", line));
        check(!mem_rd_req.write, $sformatf("write of line %h on the read path", line));
        check(!dirty.exists(line), $sformatf("memory read of line %h with a dirty copy", line));
        begin
          int tag;
          tag = find_tag(line, 0);
          check(tag >= 0 && !outstanding[tag].is_write && !outstanding[tag].is_inv,
                $sformatf("memory read of line %h with no read outstanding", line));
          if (tag >= 0) begin
            outstanding[tag].taken = 1'b1;
            outstanding[tag].taken_at = cycle;
          end
        end
        mem_reads.push_back('{request: mem_rd_req,
                              due: cycle + 1 + read_latency_extra + $urandom_range(latency_max)});
      end
      mem_rd_req_ready <= !hold_mem_reads && !stop_mem_reads && ($urandom_range(99) < ready_pct);
      mem_wr_req_ready <= !hold_mem_writes && !stop_mem_writes && ($urandom_range(99) < ready_pct);

      if (mem_rd_rsp_valid && mem_rd_rsp_ready) mem_rd_rsp_valid <= 1'b0;
      if ((!mem_rd_rsp_valid || mem_rd_rsp_ready) && !stop_mem_reads && !hold_read_answers &&
          mem_reads.size() > 0 && mem_reads[0].due <= cycle) begin
        mem_pending_t pending;
        stored_t value;
        pending = mem_reads.pop_front();
        value = memory_read(longint'(pending.request.addr));
        mem_rd_rsp_valid <= 1'b1;
        mem_rd_rsp.tag <= pending.request.tag;
        mem_rd_rsp.error <= (longint'(pending.request.addr) == error_line);
        mem_rd_rsp.poison <= value.poison;
        mem_rd_rsp.data <= value.data;
      end

      if (mem_wr_rsp_valid && mem_wr_rsp_ready) mem_wr_rsp_valid <= 1'b0;
      if ((!mem_wr_rsp_valid || mem_wr_rsp_ready) && !stop_mem_writes && mem_writes.size() > 0 &&
          mem_writes[0].due <= cycle) begin
        mem_pending_t pending;
        stored_t value;
        pending = mem_writes.pop_front();
        value = memory_read(longint'(pending.request.addr));
        merge(value, pending.request.data, pending.request.mask, pending.request.poison);
        memory[longint'(pending.request.addr)] = value;
        mem_wr_rsp_valid <= 1'b1;
        mem_wr_rsp.tag <= pending.request.tag;
        mem_wr_rsp.error <= 1'b0;
      end
    end
  end

  // The home takes every write answer at once, and a read answer in every
  // cycle in which no dirty line return writes its line RAM, whatever the
  // S2M channels do
  int unsigned answer_meets = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_wr_rsp_valid) begin
        check(mem_wr_rsp_ready, $sformatf("memory write answer of tracker %0d not taken",
                                          mem_wr_rsp.tag));
      end
      if (mem_rd_rsp_valid && !mem_rd_rsp_ready) begin
        check(host_line_valid && host_line.dirty, $sformatf(
              "memory read answer of tracker %0d not taken with the line RAM free", mem_rd_rsp.tag));
      end
      if (mem_rd_rsp_valid && host_line_valid && host_line.dirty) answer_meets++;
    end
  end

  // Host-bias accesses of the blocked granule that the memory has not taken.
  // A request is host bias when it is inside the window, is no MemInv and has
  // sent no host operation. The answer is registered, so it is checked against
  // the requests and the block range of the cycle before: a request at the
  // head of a memory queue that was decided as host bias must show, and the
  // answer may be high only while some request could be such an access.
  bit pending_expect_q = 1'b0;
  bit pending_allowed_q = 1'b0;
  int unsigned pending_heads = 0;
  int unsigned pending_high = 0;

  function automatic bit in_block_range(longint unsigned line);
    return block_valid && ((line_addr_t'(line) & block_mask) == block_base);
  endfunction

  function automatic bit host_bias_head(logic valid, mem_req_t request);
    int tag;
    if (!valid) return 1'b0;
    tag = find_tag(longint'(request.addr));
    return tag >= 0 && !outstanding[tag].via_pipe && in_block_range(longint'(request.addr));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_expect_q = 1'b0;
      pending_allowed_q = 1'b0;
    end else begin
      bit expect_now;
      bit allowed_now;
      if (init_done) begin
        if (pending_expect_q) begin
          check(pending_in_granule, "host-bias request at a memory queue head not reported pending");
          pending_heads++;
        end
        if (pending_in_granule) begin
          check(pending_allowed_q, "host-bias accesses reported pending with none in the granule");
          pending_high++;
        end
      end
      expect_now = host_bias_head(mem_rd_req_valid, mem_rd_req) ||
          host_bias_head(mem_wr_req_valid, mem_wr_req);
      allowed_now = 1'b0;
      foreach (outstanding[tag]) begin
        if (outstanding[tag].in_window && !outstanding[tag].is_inv && !outstanding[tag].via_pipe &&
            (!outstanding[tag].taken || outstanding[tag].taken_at >= cycle) &&
            in_block_range(outstanding[tag].line)) begin
          allowed_now = 1'b1;
        end
      end
      pending_expect_q = expect_now;
      pending_allowed_q = allowed_now;
    end
  end

  // Trackers held by each class, seen at the ports. A message moved into a
  // tracker returns its M2S credit two cycles later, and while S2M credits
  // flow the memory answer of a host-bias access frees its tracker, so the
  // counts never run ahead.
  longint unsigned read_moves = 0;
  longint unsigned write_moves = 0;
  longint unsigned read_frees = 0;
  longint unsigned write_frees = 0;
  longint unsigned read_takes = 0;
  longint unsigned write_takes = 0;
  longint unsigned moves_base[2];
  longint unsigned frees_base[2];
  longint unsigned takes_base[2];
  bit class_watch = 1'b0;
  longint unsigned class_held[2];
  longint unsigned class_peak[2];
  longint unsigned class_low[2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (m2s_req_credit) read_moves++;
      if (m2s_rwd_credit) write_moves++;
      if (mem_rd_rsp_valid && mem_rd_rsp_ready) read_frees++;
      if (mem_wr_rsp_valid && mem_wr_rsp_ready) write_frees++;
      if (mem_rd_req_valid && mem_rd_req_ready) read_takes++;
      if (mem_wr_req_valid && mem_wr_req_ready) write_takes++;
      class_held[0] = (read_moves - moves_base[0]) - (read_frees - frees_base[0]);
      class_held[1] = (write_moves - moves_base[1]) - (write_frees - frees_base[1]);
      if (class_watch) begin
        for (int kind = 0; kind < 2; kind++) begin
          if (class_held[kind] > class_peak[kind]) class_peak[kind] = class_held[kind];
          if (class_held[kind] < class_low[kind]) class_low[kind] = class_held[kind];
        end
      end
    end
  end

  // Start the port counts of both classes with every tracker free and every
  // M2S credit at the host
  function automatic void class_start();
    moves_base[0] = read_moves;
    moves_base[1] = write_moves;
    frees_base[0] = read_frees;
    frees_base[1] = write_frees;
    takes_base[0] = read_takes;
    takes_base[1] = write_takes;
  endfunction

  // Requests of one class in trackers that the memory has not taken
  function automatic longint unsigned class_in_home(int kind);
    longint unsigned taken;
    longint unsigned freed;
    taken = (kind == 0) ? read_takes - takes_base[0] : write_takes - takes_base[1];
    freed = (kind == 0) ? read_frees - frees_base[0] : write_frees - frees_base[1];
    return class_held[kind] - (taken - freed);
  endfunction

  function automatic void class_watch_start();
    for (int kind = 0; kind < 2; kind++) begin
      class_peak[kind] = class_held[kind];
      class_low[kind]  = class_held[kind];
    end
    class_watch = 1'b1;
  endfunction

  // Error events: a dropped message with its tag and line, or an access outside the window
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      int unsigned tag;
      tag = int'(err.info);
      error_events++;
      check(err.cls == ErrProtocol, $sformatf("error event class %0d", err.cls));
      if (malformed.exists(tag) && longint'(err.addr) == malformed[tag].line) begin
        line_busy[malformed[tag].line] = 1'b0;
        malformed.delete(tag);
        malformed_logged++;
      end else begin
        check(!expect_inside(longint'(err.addr)), $sformatf(
              "error event for line %h, tag %0d", err.addr, tag));
        outside_events++;
      end
    end
  end

  // Wait until every request has been answered
  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while ((requests_left != 0 || directed.size() != 0 || outstanding.num() != 0 ||
            bad_req_queue.size() != 0 || bad_rwd_queue.size() != 0 || malformed.num() != 0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("drain: %0d requests unanswered, %0d malformed not logged",
                                    outstanding.num(), malformed.num()));
    foreach (outstanding[tag]) begin
      if (outstanding.num() < 6) begin
        progress($sformatf("  unanswered tag %0d line %h write %0d inside %0d", tag,
                           outstanding[tag].line, outstanding[tag].is_write,
                           outstanding[tag].in_window));
      end
    end
  endtask

  task automatic run_phase(string name, int unsigned count);
    progress($sformatf("%s: %0d requests", name, count));
    requests_left = count;
    drain(100000);
  endtask

  function automatic void build_pool(int unsigned granules);
    pool.delete();
    for (int granule = 0; granule < granules; granule++) begin
      for (int line = 0; line < 3; line++) begin
        pool.push_back(BaseLine + (longint'(granule) << (10 + int'(csr.granule))) + 64'(line * 5));
      end
    end
  endfunction

  function automatic request_t simple(longint unsigned line, bit is_write, bit caching);
    request_t request;
    request = '{default: 0};
    request.line = line;
    request.in_window = expect_inside(line);
    request.is_write = is_write;
    request.caching = caching;
    request.data = random_line();
    request.mask = '1;
    return request;
  endfunction

  // Make some device-bias granules with dirty lines
  task automatic make_device_bias(int unsigned first, int unsigned count);
    for (int granule = first; granule < first + count; granule++) begin
      device_bias[granule] = 1'b1;
      foreach (pool[index]) begin
        if (expect_granule(pool[index]) == granule && $urandom_range(1) == 0) begin
          dirty[pool[index]] = '{data: random_line(), poison: ($urandom_range(7) == 0)};
        end
      end
    end
  endtask

  // One S2M channel withheld, or the memory stopped for one kind of request,
  // while the host sends more requests that need it than the home has
  // trackers, then requests of the other kind
  task automatic starve_one_phase(bit ndr, bit at_memory = 1'b0);
    longint unsigned first_line = BaseLine + (64'(20 + 2 * int'(ndr)) << 11);
    int unsigned blocked = Trackers + Cfg.M2sReqCredits + Cfg.M2sRwdCredits + 16;
    int unsigned others = 3 * Trackers;
    int unsigned sent_before = sent_count;
    int unsigned last_sent = sent_count;
    int unsigned answered_before;
    int unsigned still = 0;
    int unsigned waited = 0;
    int unsigned stalled_before = stalled_cycles;
    string channel = at_memory ? (ndr ? "memory write path" : "memory read path") :
        (ndr ? "NDR" : "DRS");
    string blocked_kind = ndr ? "writes" : "reads";
    string other_kind = ndr ? "reads" : "writes";
    progress($sformatf("%s withheld: %0d host %s, then %0d %s", channel, blocked, blocked_kind,
                       others, other_kind));
    hold_ndr = !at_memory && ndr;
    hold_drs = !at_memory && !ndr;
    hold_mem_writes = at_memory && ndr;
    hold_mem_reads = at_memory && !ndr;
    for (int k = 0; k < blocked; k++) directed.push_back(simple(first_line + 64'(k), ndr, 1'b0));

    // Send until the home takes no more, and keep back the rest
    while (still < 300 && directed.size() > 0) begin
      @(posedge clk);
      still = (sent_count == last_sent) ? still + 1 : 0;
      last_sent = sent_count;
    end
    check(directed.size() > 0, "the home took every request that waits for the withheld channel");
    progress($sformatf("  the home took %0d of them", sent_count - sent_before));
    directed.delete();

    // Requests of the other kind must all be answered while the channel is withheld
    answered_before = answered_count;
    for (int k = 0; k < others; k++) begin
      directed.push_back(simple(first_line + 64'(1024 + k), !ndr, 1'b0));
    end
    while ((answered_count - answered_before < others) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(answered_count - answered_before == others, $sformatf(
          "%0d of %0d %s answered while %s was withheld", answered_count - answered_before,
          others, other_kind, channel));
    check(outstanding.num() > 0, "the requests that need the withheld channel still wait");
    progress($sformatf("  %0d %s answered in %0d cycles", answered_count - answered_before,
                       other_kind, waited));
    check(stalled_cycles > stalled_before, $sformatf("intake not reported stalled while %s was withheld",
                                                     channel));
    hold_ndr = 1'b0;
    hold_drs = 1'b0;
    hold_mem_writes = 1'b0;
    hold_mem_reads = 1'b0;
    drain(20000);
  endtask

  // The memory holds one path while host-bias requests of one granule wait
  // for it. With the block range on another granule nothing is reported, and
  // with it on theirs the home reports them pending until the master has
  // taken the last one.
  task automatic pending_hold_phase(bit writes);
    int unsigned granule = 3;
    longint unsigned first_line = BaseLine + (64'(granule) << (10 + int'(csr.granule))) + 64'(200);
    longint unsigned target;
    int unsigned reported = 0;
    int unsigned waited = 0;
    string path = writes ? "write" : "read";
    progress($sformatf("pending: memory %s path held with host-bias requests of granule %0d", path,
                       granule));
    check(!is_device(granule) && flip_of(granule) == 0, "granule of the pending phase in host bias");
    hold_mem_writes = writes;
    hold_mem_reads = !writes;
    block_pin = int'(granule) + 1;
    for (int k = 0; k < 6; k++) begin
      request_t request;
      request = simple(first_line + 64'(k), writes, 1'b0);
      check(request.in_window, "pending phase request inside the window");
      directed.push_back(request);
    end
    repeat (100) @(posedge clk);
    check(directed.size() == 0 && outstanding.num() == 6, "pending phase requests sent");
    for (int k = 0; k < 50; k++) begin
      @(posedge clk);
      check(!pending_in_granule, "requests of another granule reported pending");
    end
    block_pin = int'(granule);
    repeat (3) @(posedge clk);
    for (int k = 0; k < 100; k++) begin
      @(posedge clk);
      if (pending_in_granule) reported++;
    end
    check(reported == 100, $sformatf("held requests reported pending in %0d of 100 cycles",
                                     reported));
    target = (writes ? write_takes : read_takes) + 6;
    hold_mem_writes = 1'b0;
    hold_mem_reads = 1'b0;
    while ((writes ? write_takes : read_takes) < target && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 5000, "memory takes the held requests once it goes on");
    repeat (2) @(posedge clk);
    check(!pending_in_granule, "requests reported pending after the master took them");
    block_pin = -1;
    drain(5000);
  endtask

  // NDR withheld while the host sends MemInv requests past the NDR class's
  // share, then reads, which must not find the DRS share taken
  task automatic meminv_starve_phase();
    longint unsigned first_line = BaseLine + (64'(26) << 11);
    int unsigned ndr_limit = Trackers - Trackers / 4;
    int unsigned invs = ndr_limit + 8 + 4;
    int unsigned reads = 3 * Trackers;
    int unsigned answered_before;
    int unsigned invs_waiting;
    int unsigned waited = 0;
    int unsigned stalled_before = stalled_cycles;
    request_t request;
    progress($sformatf("NDR withheld: %0d MemInv, then %0d reads", invs, reads));
    hold_ndr = 1'b1;
    for (int k = 0; k < invs; k++) begin
      request = simple(first_line + 64'(k), 1'b0, 1'b0);
      request.is_inv = 1'b1;
      directed.push_back(request);
    end
    while (directed.size() > 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(directed.size() == 0, "every MemInv was sent while M2S request credits were left");
    repeat (300) @(posedge clk);
    answered_before = answered_count;
    for (int k = 0; k < reads; k++) directed.push_back(simple(first_line + 64'(1024 + k), 1'b0, 1'b0));
    waited = 0;
    while ((answered_count - answered_before < reads) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(answered_count - answered_before == reads, $sformatf(
          "%0d of %0d reads answered while MemInv requests waited for NDR",
          answered_count - answered_before, reads));
    invs_waiting = 0;
    foreach (outstanding[tag]) begin
      if (outstanding[tag].is_inv) invs_waiting++;
    end
    check(invs_waiting >= 4, $sformatf("%0d MemInv requests wait for NDR", invs_waiting));
    check(stalled_cycles > stalled_before, "intake not reported stalled while MemInv requests waited");
    progress($sformatf("  %0d reads answered in %0d cycles, %0d MemInv requests waiting",
                       answered_count - answered_before, waited, invs_waiting));
    hold_ndr = 1'b0;
    drain(20000);
  endtask

  // Both kinds of request flow, with the stopped kind's memory slow enough
  // that its class fills its share and its extra. That memory path then
  // stops in mid-stream, taking no request, and with answers_stop giving no
  // answer either. Trackers taken before the class's memory queue filled
  // can stay past its share, and the other kind must run on the trackers
  // left, one at least, until every one of its requests is answered. All
  // requests complete once the memory goes on.
  task automatic late_stop_phase(bit stop_writes, bit answers_stop);
    int unsigned stopped = stop_writes ? 1 : 0;
    int unsigned other = stop_writes ? 0 : 1;
    int unsigned share = stop_writes ? NdrLimit : DrsLimit;
    int unsigned reserve = stop_writes ? ReadReserve : WriteReserve;
    string stopped_kind = stop_writes ? "writes" : "reads";
    string other_kind = stop_writes ? "reads" : "writes";
    string path = stop_writes ? "write" : "read";
    string answers = answers_stop ? " with its answers" : "";
    int unsigned answered_before;
    int unsigned other_answered;
    int unsigned other_waiting;
    int unsigned stopped_waiting;
    int unsigned waited;
    longint unsigned held_at_stop;
    longint unsigned moves_at_stop;
    longint unsigned late_moves;
    longint unsigned late_peak;
    longint unsigned late_taken;
    longint unsigned held_first;
    longint unsigned held;
    longint unsigned taken;
    longint unsigned in_home;
    bit queue_full;
    int unsigned extra_max = (S2mCredits < reserve - 1) ? S2mCredits : reserve - 1;
    progress($sformatf("memory %s path stopped in mid-stream%s, %s flowing", path, answers,
                       other_kind));
    check(outstanding.num() == 0, "every tracker free before the stream");
    class_start();

    // Both streams, the other kind's a light one, and the stopped kind's
    // memory answering late
    if (stop_writes) write_latency_extra = 150;
    else read_latency_extra = 150;
    stream_pct[other] = 3;
    answered_before = answered_count;
    stream_reads  = 1'b1;
    stream_writes = 1'b1;
    repeat (1200) @(posedge clk);
    check(answered_count - answered_before > 0, "requests answered before the stop");

    // Stop the memory path of one kind in mid-stream
    stop_mem_writes = answers_stop && stop_writes;
    stop_mem_reads = answers_stop && !stop_writes;
    hold_mem_writes = !answers_stop && stop_writes;
    hold_mem_reads = !answers_stop && !stop_writes;
    @(posedge clk);
    held_at_stop = class_held[stopped];
    moves_at_stop = stop_writes ? write_moves : read_moves;
    class_watch_start();
    check((stop_writes ? mem_writes.size() : mem_reads.size()) > 0, $sformatf(
          "%s in the memory when it stops", stopped_kind));

    // Send the other kind in every cycle, with a longer memory latency, so
    // that it keeps every tracker it can get busy, and let the classes settle.
    // The memory answers what it took before the stop within 400 cycles.
    stream_pct[other] = 100;
    if (stop_writes) read_latency_extra = 40;
    else write_latency_extra = 40;
    repeat (400) @(posedge clk);
    class_watch = 1'b0;
    late_peak = class_peak[stopped];
    late_taken = (late_peak > share) ? late_peak - share : 0;
    late_moves = (stop_writes ? write_moves : read_moves) - moves_at_stop;
    answered_before = answered_count;
    held_first = class_held[stopped];
    in_home = class_in_home(stopped);
    queue_full = (in_home >= MemQueueDepth);
    class_watch_start();
    repeat (2000) @(posedge clk);
    class_watch = 1'b0;
    held = class_peak[stopped];
    taken = (held > share) ? held - share : 0;
    progress($sformatf("  %s held %0d trackers at the stop, took %0d after it and held %0d at most",
                       stopped_kind, held_at_stop, late_moves, late_peak));
    progress($sformatf("  %s hold %0d trackers once settled, share %0d, %0d not yet in memory",
                       stopped_kind, held, share, in_home));
    progress($sformatf("  %s reserve of %0d: %0d taken at most after the stop, %0d once settled",
                       other_kind, reserve, late_taken, taken));
    progress($sformatf("  trackers left to the %s: %0d", other_kind, class_peak[other]));

    // The stopped class frees nothing and leaves one tracker at least. It
    // takes no tracker past its share while its memory queue is full, which
    // it is once as many of its requests as the queue holds wait in the home,
    // and no more than its spare S2M credits past it otherwise.
    check(class_low[stopped] == held_first, $sformatf(
          "%s held %0d trackers while stopped, %0d before", stopped_kind, class_low[stopped],
          held_first));
    if (queue_full) begin
      check(held == held_first || held <= share, $sformatf(
            "%s grew from %0d to %0d trackers with their memory queue full, share %0d",
            stopped_kind, held_first, held, share));
    end else begin
      check(held <= share + extra_max, $sformatf(
            "%s grew from %0d to %0d trackers, share %0d and %0d S2M credits", stopped_kind,
            held_first, held, share, S2mCredits));
    end
    check(held <= share + reserve - 1 && late_peak <= share + reserve - 1, $sformatf(
          "%s hold %0d trackers, %0d at most after the stop, share %0d, %s reserve %0d",
          stopped_kind, held, late_peak, share, other_kind, reserve));

    // The other kind runs on every tracker left, one at least
    check(class_peak[other] >= Trackers - held && class_peak[other] <= Trackers - held_first,
          $sformatf("%s ran on %0d trackers, %0d to %0d were left by the %s", other_kind,
                    class_peak[other], Trackers - held, Trackers - held_first, stopped_kind));
    check(class_peak[other] >= 1, $sformatf("%s kept no tracker", other_kind));

    // Every request of the other kind is answered while the memory stays stopped
    if (stop_writes) stream_reads = 1'b0;
    else stream_writes = 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      other_waiting = 0;
      stopped_waiting = 0;
      foreach (outstanding[tag]) begin
        if (outstanding[tag].is_write == stop_writes) stopped_waiting++;
        else other_waiting++;
      end
    end while (other_waiting > 0 && waited < 5000);
    other_answered = answered_count - answered_before;
    check(other_waiting == 0, $sformatf("%0d %s unanswered while the memory %s path is stopped",
                                        other_waiting, other_kind, path));
    check(stopped_waiting > 0, $sformatf("%s wait for the stopped memory", stopped_kind));
    check(class_held[stopped] >= held &&
              (queue_full ? (class_held[stopped] == held || class_held[stopped] <= share) :
                            (class_held[stopped] <= share + extra_max)), $sformatf(
          "%s hold %0d trackers once the %s have left, %0d before, share %0d", stopped_kind,
          class_held[stopped], other_kind, held, share));
    progress($sformatf("  %0d %s answered while stopped, %0d %s waiting", other_answered,
                       other_kind, stopped_waiting, stopped_kind));

    // The memory goes on, and every request completes
    stream_reads = 1'b0;
    stream_writes = 1'b0;
    stop_mem_writes = 1'b0;
    stop_mem_reads = 1'b0;
    hold_mem_writes = 1'b0;
    hold_mem_reads = 1'b0;
    read_latency_extra = 0;
    write_latency_extra = 0;
    drain(20000);
    repeat (4) @(posedge clk);
    check(class_held[0] == 0 && class_held[1] == 0, $sformatf(
          "trackers held after the drain, %0d by reads and %0d by writes", class_held[0],
          class_held[1]));
  endtask

  // Malformed messages on both channels to a host-bias and a dirty
  // device-bias line, beside accesses outside the window whose error events
  // meet the drops. Nothing but the outside accesses may be answered,
  // looked up, sent to the pipeline or to memory, or flip a granule, and
  // every credit must come back.
  task automatic malformed_phase();
    int unsigned host_granule = 3;
    int unsigned device_granule = 6;
    longint unsigned lines[2];
    int unsigned outside = 16;
    int unsigned sent_before = malformed_sent;
    int unsigned logged_before = malformed_logged;
    int unsigned outside_before = outside_events;
    int unsigned answered_before = answered_count;
    int unsigned lookups_before = lookups;
    int unsigned host_ops_before = host_ops;
    int unsigned flips_before = flips_started;
    int unsigned port_cancels_before = port_cancels;
    longint unsigned takes_before = read_takes + write_takes;
    longint unsigned first_sent;
    longint unsigned burst_start;
    int unsigned burst;
    int unsigned waited = 0;
    stored_t device_copy;
    malformed_t message;
    check(outstanding.num() == 0 && !is_device(host_granule) && flip_of(host_granule) == 0 &&
          flip_of(device_granule) == 0, "malformed phase starts idle");
    make_device_bias(device_granule, 1);
    lines[0] = BaseLine + (64'(host_granule) << (10 + int'(csr.granule))) + 64'(300);
    lines[1] = BaseLine + (64'(device_granule) << (10 + int'(csr.granule))) + 64'(300);
    device_copy = '{data: random_line(), poison: 1'b0};
    dirty[lines[1]] = device_copy;
    progress($sformatf("malformed: unused opcodes with every snoop type to lines %h and %h",
                       lines[0], lines[1]));

    // Every unused opcode with every snoop type to both lines, three times
    // over, with the block range on the lines' granules so that a caching
    // snoop type would cancel a flip at the port
    block_pin = int'(host_granule);
    for (int round = 0; round < 3; round++) begin
      foreach (lines[l]) begin
        for (int snoop = 0; snoop < 4; snoop++) begin
          message = random_malformed(1'b0, lines[l]);
          message.snoop = m2s_snp_type_e'(snoop);
          bad_req_queue.push_back(message);
          for (int opcode = 2; opcode < 4; opcode++) begin
            message = random_malformed(1'b1, lines[l]);
            message.opcode = opcode;
            message.snoop = m2s_snp_type_e'(snoop);
            bad_rwd_queue.push_back(message);
          end
        end
      end
    end
    for (int k = 0; k < outside; k++) begin
      directed.push_back(simple(BaseLine - 1 - 64'(k), k % 2 == 1, 1'b0));
    end
    first_sent = cycle;
    repeat (20) @(posedge clk);
    block_pin = int'(device_granule);
    while ((bad_req_queue.size() + bad_rwd_queue.size() + malformed.num() +
            directed.size() + outstanding.num()) != 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    block_pin = -1;
    check(malformed_logged - logged_before == malformed_sent - sent_before &&
          malformed_sent - sent_before == 72, $sformatf(
          "%0d of %0d malformed messages logged with their tag and line",
          malformed_logged - logged_before, malformed_sent - sent_before));
    check(outside_events - outside_before == outside && answered_count - answered_before == outside,
          $sformatf("%0d outside accesses answered and %0d logged, %0d sent",
                    answered_count - answered_before, outside_events - outside_before, outside));
    check(lookups == lookups_before && host_ops == host_ops_before &&
          read_takes + write_takes == takes_before && flips_started == flips_before,
          $sformatf("malformed messages performed: %0d lookups, %0d host operations, %0d memory requests, %0d flips",
                    lookups - lookups_before, host_ops - host_ops_before,
                    read_takes + write_takes - takes_before, flips_started - flips_before));
    check(port_cancels == port_cancels_before, "a malformed message cancelled a flip at the port");
    check(req_credits == Cfg.M2sReqCredits && rwd_credits == Cfg.M2sRwdCredits, $sformatf(
          "the host holds %0d and %0d M2S credits after the drops", req_credits, rwd_credits));
    check(is_device(device_granule) && dirty.exists(lines[1]) &&
          dirty[lines[1]].data == device_copy.data, "the device-bias line kept its dirty copy");
    progress($sformatf("  %0d malformed messages dropped and %0d outside accesses answered in %0d cycles",
                       malformed_sent - sent_before, outside, cycle - first_sent));

    // Writes alone leave at one a cycle
    burst = 3 * Cfg.M2sRwdCredits;
    logged_before = malformed_logged;
    for (int k = 0; k < burst; k++) bad_rwd_queue.push_back(random_malformed(1'b1, lines[k % 2]));
    burst_start = cycle;
    waited = 0;
    while (malformed_logged - logged_before < burst && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(malformed_logged - logged_before == burst && cycle - burst_start <= burst + 12, $sformatf(
          "%0d of %0d malformed writes logged in %0d cycles", malformed_logged - logged_before,
          burst, cycle - burst_start));
    progress($sformatf("  %0d malformed writes back to back dropped in %0d cycles", burst,
                       cycle - burst_start));
    flush_granule(device_granule);
    device_bias[device_granule] = 1'b0;
    drain(2000);
  endtask

  // Wait until the directed requests have been sent
  task automatic send_directed(int unsigned limit);
    int unsigned waited = 0;
    while (directed.size() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(directed.size() == 0, $sformatf("%0d directed requests not sent", directed.size()));
  endtask

  // Use up the home's credits of one S2M channel and fill its queue with
  // host-bias requests answered without a tracker left behind
  task automatic fill_s2m(bit ndr, longint unsigned first_line);
    int unsigned answered_before = answered_count;
    int unsigned waited = 0;
    request_t request;
    hold_ndr = ndr;
    hold_drs = !ndr;
    for (int k = 0; k < S2mCredits + 2; k++) begin
      request = simple(first_line + 64'(k), 1'b0, 1'b0);
      request.is_inv = ndr;
      directed.push_back(request);
    end
    while (answered_count - answered_before < S2mCredits && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    check(answered_count - answered_before == S2mCredits && outstanding.num() == 2, $sformatf(
          "%0d of %0d answered with %s withheld, %0d waiting", answered_count - answered_before,
          S2mCredits + 2, ndr ? "NDR" : "DRS", outstanding.num()));
  endtask

  // Memory answers that meet a full S2M queue. A host write's answer is taken
  // at once and its Cmp is owed, and its line is released at memory's B, so a
  // read of the line is answered while NDR is withheld. Read answers go into
  // the line RAM, one of them in the cycle after it met a dirty line return,
  // and the lines of device-bias reads are released while DRS is withheld.
  // The DRS sent later carries the data and poison of each.
  task automatic answer_kept_phase();
    int unsigned device_granule = 16;
    int unsigned host_granule = 18;
    longint unsigned device_first = BaseLine + (64'(device_granule) << (10 + int'(csr.granule)));
    longint unsigned host_first = BaseLine + (64'(host_granule) << (10 + int'(csr.granule)));
    longint unsigned write_line = device_first + 64'(40);
    longint unsigned dirty_line = device_first + 64'(41);
    longint unsigned clean_line = device_first + 64'(42);
    longint unsigned host_line_read = host_first + 64'(100);
    int write_tag;
    int read_tag;
    int tags[3];
    int unsigned waited;
    int unsigned meets_before;
    stored_t dirty_copy;
    check(outstanding.num() == 0 && !is_device(device_granule) && !is_device(host_granule),
          "answer phase starts idle");
    device_bias[device_granule] = 1'b1;
    dirty[write_line] = '{data: random_line(), poison: 1'b0};

    // A host write meets a full NDR queue at its B
    progress("owed Cmp: a device-bias write answered by memory while NDR is withheld");
    fill_s2m(1'b1, host_first);
    directed.push_back(simple(write_line, 1'b1, 1'b0));
    directed[0].mask = line_mask_t'({$urandom, $urandom});
    send_directed(100);
    write_tag = find_tag(write_line, 1);
    waited = 0;
    while (!(write_tag >= 0 && outstanding[write_tag].taken && mem_writes.size() == 0 &&
             !mem_wr_rsp_valid) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    check(write_tag >= 0 && outstanding.exists(write_tag) && outstanding[write_tag].via_pipe &&
          outstanding[write_tag].taken, "the device-bias write reached memory and waits for NDR");
    check(!held.exists(write_line), "the write's line released at memory's answer");
    progress($sformatf("  write answered by memory and its line released in %0d cycles", waited));

    // A read of the line goes ahead of the owed Cmp
    same_line_ok = 1'b1;
    directed.push_back(simple(write_line, 1'b0, 1'b0));
    send_directed(100);
    same_line_ok = 1'b0;
    read_tag = find_tag(write_line, 0);
    waited = 0;
    while (read_tag >= 0 && outstanding.exists(read_tag) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(read_tag >= 0 && !outstanding.exists(read_tag), $sformatf(
          "read of line %h unanswered behind a write that waits for NDR", write_line));
    check(outstanding.exists(write_tag), "the write's Cmp waits for NDR");
    progress($sformatf("  read of the written line answered in %0d cycles with NDR withheld", waited));
    hold_ndr = 1'b0;
    drain(5000);

    // Read answers meet a full DRS queue, and one of them a dirty line return
    progress("kept DRS: reads answered by memory while DRS is withheld");
    fill_s2m(1'b0, host_first + 64'(20));
    error_line = clean_line;
    hold_read_answers = 1'b1;
    directed.push_back(simple(clean_line, 1'b0, 1'b0));
    directed.push_back(simple(host_line_read, 1'b0, 1'b0));
    send_directed(100);
    waited = 0;
    while (mem_reads.size() < 2 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(mem_reads.size() == 2, "both reads taken by the memory");
    hold_line_returns = 1'b1;
    dirty_copy = '{data: random_line(), poison: 1'b1};
    dirty[dirty_line] = dirty_copy;
    directed.push_back(simple(dirty_line, 1'b0, 1'b0));
    send_directed(100);
    waited = 0;
    while (!(lines.size() > 0 && lines[0].due <= cycle) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(lines.size() == 1, "the dirty line return waits");

    // Host writes stream meanwhile, so that the intake wants the RAM's write
    // port too
    stream_writes = 1'b1;
    stream_pct[1] = 100;
    repeat (10) @(posedge clk);
    meets_before = answer_meets;
    hold_read_answers <= 1'b0;
    hold_line_returns <= 1'b0;
    repeat (300) @(posedge clk);
    stream_writes = 1'b0;
    waited = 0;
    while (outstanding.num() > 5 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    tags = '{find_tag(clean_line, 0), find_tag(host_line_read, 0), find_tag(dirty_line, 0)};
    check(answer_meets > meets_before, "a read answer met a dirty line return");
    check(tags[0] >= 0 && tags[1] >= 0 && tags[2] >= 0 && outstanding.num() == 5,
          $sformatf("%0d requests wait, the five reads that need DRS expected", outstanding.num()));
    check(!held.exists(clean_line) && !held.exists(dirty_line),
          "the lines of the device-bias reads released while DRS is withheld");
    check(mem_reads.size() == 0 && !mem_rd_rsp_valid, "the home took every read answer");
    progress($sformatf("  3 reads wait for DRS with their lines released, line returns met: %0d",
                       answer_meets - meets_before));
    hold_drs = 1'b0;
    drain(5000);
    error_line = 0;
    flush_granule(device_granule);
    device_bias[device_granule] = 1'b0;
  endtask

  // With memory taking no requests, each class takes its whole share again,
  // and no more than its share and its extra, so no tracker was lost or
  // counted twice when it was freed
  task automatic class_share_phase(bit writes);
    int unsigned kind = writes ? 1 : 0;
    int unsigned share = writes ? NdrLimit : DrsLimit;
    int unsigned reserve = writes ? ReadReserve : WriteReserve;
    int unsigned extra_max = (S2mCredits < reserve - 1) ? S2mCredits : reserve - 1;
    int unsigned credits = writes ? Cfg.M2sRwdCredits : Cfg.M2sReqCredits;
    longint unsigned first_line = BaseLine + (64'(24) << (10 + int'(csr.granule))) +
        64'(writes ? 512 : 0);
    int unsigned still = 0;
    int unsigned last_sent = sent_count;
    string kind_name;
    if (writes) kind_name = "writes";
    else kind_name = "reads";
    progress($sformatf("class share: %s with the memory stopped", kind_name));
    check(outstanding.num() == 0, "class share phase starts idle");
    class_start();
    hold_mem_writes = writes;
    hold_mem_reads = !writes;
    for (int k = 0; k < share + extra_max + credits + 4; k++) begin
      directed.push_back(simple(first_line + 64'(k), writes, 1'b0));
    end
    while (still < 300 && directed.size() > 0) begin
      @(posedge clk);
      still = (sent_count == last_sent) ? still + 1 : 0;
      last_sent = sent_count;
    end
    directed.delete();
    check(class_held[kind] >= share && class_held[kind] <= share + extra_max, $sformatf(
          "%s took %0d trackers, share %0d and extra %0d at most", kind_name, class_held[kind],
          share, extra_max));
    progress($sformatf("  %0d trackers taken, share %0d", class_held[kind], share));
    hold_mem_writes = 1'b0;
    hold_mem_reads = 1'b0;
    drain(20000);
  endtask

  // Core reset in mid-traffic: every peer model starts again with the block
  task automatic core_reset_phase();
    int unsigned first_credit;
    progress("core reset: in mid-traffic, with every peer model reset");
    requests_left = 400;
    repeat (300) @(posedge clk);
    check(outstanding.num() > 0, "requests are outstanding when the reset comes");
    rst_n <= 1'b0;
    init_done <= 1'b0;
    @(posedge clk);
    requests_left = 0;
    directed.delete();
    dropped_count += outstanding.num();
    outstanding.delete();
    malformed_reset += malformed.num();
    malformed.delete();
    bad_req_queue.delete();
    bad_rwd_queue.delete();
    line_busy.delete();
    req_credits = 0;
    rwd_credits = 0;
    req_credits_total = 0;
    rwd_credits_total = 0;
    ndr_credit_owed = S2mCredits;
    drs_credit_owed = S2mCredits;
    results.delete();
    lines.delete();
    held.delete();
    held_write.delete();
    held_tracker.delete();
    parked.delete();
    offering = 1'b0;
    pipe_granule.delete();
    holds_open = 0;
    expect_write.delete();
    expect_write_mask.delete();
    mem_reads.delete();
    mem_writes.delete();
    device_bias.delete();
    flip_state.delete();
    flip_done_at.delete();
    flip_cancel_seen.delete();
    dirty.delete();
    m2s_req_valid <= 1'b0;
    m2s_rwd_valid <= 1'b0;
    s2m_ndr_credit <= 1'b0;
    s2m_drs_credit <= 1'b0;
    answer_valid <= 1'b0;
    flip_ready <= 1'b0;
    flip_end_valid <= 1'b0;
    host_op_ready <= 1'b0;
    result_valid <= 1'b0;
    host_line_valid <= 1'b0;
    mem_rd_req_ready <= 1'b0;
    mem_wr_req_ready <= 1'b0;
    mem_rd_rsp_valid <= 1'b0;
    mem_wr_rsp_valid <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    check(req_credits_total == 0 && rwd_credits_total == 0, "no M2S credit before the sequencer ends");
    init_done <= 1'b1;
    // Send from the first cycle a credit is there
    send_pct = 100;
    requests_left = 300;
    first_credit = 0;
    while (req_credits_total == 0 && first_credit < 10) begin
      @(posedge clk);
      first_credit++;
    end
    check(first_credit < 10, "credits return after the sequencer ends");
    drain(50000);
    send_pct = 50;
    check(req_credits_total >= Cfg.M2sReqCredits && rwd_credits_total >= Cfg.M2sRwdCredits,
          "M2S credits returned after the reset");
  endtask

  // Sequence of phases
  initial begin
    int unsigned answered_before;
    csr.dm_base = line_addr_t'(BaseLine);
    csr.dm_size = 20'(window_units);
    csr.granule = 3'd1;
    csr.interleave = 4'd2;
    build_pool(8);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    init_done <= 1'b1;
    repeat (40) @(posedge clk);
    check(req_credits_total == Cfg.M2sReqCredits && rwd_credits_total == Cfg.M2sRwdCredits,
          $sformatf("initial credits %0d and %0d", req_credits_total, rwd_credits_total));

    // Window edges
    progress("window: below, first line, last line, past the end");
    directed.push_back(simple(BaseLine - 1, 1'b0, 1'b0));
    directed.push_back(simple(BaseLine, 1'b0, 1'b0));
    directed.push_back(simple(BaseLine + (64'(window_units) << 15) - 1, 1'b1, 1'b0));
    directed.push_back(simple(BaseLine + (64'(window_units) << 15), 1'b1, 1'b0));
    directed.push_back(simple(BaseLine + (64'(window_units) << 15), 1'b0, 1'b1));
    drain(5000);
    check(error_events == 3, $sformatf("%0d error events for three accesses outside", error_events));

    // Host bias only
    run_phase("host bias: reads, writes and MemInv", 1500);

    // Device bias with dirty lines, flips and retries
    make_device_bias(2, 3);
    refresh_device = 1'b1;
    line_retry_pct = 50;
    // Few trackers meet the device-bias cases rarely, so they get a longer phase
    run_phase("device bias: SnpCur reads, writes, caching reads that flip",
              (Trackers < 16) ? 12000 : 3000);
    refresh_device = 1'b0;
    line_retry_pct = 0;
    check(flips_started > 0 && host_ops > 0 && retries > 0 && dirty_supplied > 0,
          $sformatf("%0d flips, %0d host operations, %0d retries, %0d dirty lines supplied",
                    flips_started, host_ops, retries, dirty_supplied));

    // Host operations sent back behind a held line wait for a host write's
    // release, and every one of them is sent again after it
    progress("held line: host operations wait for a host write's release");
    begin
      int unsigned retries_before;
      int unsigned waited;
      make_device_bias(4, 2);
      write_latency_extra = 300;
      line_retry_pct = 100;
      retries_before = line_retries;
      answered_before = answered_count;
      directed.push_back(simple(pool[12], 1'b1, 1'b0));
      waited = 0;
      while (!any_write_held() && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      check(any_write_held(), "the host write holds its line");
      directed.push_back(simple(pool[13], 1'b0, 1'b0));
      directed.push_back(simple(pool[14], 1'b0, 1'b0));
      directed.push_back(simple(pool[16], 1'b1, 1'b0));
      repeat (150) @(posedge clk);
      check(line_retries - retries_before >= 3 && parked.num() >= 3 &&
                answered_count == answered_before, $sformatf(
            "%0d operations sent back behind the host write, %0d waiting, %0d answered",
            line_retries - retries_before, parked.num(), answered_count - answered_before));
      drain(5000);
      write_latency_extra = 0;
      line_retry_pct = 0;
    end
    check(line_retries > 0 && parked_wakes == line_retries && parked.num() == 0, $sformatf(
          "%0d retries behind a host write, %0d sent again, %0d still waiting", line_retries,
          parked_wakes, parked.num()));

    // A caching read waits for a long flip while other requests flow
    progress("no blocking: a caching read waits for a slow flip");
    for (int granule = 0; granule < 6; granule++) begin
      flush_granule(granule);
      device_bias[granule] = 1'b0;
    end
    make_device_bias(6, 1);
    flip_time = 6000;
    answered_before = answered_count;
    directed.push_back(simple(pool[18], 1'b0, 1'b1));
    repeat (50) @(posedge clk);
    requests_left = 200;
    build_pool(4);
    repeat (2000) @(posedge clk);
    check(answered_count - answered_before >= 150, $sformatf(
          "%0d requests answered while a caching read waited for its flip",
          answered_count - answered_before));
    check(outstanding.num() >= 1, "the caching read still waits for its flip");
    drain(20000);
    flip_time = 40;
    build_pool(8);

    // A caching read cancels a flip to device bias
    progress("cancel: a caching read during a flip to device bias");
    flush_granule(7);
    device_bias[7] = 1'b0;
    flip_state[7] = 2;
    flip_done_at[7] = cycle + 100000;
    directed.push_back(simple(pool[21], 1'b0, 1'b1));
    drain(2000);
    check(flips_cancelled == 1 && !is_device(7), "the flip to device bias was cancelled");

    // The flip request register holds a flip to host bias of another granule
    // that the engine does not take: caching reads of a granule whose flip to
    // device bias runs cancel it with their lookups and are answered at once
    progress("cancel: caching reads while the flip register waits for the engine");
    flip_stopped = 1'b1;
    make_device_bias(6, 1);
    directed.push_back(simple(pool[18], 1'b0, 1'b1));
    repeat (60) @(posedge clk);
    check(flip_valid && int'(flip_granule) == 6, "flip request of granule 6 waits");
    flip_state[7] = 2;
    flip_done_at[7] = cycle + 100000;
    answered_before = answered_count;
    for (int k = 0; k < 6; k++) directed.push_back(simple(pool[21 + k % 3], 1'b0, 1'b1));
    repeat (600) @(posedge clk);
    check(answered_count - answered_before == 6, $sformatf(
          "%0d of 6 caching reads answered while the flip register waits",
          answered_count - answered_before));
    check(flips_cancelled == 2 && flip_of(7) == 0, "the second flip to device bias was cancelled");
    check(outstanding.num() == 1, "only the read that waits for its flip to host is left");
    flip_stopped = 1'b0;
    drain(20000);

    // Flip ends while lookups of their granule are in flight
    progress("stale lookups: flips end while reads of the granule look up the bias");
    for (int round = 0; round < 8; round++) begin
      make_device_bias(5, 1);
      flip_state[5] = 1;
      flip_done_at[5] = cycle + 4 + 3 * round;
      for (int k = 0; k < 12; k++) directed.push_back(simple(pool[15+k%3], 1'b0, 1'b0));
      drain(5000);
    end
    check(stale_lookups > 0, "no flip end met a lookup of its granule in flight");
    progress($sformatf("%0d flip ends met a lookup of their granule", stale_lookups));
    pending_hold_phase(1'b1);
    pending_hold_phase(1'b0);
    malformed_phase();

    // S2M credits withheld
    progress("credits: S2M credits withheld for 3000 cycles");
    hold_s2m = 1'b1;
    requests_left = 300;
    repeat (3000) @(posedge clk);
    check(outstanding.num() > 0, "requests wait while S2M is starved");
    hold_s2m = 1'b0;
    drain(20000);
    starve_one_phase(1'b1);
    starve_one_phase(1'b0);
    meminv_starve_phase();
    starve_one_phase(1'b1, 1'b1);
    starve_one_phase(1'b0, 1'b1);
    late_stop_phase(1'b1, 1'b1);
    late_stop_phase(1'b0, 1'b1);
    late_stop_phase(1'b1, 1'b0);
    late_stop_phase(1'b0, 1'b0);
    answer_kept_phase();
    class_share_phase(1'b0);
    class_share_phase(1'b1);

    // Granule limit of the bias table
    progress("window: granules past the bias table");
    csr.granule = 3'd0;
    csr.dm_size = 20'(Cfg.BiasGranules / 32 + 4);
    directed.push_back(simple(BaseLine + (64'(Cfg.BiasGranules) << 10) - 1, 1'b0, 1'b0));
    directed.push_back(simple(BaseLine + (64'(Cfg.BiasGranules) << 10), 1'b0, 1'b0));
    drain(2000);

    // Heavy random traffic with memory errors
    csr.granule = 3'd1;
    csr.dm_size = 20'(window_units);
    build_pool(8);
    error_line = pool[4];
    ready_pct = 40;
    latency_max = 100;
    refresh_device = 1'b1;
    line_retry_pct = 50;
    malformed_pct = 5;
    run_phase("random: backpressure, memory errors, malformed messages, all kinds", 3000);
    refresh_device = 1'b0;
    line_retry_pct = 0;

    ready_pct = 80;
    latency_max = 30;
    error_line = 0;
    core_reset_phase();
    malformed_pct = 0;

    check(answered_count + dropped_count == sent_count, $sformatf(
          "%0d of %0d requests answered, %0d dropped by the reset", answered_count, sent_count,
          dropped_count));
    check(outside_events == outside_count, $sformatf("%0d error events for %0d accesses outside",
                                                     outside_events, outside_count));
    check(malformed_logged + malformed_reset == malformed_sent, $sformatf(
          "%0d of %0d malformed messages logged, %0d dropped by the reset", malformed_logged,
          malformed_sent, malformed_reset));
    check(holds_open == 0, $sformatf("%0d lines still held", holds_open));
    check(granule_hits > 0, "a held line was found in the blocked granule");
    check(port_cancels > 0, "a caching read of the blocked granule crossed the port");
    check(pending_heads > 0 && pending_high > 0, $sformatf(
          "%0d host-bias requests of the blocked granule seen at a memory queue head, %0d cycles reported",
          pending_heads, pending_high));
    progress($sformatf("%0d host-bias requests of the blocked granule at a memory queue head, %0d cycles reported pending",
                       pending_heads, pending_high));
    progress($sformatf("%0d requests, %0d outside, %0d flips, %0d cancelled, %0d host operations",
                       sent_count, outside_count, flips_started, flips_cancelled, host_ops));
    progress($sformatf("%0d retries, %0d dirty lines supplied, %0d granules set to device bias",
                       retries, dirty_supplied, device_flips));
    progress($sformatf("%0d retries behind a host write (%0d on the line itself), %0d sent again",
                       line_retries, line_conflicts, parked_wakes));
    check(parked.num() == 0, $sformatf("%0d trackers still wait behind a held line", parked.num()));
    progress($sformatf("%0d malformed messages, %0d logged, %0d dropped by the reset",
                       malformed_sent, malformed_logged, malformed_reset));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "device-memory home unit test failed");
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 1_000_000;
  initial begin
    #(64'd10 * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
