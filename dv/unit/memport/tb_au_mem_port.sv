// Memory port unit test

module tb_au_mem_port;

  import au_pkg::*;
  import au_mem_pkg::*;

  // Take the build configuration, with the grid overrides of the runner
  function automatic au_cfg_t bench_cfg();
    au_cfg_t cfg;
    cfg = AuCfgDefault;
`ifdef AU_TB_WRITE_SLOTS
    cfg.MemWriteSlots = `AU_TB_WRITE_SLOTS;
`endif
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = bench_cfg();
  localparam int unsigned MemData = Cfg.MemDataWidth;
  localparam int unsigned MemStrb = MemData / 8;
  localparam int unsigned Beats = LineBits / MemData;
  localparam int unsigned CacheClients = MemCacheClients;
  localparam int unsigned HostClients = MemHostClients;
  localparam int unsigned Clients = CacheClients + HostClients;
  localparam int unsigned HostRead = CacheClients + MemClientHostRead;
  localparam int unsigned HostWrite = CacheClients + MemClientHostWrite;
`ifdef AU_TB_READ_SLOTS
  localparam int unsigned CacheReadSlots = `AU_TB_READ_SLOTS;
  localparam int unsigned HostReadSlots = `AU_TB_READ_SLOTS;
`else
  localparam int unsigned CacheReadSlots = Cfg.MemCacheReadSlots;
  localparam int unsigned HostReadSlots = Cfg.MemHostReadSlots;
`endif
  localparam int unsigned WriteSlots = Cfg.MemWriteSlots;
  localparam int unsigned PoolLines = 40;
  localparam longint unsigned BaseLine = 64'h0000_0123_4560_0000 >> 6;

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
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  csr_cfg_t                                    csr = '0;
  logic          [CacheClients-1:0]            cache_req_valid = '0;
  logic          [CacheClients-1:0]            cache_req_ready;
  mem_req_t      [CacheClients-1:0]            cache_req = '0;
  logic          [CacheClients-1:0]            cache_rd_rsp_valid;
  logic          [CacheClients-1:0]            cache_rd_rsp_ready = '0;
  mem_rd_rsp_t                                 cache_rd_rsp;
  logic          [CacheClients-1:0]            cache_wr_rsp_valid;
  logic          [CacheClients-1:0]            cache_wr_rsp_ready = '0;
  mem_wr_rsp_t                                 cache_wr_rsp;
  logic          [ HostClients-1:0]            host_req_valid = '0;
  logic          [ HostClients-1:0]            host_req_ready;
  mem_req_t      [ HostClients-1:0]            host_req = '0;
  logic          [ HostClients-1:0]            host_rd_rsp_valid;
  logic          [ HostClients-1:0]            host_rd_rsp_ready = '0;
  mem_rd_rsp_t                                 host_rd_rsp;
  logic          [ HostClients-1:0]            host_wr_rsp_valid;
  logic          [ HostClients-1:0]            host_wr_rsp_ready = '0;
  mem_wr_rsp_t                                 host_wr_rsp;
  logic                                        cache_err_valid;
  err_event_t                                  cache_err;
  logic                                        host_err_valid;
  err_event_t                                  host_err;

  // AXI buses, index 0 the cache path and 1 the host path
  logic          [             1:0]            awvalid;
  logic          [             1:0]            awready = '0;
  logic          [             1:0][      7:0] awid;
  logic          [             1:0][     63:0] awaddr;
  logic          [             1:0][      7:0] awlen;
  logic          [             1:0][      2:0] awsize;
  logic          [             1:0][      1:0] awburst;
  logic          [             1:0]            awuser;
  logic          [             1:0]            wvalid;
  logic          [             1:0]            wready = '0;
  logic          [             1:0][MemData-1:0] wdata;
  logic          [             1:0][MemStrb-1:0] wstrb;
  logic          [             1:0]            wlast;
  logic          [             1:0]            wuser;
  logic          [             1:0]            bvalid = '0;
  logic          [             1:0]            bready;
  logic          [             1:0][      7:0] bid = '0;
  logic          [             1:0][      1:0] bresp = '0;
  logic          [             1:0]            arvalid;
  logic          [             1:0]            arready = '0;
  logic          [             1:0][      7:0] arid;
  logic          [             1:0][     63:0] araddr;
  logic          [             1:0][      7:0] arlen;
  logic          [             1:0][      2:0] arsize;
  logic          [             1:0][      1:0] arburst;
  logic          [             1:0]            rvalid = '0;
  logic          [             1:0]            rready;
  logic          [             1:0][      7:0] rid = '0;
  logic          [             1:0][MemData-1:0] rdata = '0;
  logic          [             1:0][      1:0] rresp = '0;
  logic          [             1:0]            rlast = '0;
  logic          [             1:0]            ruser = '0;

  au_mem_port #(
      .Cfg           (Cfg),
      .CacheClients  (CacheClients),
      .HostClients   (HostClients),
      .CacheReadSlots(CacheReadSlots),
      .HostReadSlots (HostReadSlots)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (csr),
      .cache_req_valid_i   (cache_req_valid),
      .cache_req_ready_o   (cache_req_ready),
      .cache_req_i         (cache_req),
      .cache_rd_rsp_valid_o(cache_rd_rsp_valid),
      .cache_rd_rsp_ready_i(cache_rd_rsp_ready),
      .cache_rd_rsp_o      (cache_rd_rsp),
      .cache_wr_rsp_valid_o(cache_wr_rsp_valid),
      .cache_wr_rsp_ready_i(cache_wr_rsp_ready),
      .cache_wr_rsp_o      (cache_wr_rsp),
      .host_req_valid_i    (host_req_valid),
      .host_req_ready_o    (host_req_ready),
      .host_req_i          (host_req),
      .host_rd_rsp_valid_o (host_rd_rsp_valid),
      .host_rd_rsp_ready_i (host_rd_rsp_ready),
      .host_rd_rsp_o       (host_rd_rsp),
      .host_wr_rsp_valid_o (host_wr_rsp_valid),
      .host_wr_rsp_ready_i (host_wr_rsp_ready),
      .host_wr_rsp_o       (host_wr_rsp),
      .m_cache_awvalid_o   (awvalid[0]),
      .m_cache_awready_i   (awready[0]),
      .m_cache_awid_o      (awid[0]),
      .m_cache_awaddr_o    (awaddr[0]),
      .m_cache_awlen_o     (awlen[0]),
      .m_cache_awsize_o    (awsize[0]),
      .m_cache_awburst_o   (awburst[0]),
      .m_cache_awuser_o    (awuser[0]),
      .m_cache_wvalid_o    (wvalid[0]),
      .m_cache_wready_i    (wready[0]),
      .m_cache_wdata_o     (wdata[0]),
      .m_cache_wstrb_o     (wstrb[0]),
      .m_cache_wlast_o     (wlast[0]),
      .m_cache_wuser_o     (wuser[0]),
      .m_cache_bvalid_i    (bvalid[0]),
      .m_cache_bready_o    (bready[0]),
      .m_cache_bid_i       (bid[0]),
      .m_cache_bresp_i     (bresp[0]),
      .m_cache_arvalid_o   (arvalid[0]),
      .m_cache_arready_i   (arready[0]),
      .m_cache_arid_o      (arid[0]),
      .m_cache_araddr_o    (araddr[0]),
      .m_cache_arlen_o     (arlen[0]),
      .m_cache_arsize_o    (arsize[0]),
      .m_cache_arburst_o   (arburst[0]),
      .m_cache_rvalid_i    (rvalid[0]),
      .m_cache_rready_o    (rready[0]),
      .m_cache_rid_i       (rid[0]),
      .m_cache_rdata_i     (rdata[0]),
      .m_cache_rresp_i     (rresp[0]),
      .m_cache_rlast_i     (rlast[0]),
      .m_cache_ruser_i     (ruser[0]),
      .m_host_awvalid_o    (awvalid[1]),
      .m_host_awready_i    (awready[1]),
      .m_host_awid_o       (awid[1]),
      .m_host_awaddr_o     (awaddr[1]),
      .m_host_awlen_o      (awlen[1]),
      .m_host_awsize_o     (awsize[1]),
      .m_host_awburst_o    (awburst[1]),
      .m_host_awuser_o     (awuser[1]),
      .m_host_wvalid_o     (wvalid[1]),
      .m_host_wready_i     (wready[1]),
      .m_host_wdata_o      (wdata[1]),
      .m_host_wstrb_o      (wstrb[1]),
      .m_host_wlast_o      (wlast[1]),
      .m_host_wuser_o      (wuser[1]),
      .m_host_bvalid_i     (bvalid[1]),
      .m_host_bready_o     (bready[1]),
      .m_host_bid_i        (bid[1]),
      .m_host_bresp_i      (bresp[1]),
      .m_host_arvalid_o    (arvalid[1]),
      .m_host_arready_i    (arready[1]),
      .m_host_arid_o       (arid[1]),
      .m_host_araddr_o     (araddr[1]),
      .m_host_arlen_o      (arlen[1]),
      .m_host_arsize_o     (arsize[1]),
      .m_host_arburst_o    (arburst[1]),
      .m_host_rvalid_i     (rvalid[1]),
      .m_host_rready_o     (rready[1]),
      .m_host_rid_i        (rid[1]),
      .m_host_rdata_i      (rdata[1]),
      .m_host_rresp_i      (rresp[1]),
      .m_host_rlast_i      (rlast[1]),
      .m_host_ruser_i      (ruser[1]),
      .cache_err_valid_o   (cache_err_valid),
      .cache_err_o         (cache_err),
      .host_err_valid_o    (host_err_valid),
      .host_err_o          (host_err)
  );

  // Knobs of the current phase
  int unsigned request_pct = 40;
  int unsigned write_pct = 50;
  int unsigned ready_pct = 70;
  int unsigned rsp_ready_pct = 80;
  int unsigned latency_min = 2;
  int unsigned latency_max = 40;
  int unsigned pool_lines = PoolLines;
  bit          client_on[Clients];
  bit          hold_ar[2] = '{1'b0, 1'b0};
  bit          hold_aw[2] = '{1'b0, 1'b0};
  int unsigned requests_left = 0;

  // Address of a line under the interleave rule of the interface
  // specification, written apart from the design's own function
  function automatic longint unsigned expected_address(longint unsigned line);
    longint unsigned offset;
    longint unsigned channel;
    longint unsigned channel_line;
    int unsigned shift;
    offset = line - BaseLine;
    shift = 2 + int'(csr.interleave);
    channel = (offset >> shift) & 1;
    channel_line = ((offset >> (shift + 1)) << shift) + (offset % (64'd1 << shift));
    return (channel << 51) + (channel_line << 6);
  endfunction

  // Pool lines spread over several interleave blocks, two of them answered with errors
  longint unsigned pool[PoolLines];
  longint unsigned slverr_address;
  longint unsigned decerr_address;

  function automatic line_data_t initial_line(longint unsigned address);
    line_data_t value;
    for (int word = 0; word < WordsPerLine; word++) begin
      value[word*64+:64] = (address * 64'h9e37_79b9_7f4a_7c15) ^ (64'(word) << 56);
    end
    return value;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineBits / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // Memory behind the slaves, by AXI address
  typedef struct {
    line_data_t data;
    bit poison;
  } stored_t;
  stored_t memory[longint unsigned];

  function automatic stored_t memory_read(longint unsigned address);
    if (memory.exists(address)) return memory[address];
    return '{data: initial_line(address), poison: 1'b0};
  endfunction

  stored_t pending_value[longint unsigned];

  // Reference model, by line
  stored_t model[longint unsigned];

  // Writes taken by the port whose B has not yet reached it, by line
  int unsigned port_writes_open[longint unsigned];
  longint unsigned line_of_address[longint unsigned];
  longint unsigned last_take_cycle[Clients];
  mem_req_t directed[Clients][$];

  function automatic stored_t model_read(longint unsigned line);
    if (model.exists(line)) return model[line];
    return '{data: initial_line(expected_address(line)), poison: 1'b0};
  endfunction

  function automatic bit is_error_line(longint unsigned line);
    longint unsigned address = expected_address(line);
    return (address == slverr_address) || (address == decerr_address);
  endfunction

  // Outstanding reads, with every value they may return
  typedef struct {
    longint unsigned line;
    stored_t allowed[$];
  } read_expect_t;
  read_expect_t reads[int unsigned];
  longint unsigned write_line[int unsigned];
  int unsigned writes_outstanding[longint unsigned];
  int unsigned next_tag[Clients];
  int unsigned reads_taken = 0;
  int unsigned writes_taken = 0;
  int unsigned reads_answered = 0;
  int unsigned reads_dropped = 0;
  int unsigned writes_dropped = 0;
  int unsigned error_writes_dropped = 0;
  int unsigned writes_answered = 0;
  int unsigned error_writes_taken = 0;
  int unsigned error_events = 0;
  int unsigned same_line_waits = 0;

  function automatic int unsigned key(int unsigned client, int unsigned tag);
    return client * 1024 + tag;
  endfunction

  // Build a client request over the pool
  function automatic mem_req_t make_request(int unsigned client);
    mem_req_t request;
    longint unsigned line;
    request = '0;
    line = pool[$urandom_range(pool_lines - 1)];
    request.addr = line_addr_t'(line);
    request.write = ($urandom_range(99) < write_pct);
    if (client == HostRead) request.write = 1'b0;
    if (client == HostWrite) request.write = 1'b1;
    request.tag = mem_client_tag_t'(next_tag[client]);
    next_tag[client] = (next_tag[client] + 1) % 1024;
    if (request.write) begin
      request.data = random_line();
      case ($urandom_range(3))
        0: request.mask = '1;
        1: request.mask = line_mask_t'({$urandom, $urandom});
        2: request.mask = line_mask_t'(64'h0000_0000_ffff_ffff) << (32 * $urandom_range(1));
        default: request.mask = line_mask_t'(64'h1) << $urandom_range(63);
      endcase
      request.poison = ($urandom_range(15) == 0);
    end
    return request;
  endfunction

  // Record a taken request in the model
  function automatic void take_request(int unsigned client, mem_req_t request);
    longint unsigned line = longint'(request.addr);
    int unsigned k = key(client, int'(request.tag));
    last_take_cycle[client] = cycle;
    if (!port_writes_open.exists(line)) port_writes_open[line] = 0;
    check(port_writes_open[line] == 0, $sformatf(
          "client %0d %s of line %h taken while an earlier write has no B", client,
          request.write ? "write" : "read", line));
    line_of_address[expected_address(line)] = line;
    if (request.write) port_writes_open[line]++;
    if (request.write) begin
      writes_taken++;
      write_line[k] = line;
      if (!writes_outstanding.exists(line)) writes_outstanding[line] = 0;
      writes_outstanding[line]++;
      if (is_error_line(line)) begin
        error_writes_taken++;
        return;
      end
      begin
        stored_t value = model_read(line);
        for (int b = 0; b < LineBytes; b++) begin
          if (request.mask[b]) value.data[b*8+:8] = request.data[b*8+:8];
        end
        // Poison of a partial write covers the whole line it lands in
        value.poison = (request.mask == '1) ? request.poison : (value.poison | request.poison);
        model[line] = value;
        foreach (reads[other]) begin
          if (reads[other].line == line) reads[other].allowed.push_back(value);
        end
      end
    end else begin
      reads_taken++;
      reads[k] = '{line: line, allowed: '{model_read(line)}};
    end
  endfunction

  // Check a read response against the allowed values
  function automatic void check_read(int unsigned client, mem_rd_rsp_t rsp);
    int unsigned k = key(client, int'(rsp.tag));
    bit matched = 1'b0;
    check(reads.exists(k), $sformatf("read response to client %0d tag %0d not requested", client,
                                     rsp.tag));
    if (!reads.exists(k)) return;
    reads_answered++;
    if (is_error_line(reads[k].line)) begin
      check(rsp.error, $sformatf("read of line %h must report an error", reads[k].line));
    end else begin
      check(!rsp.error, $sformatf("read of line %h reports an error", reads[k].line));
      foreach (reads[k].allowed[index]) begin
        if (reads[k].allowed[index].data == rsp.data &&
            reads[k].allowed[index].poison == rsp.poison) begin
          matched = 1'b1;
        end
      end
      check(matched, $sformatf("read of line %h by client %0d returns a value no write left there",
                               reads[k].line, client));
    end
    reads.delete(k);
  endfunction

  function automatic void check_write(int unsigned client, mem_wr_rsp_t rsp);
    int unsigned k = key(client, int'(rsp.tag));
    check(write_line.exists(k), $sformatf("write response to client %0d tag %0d not requested",
                                          client, rsp.tag));
    if (!write_line.exists(k)) return;
    writes_answered++;
    check(rsp.error == is_error_line(write_line[k]), $sformatf(
          "write of line %h error %0d", write_line[k], rsp.error));
    writes_outstanding[write_line[k]]--;
    write_line.delete(k);
  endfunction

  // Client drivers and response sinks
  always @(posedge clk) begin
    if (rst_n) begin
      // Responses leave first, so a read answered in this cycle no longer takes writes
      for (int client = 0; client < CacheClients; client++) begin
        if (cache_rd_rsp_valid[client] && cache_rd_rsp_ready[client]) begin
          check_read(client, cache_rd_rsp);
        end
        if (cache_wr_rsp_valid[client] && cache_wr_rsp_ready[client]) begin
          check_write(client, cache_wr_rsp);
        end
        cache_rd_rsp_ready[client] <= ($urandom_range(99) < rsp_ready_pct);
        cache_wr_rsp_ready[client] <= ($urandom_range(99) < rsp_ready_pct);
      end
      for (int client = 0; client < HostClients; client++) begin
        if (host_rd_rsp_valid[client] && host_rd_rsp_ready[client]) begin
          check(client == MemClientHostRead, "read response to the host-path write client");
          check_read(CacheClients + client, host_rd_rsp);
        end
        if (host_wr_rsp_valid[client] && host_wr_rsp_ready[client]) begin
          check(client == MemClientHostWrite, "write response to the host-path read client");
          check_write(CacheClients + client, host_wr_rsp);
        end
        host_rd_rsp_ready[client] <= ($urandom_range(99) < rsp_ready_pct);
        host_wr_rsp_ready[client] <= ($urandom_range(99) < rsp_ready_pct);
      end

      // Take requests, the cache path first
      for (int client = 0; client < Clients; client++) begin
        bit valid;
        bit ready;
        mem_req_t request;
        if (client < CacheClients) begin
          valid = cache_req_valid[client];
          ready = cache_req_ready[client];
          request = cache_req[client];
        end else begin
          valid = host_req_valid[client-CacheClients];
          ready = host_req_ready[client-CacheClients];
          request = host_req[client-CacheClients];
        end
        if (valid && !ready && writes_outstanding.exists(longint'(request.addr)) &&
            writes_outstanding[longint'(request.addr)] != 0) begin
          same_line_waits++;
        end
        if (valid && ready) begin
          take_request(client, request);
        end
        if (!valid || ready) begin
          bit next_valid;
          mem_req_t next_request;
          if (directed[client].size() > 0) begin
            next_valid = 1'b1;
            next_request = directed[client].pop_front();
          end else begin
            next_valid = client_on[client] && (requests_left > 0) &&
                ($urandom_range(99) < request_pct);
            next_request = next_valid ? make_request(client) : '0;
            if (next_valid) requests_left--;
          end
          if (client < CacheClients) begin
            cache_req_valid[client] <= next_valid;
            cache_req[client] <= next_request;
          end else begin
            host_req_valid[client-CacheClients] <= next_valid;
            host_req[client-CacheClients] <= next_request;
          end
        end
      end
    end
  end

  // Error events
  always @(posedge clk) begin
    if (rst_n) begin
      if (cache_err_valid) begin
        error_events++;
        check(cache_err.cls == ErrMemory && is_error_line(longint'(cache_err.addr)),
              $sformatf("cache-path error event for line %h", cache_err.addr));
      end
      if (host_err_valid) begin
        error_events++;
        check(host_err.cls == ErrMemory && is_error_line(longint'(host_err.addr)),
              $sformatf("host-path error event for line %h", host_err.addr));
      end
    end
  end

  // AXI slaves with random latency, reordering across IDs and interleaved beats
  typedef struct {
    int unsigned id;
    longint unsigned address;
    longint unsigned due;
    int unsigned beat;
    stored_t value;
    bit sampled;
  } read_burst_t;

  typedef struct {
    int unsigned id;
    longint unsigned address;
    bit poison;
  } write_addr_t;

  typedef struct {
    line_data_t data;
    line_mask_t mask;
    bit poison;
  } write_data_t;

  typedef struct {
    int unsigned id;
    longint unsigned due;
    longint unsigned address;
  } write_done_t;

  read_burst_t read_bursts[2][$];
  write_addr_t write_addrs[2][$];
  write_data_t write_lines[2][$];
  write_done_t write_dones[2][$];
  write_data_t beat_collect[2];
  int unsigned beat_count[2];
  int unsigned reads_out[2];
  int unsigned writes_out[2];
  int unsigned max_reads_out[2];
  int unsigned max_writes_total = 0;
  bit read_id_busy[2][256];
  bit write_id_busy[2][256];
  longint unsigned write_address_of_id[2][256];

  function automatic logic [1:0] response_code(longint unsigned address);
    if (address == slverr_address) return RespSlvErr;
    if (address == decerr_address) return RespDecErr;
    return RespOkay;
  endfunction

  function automatic bit oldest_of_id(int m, int index, bit is_read);
    if (is_read) begin
      for (int other = 0; other < index; other++) begin
        if (read_bursts[m][other].id == read_bursts[m][index].id) return 1'b0;
      end
    end else begin
      for (int other = 0; other < index; other++) begin
        if (write_dones[m][other].id == write_dones[m][index].id) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  int current_read[2] = '{-1, -1};

  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < 2; m++) begin
        // Read address
        if (arvalid[m] && arready[m]) begin
          check(araddr[m][5:0] == 0 && arlen[m] == 8'(Beats - 1) && arsize[m] == 3'($clog2(MemStrb))
                && arburst[m] == 2'b01, $sformatf("AR shape on master %0d", m));
          check(!read_id_busy[m][arid[m]], $sformatf("ARID %0d reused on master %0d", arid[m], m));
          read_id_busy[m][arid[m]] = 1'b1;
          read_bursts[m].push_back('{id: int'(arid[m]), address: araddr[m],
                                     due: cycle + $urandom_range(latency_max, latency_min),
                                     beat: 0, value: '{data: '0, poison: 1'b0}, sampled: 1'b0});
          reads_out[m]++;
          if (reads_out[m] > max_reads_out[m]) max_reads_out[m] = reads_out[m];
        end
        arready[m] <= !hold_ar[m] && ($urandom_range(99) < ready_pct);

        // Write address
        if (awvalid[m] && awready[m]) begin
          check(awaddr[m][5:0] == 0 && awlen[m] == 8'(Beats - 1) && awsize[m] == 3'($clog2(MemStrb))
                && awburst[m] == 2'b01, $sformatf("AW shape on master %0d", m));
          check(!write_id_busy[m][awid[m]], $sformatf("AWID %0d reused on master %0d", awid[m], m));
          write_id_busy[m][awid[m]] = 1'b1;
          write_address_of_id[m][awid[m]] = awaddr[m];
          write_addrs[m].push_back('{id: int'(awid[m]), address: awaddr[m], poison: awuser[m]});
          writes_out[m]++;
          if (writes_out[0] + writes_out[1] > max_writes_total) begin
            max_writes_total = writes_out[0] + writes_out[1];
          end
        end
        awready[m] <= !hold_aw[m] && ($urandom_range(99) < ready_pct);

        // Write data
        if (wvalid[m] && wready[m]) begin
          beat_collect[m].data[beat_count[m]*MemData+:MemData] = wdata[m];
          beat_collect[m].mask[beat_count[m]*MemStrb+:MemStrb] = wstrb[m];
          beat_collect[m].poison = wuser[m];
          check(wlast[m] == (beat_count[m] == Beats - 1), $sformatf("WLAST on master %0d", m));
          if (beat_count[m] == Beats - 1) begin
            write_lines[m].push_back(beat_collect[m]);
            beat_count[m] = 0;
          end else begin
            beat_count[m]++;
          end
        end
        wready[m] <= ($urandom_range(99) < ready_pct);

        // Pair address and data, and schedule the write
        while (write_addrs[m].size() > 0 && write_lines[m].size() > 0) begin
          write_addr_t address;
          write_data_t line;
          address = write_addrs[m].pop_front();
          line = write_lines[m].pop_front();
          check(address.poison == line.poison, $sformatf("AWUSER and WUSER differ on master %0d", m));
          if (response_code(address.address) == RespOkay) begin
            stored_t value;
            value = memory_read(address.address);
            for (int b = 0; b < LineBytes; b++) begin
              if (line.mask[b]) value.data[b*8+:8] = line.data[b*8+:8];
            end
            value.poison = (line.mask == '1) ? line.poison : (value.poison | line.poison);
            // The write lands at its B, so a read sampled before it sees the old line
            write_dones[m].push_back('{id: address.id, address: address.address,
                                       due: cycle + $urandom_range(latency_max, latency_min)});
            pending_value[address.address] = value;
          end else begin
            write_dones[m].push_back('{id: address.id, address: address.address,
                                       due: cycle + $urandom_range(latency_max, latency_min)});
          end
        end

        // Write response
        if (bvalid[m] && bready[m]) begin
          bvalid[m] <= 1'b0;
          if (line_of_address.exists(write_address_of_id[m][bid[m]])) begin
            port_writes_open[line_of_address[write_address_of_id[m][bid[m]]]]--;
          end
          write_id_busy[m][bid[m]] = 1'b0;
          writes_out[m]--;
        end
        if (!bvalid[m] || bready[m]) begin
          bit sent;
          sent = 1'b0;
          for (int index = 0; index < write_dones[m].size() && !sent; index++) begin
            if (write_dones[m][index].due <= cycle && oldest_of_id(m, index, 1'b0) &&
                $urandom_range(3) != 0) begin
              write_done_t done;
              done = write_dones[m][index];
              if (pending_value.exists(done.address)) begin
                memory[done.address] = pending_value[done.address];
                pending_value.delete(done.address);
              end
              bvalid[m] <= 1'b1;
              bid[m] <= 8'(done.id);
              bresp[m] <= response_code(done.address);
              write_dones[m].delete(index);
              sent = 1'b1;
            end
          end
        end

        // Read data, one beat a cycle from any due burst
        if (rvalid[m] && rready[m]) begin
          rvalid[m] <= 1'b0;
          if (rlast[m]) begin
            read_id_busy[m][rid[m]] = 1'b0;
            reads_out[m]--;
          end
        end
        if (!rvalid[m] || rready[m]) begin
          bit sent;
          sent = 1'b0;
          for (int index = 0; index < read_bursts[m].size() && !sent; index++) begin
            if (read_bursts[m][index].due <= cycle && oldest_of_id(m, index, 1'b1) &&
                $urandom_range(2) != 0) begin
              if (!read_bursts[m][index].sampled) begin
                read_bursts[m][index].value = memory_read(read_bursts[m][index].address);
                read_bursts[m][index].sampled = 1'b1;
              end
              rvalid[m] <= 1'b1;
              rid[m] <= 8'(read_bursts[m][index].id);
              rdata[m] <= read_bursts[m][index].value.data[read_bursts[m][index].beat*MemData+:MemData];
              rresp[m] <= response_code(read_bursts[m][index].address);
              ruser[m] <= read_bursts[m][index].value.poison;
              rlast[m] <= (read_bursts[m][index].beat == Beats - 1);
              if (read_bursts[m][index].beat == Beats - 1) begin
                read_bursts[m].delete(index);
              end else begin
                read_bursts[m][index].beat++;
              end
              sent = 1'b1;
            end
          end
        end
      end
    end
  end

  function automatic bit directed_pending();
    for (int client = 0; client < Clients; client++) begin
      if (directed[client].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Wait until every request has been answered
  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while ((requests_left != 0 || reads.num() != 0 || write_line.num() != 0 ||
            directed_pending() ||
            cache_req_valid != '0 || host_req_valid != '0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("drain: %0d reads and %0d writes still unanswered",
                                    reads.num(), write_line.num()));
  endtask

  task automatic run_phase(string name, int unsigned count);
    progress($sformatf("%s: %0d requests", name, count));
    requests_left = count;
    drain(200000);
  endtask

  // Compare the memory with the model
  task automatic check_image();
    int unsigned lines = 0;
    foreach (model[line]) begin
      stored_t stored = memory_read(expected_address(line));
      check(stored.data == model[line].data && stored.poison == model[line].poison,
            $sformatf("memory image of line %h at %h", line, expected_address(line)));
      lines++;
    end
    progress($sformatf("image: %0d lines compared", lines));
  endtask

  // Directed: a write held up at B, then a read of its line on the other master
  task automatic ordering_directed();
    mem_req_t request;
    int unsigned waits_before;
    progress("ordering: cache-path write, then host-path read of the line");
    latency_min = 200;
    latency_max = 200;
    waits_before = same_line_waits;
    request = '0;
    request.write = 1'b1;
    request.addr = line_addr_t'(pool[5]);
    request.tag = 10'd900;
    request.mask = '1;
    request.data = random_line();
    directed[MemClientEvict].push_back(request);
    repeat (20) @(posedge clk);
    request = '0;
    request.addr = line_addr_t'(pool[5]);
    request.tag = 10'd901;
    directed[HostRead].push_back(request);
    drain(5000);
    check(same_line_waits - waits_before > 100, $sformatf(
          "host-path read waited %0d cycles for the write's B", same_line_waits - waits_before));
  endtask

  // Directed: both masters present the same line in one cycle
  task automatic same_cycle_directed();
    mem_req_t write_request;
    mem_req_t read_request;
    progress("ordering: same-cycle host-path write and cache-path read of one line");
    latency_min = 30;
    latency_max = 30;
    write_request = '0;
    write_request.write = 1'b1;
    write_request.addr = line_addr_t'(pool[7]);
    write_request.tag = 10'd910;
    write_request.mask = '1;
    write_request.data = random_line();
    read_request = '0;
    read_request.addr = line_addr_t'(pool[7]);
    read_request.tag = 10'd911;
    directed[HostWrite].push_back(write_request);
    directed[MemClientMshr].push_back(read_request);
    drain(5000);
    check(last_take_cycle[HostWrite] > last_take_cycle[MemClientMshr],
          "same cycle: the cache path goes first");
  endtask

  // Build a whole-line directed request
  function automatic mem_req_t line_request(bit write, longint unsigned line, int unsigned tag);
    mem_req_t request;
    request = '0;
    request.write = write;
    request.addr = line_addr_t'(line);
    request.tag = mem_client_tag_t'(tag);
    if (write) begin
      request.mask = '1;
      request.data = random_line();
    end
    return request;
  endfunction

  // Directed: the host path's read and write clients present one line in
  // one cycle, and the write goes first
  task automatic host_same_cycle_directed();
    int unsigned waits_before;
    progress("ordering: same-cycle host-path write and host-path read of one line");
    latency_min = 60;
    latency_max = 60;
    waits_before = same_line_waits;
    for (int round = 0; round < 4; round++) begin
      directed[HostWrite].push_back(line_request(1'b1, pool[9+round], 920 + round));
      directed[HostRead].push_back(line_request(1'b0, pool[9+round], 930 + round));
      drain(5000);
      check(last_take_cycle[HostRead] > last_take_cycle[HostWrite], $sformatf(
            "same cycle on the host path: the write goes first (round %0d)", round));
    end
    check(same_line_waits - waits_before >= 4 * 40, $sformatf(
          "host-path reads waited %0d cycles for the writes' B", same_line_waits - waits_before));
  endtask

  // Directed: the host-path memory holds AR or AW, and the other kind of
  // request must still be taken and answered
  task automatic host_kind_held_directed(bit hold_reads);
    int unsigned held_client;
    int unsigned free_client;
    int unsigned answered_before;
    int unsigned waited;
    progress($sformatf("independence: host-path memory holds %s, %s go on",
                       hold_reads ? "AR" : "AW", hold_reads ? "writes" : "reads"));
    latency_min = 2;
    latency_max = 20;
    ready_pct = 100;
    rsp_ready_pct = 100;
    held_client = hold_reads ? HostRead : HostWrite;
    free_client = hold_reads ? HostWrite : HostRead;
    hold_ar[1] = hold_reads;
    hold_aw[1] = !hold_reads;
    // More held requests than the master can queue, on lines of their own
    for (int index = 0; index < 8; index++) begin
      directed[held_client].push_back(line_request(!hold_reads, BaseLine + 3000 + index,
                                                   940 + index));
    end
    repeat (20) @(posedge clk);
    answered_before = hold_reads ? writes_answered : reads_answered;
    for (int index = 0; index < 64; index++) begin
      directed[free_client].push_back(line_request(hold_reads, BaseLine + 4000 + index, index));
    end
    waited = 0;
    while ((directed[free_client].size() != 0 ||
            (hold_reads ? writes_answered : reads_answered) - answered_before < 64) &&
           waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check((hold_reads ? writes_answered : reads_answered) - answered_before == 64, $sformatf(
          "%0d of 64 host-path %s answered while memory held %s",
          (hold_reads ? writes_answered : reads_answered) - answered_before,
          hold_reads ? "writes" : "reads", hold_reads ? "AR" : "AW"));
    check(directed[held_client].size() != 0, "the held kind was still waiting");
    hold_ar[1] = 1'b0;
    hold_aw[1] = 1'b0;
    drain(5000);
  endtask

  // Fill every read slot and every write slot
  task automatic limits_directed();
    progress("limits: long memory latency, distinct lines");
    latency_min = 600;
    latency_max = 700;
    ready_pct = 100;
    rsp_ready_pct = 100;
    request_pct = 100;
    pool_lines = PoolLines;
    write_pct = 0;
    for (int client = 0; client < Clients; client++) client_on[client] = (client == MemClientMshr);
    max_reads_out = '{0, 0};
    run_phase("limits: reads", CacheReadSlots + 8);
    check(max_reads_out[0] == CacheReadSlots, $sformatf(
          "cache path reached %0d reads outstanding, expected %0d", max_reads_out[0],
          CacheReadSlots));
    write_pct = 100;
    max_writes_total = 0;
    for (int client = 0; client < Clients; client++) begin
      client_on[client] = (client == MemClientEvict) || (client == HostWrite);
    end
    // Distinct lines only, so no write waits for another
    pool_lines = 1;
    for (int index = 0; index < WriteSlots + 4; index++) begin
      pool[0] = BaseLine + 64'd1000 + 64'(index);
      requests_left = 1;
      while (requests_left != 0) @(posedge clk);
    end
    drain(20000);
    check(max_writes_total == WriteSlots, $sformatf(
          "masters reached %0d writes outstanding, expected %0d", max_writes_total, WriteSlots));
    pool_lines = PoolLines;
    build_pool();
  endtask

  function automatic void build_pool();
    for (int index = 0; index < PoolLines; index++) begin
      pool[index] = BaseLine + 64'(index * 3) + ((index % 4 == 0) ? 64'(index * 1024) : 0);
    end
  endfunction

  // Core reset in mid-traffic, with the memory slaves reset too
  task automatic core_reset_phase();
    progress("core reset: in mid-traffic, with the slaves reset");
    latency_min = 2;
    latency_max = 40;
    ready_pct = 70;
    rsp_ready_pct = 80;
    request_pct = 40;
    write_pct = 50;
    pool_lines = PoolLines;
    for (int client = 0; client < Clients; client++) client_on[client] = 1'b1;
    requests_left = 2000;
    repeat (400) @(posedge clk);
    check(reads.num() + write_line.num() > 0, "requests are outstanding when the reset comes");
    rst_n <= 1'b0;
    @(posedge clk);
    requests_left = 0;
    for (int client = 0; client < Clients; client++) directed[client].delete();
    reads_dropped += reads.num();
    writes_dropped += write_line.num();
    foreach (write_line[k]) begin
      if (is_error_line(write_line[k])) error_writes_dropped++;
    end
    reads.delete();
    write_line.delete();
    writes_outstanding.delete();
    port_writes_open.delete();
    pending_value.delete();
    model.delete();
    memory.delete();
    for (int m = 0; m < 2; m++) begin
      read_bursts[m].delete();
      write_addrs[m].delete();
      write_lines[m].delete();
      write_dones[m].delete();
      beat_count[m] = 0;
      reads_out[m] = 0;
      writes_out[m] = 0;
      for (int id = 0; id < 256; id++) begin
        read_id_busy[m][id] = 1'b0;
        write_id_busy[m][id] = 1'b0;
      end
    end
    cache_req_valid <= '0;
    host_req_valid <= '0;
    rvalid <= '0;
    bvalid <= '0;
    repeat (4) @(posedge clk);
    // Present requests from the first cycle out of reset
    request_pct = 100;
    requests_left = 1500;
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    request_pct = 40;
    drain(200000);
    check_image();
  endtask

  // Sequence of phases
  initial begin
    build_pool();
    for (int client = 0; client < Clients; client++) begin
      client_on[client] = 1'b1;
      next_tag[client] = 0;
    end
    csr.dm_base = line_addr_t'(BaseLine);
    csr.dm_size = 20'd64;
    csr.interleave = 4'd0;
    csr.granule = 3'd0;
    slverr_address = expected_address(pool[3]);
    decerr_address = expected_address(pool[11]);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    progress($sformatf("memory data %0d bits, %0d beats a line, %0d write slots", MemData, Beats,
                       WriteSlots));

    ordering_directed();
    same_cycle_directed();
    host_same_cycle_directed();
    host_kind_held_directed(1'b0);
    host_kind_held_directed(1'b1);

    latency_min = 2;
    latency_max = 40;
    run_phase("random: both masters, interleave 256 B", 3000);
    check_image();

    for (int interleave = 1; interleave < 16; interleave += 5) begin
      csr.interleave = 4'(interleave);
      slverr_address = expected_address(pool[3]);
      decerr_address = expected_address(pool[11]);
      latency_min = 1;
      latency_max = 120;
      ready_pct = 50;
      rsp_ready_pct = 50;
      model.delete();
      memory.delete();
      run_phase($sformatf("random: interleave %0d B, heavy backpressure", 256 << interleave),
                2000);
      check_image();
    end

    csr.interleave = 4'd3;
    slverr_address = expected_address(pool[3]);
    decerr_address = expected_address(pool[11]);
    model.delete();
    memory.delete();
    pool_lines = 4;
    ready_pct = 90;
    rsp_ready_pct = 90;
    latency_min = 1;
    latency_max = 60;
    run_phase("random: four hot lines, same-line ordering", 3000);
    check_image();

    limits_directed();
    check_image();

    core_reset_phase();

    check(same_line_waits > 0, "some request waited for a write of its line");
    check(error_events + error_writes_dropped >= error_writes_taken &&
          error_events <= error_writes_taken, $sformatf(
          "%0d error events for %0d writes to error lines", error_events, error_writes_taken));
    check(reads_answered + reads_dropped == reads_taken &&
          writes_answered + writes_dropped == writes_taken, $sformatf(
          "%0d of %0d reads and %0d of %0d writes answered", reads_answered, reads_taken,
          writes_answered, writes_taken));
    progress($sformatf("%0d reads, %0d writes, %0d same-line waits, %0d error events", reads_taken,
                       writes_taken, same_line_waits, error_events));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "memory port unit test failed");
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
