// Accelerator port unit testbench


module tb_au_axi_port;
  import au_pkg::*;

  localparam au_cfg_t Cfg = AuCfgDefault;
  localparam int DataWidth = Cfg.PortDataWidth;
  localparam int BeatBytes = DataWidth / 8;
  localparam int MaxSize = $clog2(BeatBytes);
  localparam int Sources = 3;
  localparam longint Base = 64'h0000_0012_3400_0000;
  localparam int RegionBytes = 65536;
  localparam int Pages = RegionBytes / 4096;
  localparam longint DecErrBit = 64'h0080_0000_0000_0000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #5 clk = ~clk;

  // DUT signals
  logic awvalid, awready, awlock;
  logic [7:0] awid, awlen;
  logic [63:0] awaddr;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic wvalid, wready, wlast;
  logic [DataWidth-1:0] wdata;
  logic [BeatBytes-1:0] wstrb;
  logic bvalid, bready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic arvalid, arready, arlock;
  logic [7:0] arid, arlen;
  logic [63:0] araddr;
  logic [2:0] arsize, arprot;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic rvalid, rready, rlast;
  logic [7:0] rid;
  logic [DataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic op_valid, op_ready;
  line_op_t op;
  logic pipe_read, mshr_read, mshr_ready;
  slot_t pipe_slot, mshr_slot;
  line_data_t pipe_data, mshr_data;
  line_mask_t pipe_mask, mshr_mask;
  logic return_valid;
  read_return_t return_line;
  logic [Sources-1:0] done_valid;
  write_done_t [Sources-1:0] done;

  au_axi_port #(
      .Cfg      (Cfg),
      .PortIndex(0)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .init_done_i        (init_done),
      .s_axi_awvalid_i    (awvalid),
      .s_axi_awready_o    (awready),
      .s_axi_awid_i       (awid),
      .s_axi_awaddr_i     (awaddr),
      .s_axi_awlen_i      (awlen),
      .s_axi_awsize_i     (awsize),
      .s_axi_awburst_i    (awburst),
      .s_axi_awlock_i     (awlock),
      .s_axi_awcache_i    (awcache),
      .s_axi_awprot_i     (awprot),
      .s_axi_wvalid_i     (wvalid),
      .s_axi_wready_o     (wready),
      .s_axi_wdata_i      (wdata),
      .s_axi_wstrb_i      (wstrb),
      .s_axi_wlast_i      (wlast),
      .s_axi_bvalid_o     (bvalid),
      .s_axi_bready_i     (bready),
      .s_axi_bid_o        (bid),
      .s_axi_bresp_o      (bresp),
      .s_axi_arvalid_i    (arvalid),
      .s_axi_arready_o    (arready),
      .s_axi_arid_i       (arid),
      .s_axi_araddr_i     (araddr),
      .s_axi_arlen_i      (arlen),
      .s_axi_arsize_i     (arsize),
      .s_axi_arburst_i    (arburst),
      .s_axi_arlock_i     (arlock),
      .s_axi_arcache_i    (arcache),
      .s_axi_arprot_i     (arprot),
      .s_axi_rvalid_o     (rvalid),
      .s_axi_rready_i     (rready),
      .s_axi_rid_o        (rid),
      .s_axi_rdata_o      (rdata),
      .s_axi_rresp_o      (rresp),
      .s_axi_rlast_o      (rlast),
      .op_valid_o         (op_valid),
      .op_ready_i         (op_ready),
      .op_o               (op),
      .pipe_wbuf_read_i   (pipe_read),
      .pipe_wbuf_slot_i   (pipe_slot),
      .pipe_wbuf_data_o   (pipe_data),
      .pipe_wbuf_mask_o   (pipe_mask),
      .mshr_wbuf_read_i   (mshr_read),
      .mshr_wbuf_ready_o  (mshr_ready),
      .mshr_wbuf_slot_i   (mshr_slot),
      .mshr_wbuf_data_o   (mshr_data),
      .mshr_wbuf_mask_o   (mshr_mask),
      .read_return_valid_i(return_valid),
      .read_return_i      (return_line),
      .write_done_valid_i (done_valid),
      .write_done_i       (done)
  );

  // Test state
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint last_progress = 0;
  longint unsigned rng = 64'h9e37_79b9_7f4a_7c15;

  // Random draws from a fixed-seed xorshift
  function automatic int unsigned draw(int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return int'(rng % longint'(range));
  endfunction

  function automatic bit chance(int percent);
    return draw(100) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  // Memory images: reference, and the one the back end writes
  logic [7:0] ref_mem[RegionBytes];
  logic [7:0] back_mem[RegionBytes];
  bit written[RegionBytes];
  int page_cache[Pages];
  bit page_is_read[Pages];
  int salt = 0;

  function automatic bit line_error(longint line, int kind);
    longint unsigned mix;
    mix = (longint'(line) * 64'h9e37_79b9) ^ longint'(salt * 977 + kind * 131);
    return ((mix >> 5) % 23) == 0;
  endfunction

  // AXI address of beat i, as the AXI specification defines it
  typedef struct {
    int id;
    longint addr;
    int len;
    int size;
    int burst;
    int cache;
    bit decerr;
    int beat;
    bit failed;
  } burst_t;

  function automatic longint beat_address(burst_t b, int i);
    longint bytes = longint'(1) << b.size;
    longint aligned = (b.addr / bytes) * bytes;
    longint total = bytes * (b.len + 1);
    longint lower, a;
    if (b.burst == 0) return b.addr;
    if (b.burst == 1) return (i == 0) ? b.addr : aligned + i * bytes;
    lower = (b.addr / total) * total;
    a = b.addr + i * bytes;
    if (a >= lower + total) a -= total;
    return a;
  endfunction

  function automatic int lane_low(burst_t b, int i);
    longint a = beat_address(b, i);
    return int'(a - (a / BeatBytes) * BeatBytes);
  endfunction

  function automatic int lane_high(burst_t b, int i);
    longint a = beat_address(b, i);
    longint bytes = longint'(1) << b.size;
    return int'((a / bytes) * bytes + bytes - 1 - (a / BeatBytes) * BeatBytes);
  endfunction

  function automatic policy_e expected_policy(int cache);
    if (cache[1] == 1'b0) return PolicyDirect;
    if (cache[3:2] != 2'b00) return PolicyWriteBack;
    return PolicyStreaming;
  endfunction

  // Draw a burst inside one page, never crossing 4 KiB
  function automatic burst_t make_burst(bit read_page);
    burst_t b;
    int page;
    longint offset, bytes;
    do page = draw(Pages); while (page_is_read[page] != read_page);
    b.id = chance(50) ? draw(4) : draw(256);
    b.size = draw(MaxSize + 1);
    bytes = longint'(1) << b.size;
    b.cache = page_cache[page];
    b.decerr = chance(4);
    b.beat = 0;
    b.failed = 0;
    case (draw(
        20
    ))
      0, 1, 2: begin
        b.burst = 0;
        b.len   = draw(12);
        offset  = draw(4096 - 64);
      end
      3, 4, 5, 6, 7: begin
        b.burst = 2;
        b.len   = (2 << draw(4)) - 1;
        offset  = (draw(4096) / (bytes * (b.len + 1))) * (bytes * (b.len + 1));
        offset += (draw(b.len + 1)) * bytes;
      end
      default: begin
        b.burst = 1;
        b.len   = chance(20) ? draw(256) : draw(16);
        offset  = draw(4096);
        if (((offset / bytes) * bytes + bytes * (b.len + 1)) > 4096) begin
          b.len = int'((4096 - (offset / bytes) * bytes) / bytes) - 1;
        end
      end
    endcase
    b.addr = Base + page * 4096 + offset;
    if (b.decerr) b.addr |= DecErrBit;
    return b;
  endfunction

  // Master queues
  burst_t ar_queue[$];
  burst_t aw_queue[$];
  typedef struct {
    logic [DataWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    bit last;
  } wbeat_t;
  wbeat_t w_queue[$];
  burst_t r_expect[int][$];
  burst_t b_expect[int][$];
  int r_outstanding = 0;
  int b_outstanding = 0;

  // Generate a write burst, apply it to the reference, queue its beats
  task automatic add_write(bit one_line = 0);
    burst_t b;
    bit clash;
    int tries = 0;
    do begin
      b = make_burst(0);
      if (one_line) begin
        b.decerr = 0;
        b.burst = 1;
        b.len = 0;
        b.size = MaxSize;
        b.addr = (b.addr & ~longint'(BeatBytes - 1)) & ~DecErrBit;
      end
      clash = 0;
      if (!b.decerr) begin
        for (int i = 0; i <= b.len; i++) begin
          longint a = beat_address(b, i);
          for (int lane = lane_low(b, i); lane <= lane_high(b, i); lane++) begin
            if (written[int'((a/BeatBytes)*BeatBytes+lane-Base)]) clash = 1;
          end
        end
      end
      tries++;
    end while (clash && tries < 10);
    if (clash) return;
    for (int i = 0; i <= b.len; i++) begin
      wbeat_t w;
      longint a = beat_address(b, i);
      for (int k = 0; k < DataWidth / 32; k++) w.data[k*32+:32] = draw(32'hffff_ffff);
      w.strb = '0;
      w.last = (i == b.len);
      for (int lane = lane_low(b, i); lane <= lane_high(b, i); lane++) begin
        w.strb[lane] = chance(85) ? 1'b1 : draw(2) == 0;
        if (!b.decerr) begin
          int index = int'((a / BeatBytes) * BeatBytes + lane - Base);
          if (b.burst != 0) written[index] = 1;
          if (w.strb[lane] && !line_error((Base + index) >> 6, 1)) begin
            ref_mem[index] = w.data[lane*8+:8];
          end
        end
      end
      w_queue.push_back(w);
    end
    // A FIXED burst owns its bytes only after all beats are applied
    if (b.burst == 0 && !b.decerr) begin
      for (int lane = lane_low(b, 0); lane <= lane_high(b, 0); lane++) begin
        written[int'((b.addr/BeatBytes)*BeatBytes+lane-Base)] = 1;
      end
    end
    aw_queue.push_back(b);
  endtask

  // Back end: operations accepted from the port
  typedef struct {
    line_op_t op;
    longint due;
    bit have_data;
    line_data_t data;
    line_mask_t mask;
    int serial;
  } pending_t;
  pending_t reads[$];
  pending_t writes[$];
  int write_serial = 0;
  int line_order[longint][$];
  int back_ready_percent = 75;
  int r_ready_percent = 80;
  int b_ready_percent = 80;
  int valid_percent = 70;

  // Previous-cycle write-buffer reads
  bit pipe_pending = 0;
  int pipe_pending_serial;
  int pipe_drive_serial;
  bit mshr_pending = 0;
  int mshr_pending_serial;
  int mshr_drive_serial;

  function automatic int find_write(int serial);
    foreach (writes[i]) if (writes[i].serial == serial) return i;
    return -1;
  endfunction

  task automatic capture(int serial, line_data_t data, line_mask_t mask);
    int i = find_write(serial);
    writes[i].have_data = 1;
    writes[i].data = data;
    writes[i].mask = mask;
    writes[i].due = cycle + draw(30);
    check(writes[i].op.full == (&mask), $sformatf("full flag of line %h", writes[i].op.addr));
  endtask

  // Latency probes
  longint ar_fire_cycle = -1;
  bit measure = 0;
  longint return_cycle = -1;
  bit measure_write = 0;
  longint done_cycle = -1;

  // One clock of the master, the checkers and the back end
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Address and data handshakes seen this edge
      if (arvalid && arready) begin
        automatic burst_t b = ar_queue.pop_front();
        r_expect[b.id].push_back(b);
        r_outstanding++;
        ar_fire_cycle = cycle;
        last_progress = cycle;
      end
      if (awvalid && awready) begin
        automatic burst_t b = aw_queue.pop_front();
        b_expect[b.id].push_back(b);
        b_outstanding++;
        last_progress = cycle;
      end
      if (wvalid && wready) begin
        void'(w_queue.pop_front());
        last_progress = cycle;
      end

      // Check R beats against the reference
      if (rvalid && rready) begin
        last_progress = cycle;
        if (measure) begin
          check(cycle - return_cycle == 1, $sformatf(
                "return to RVALID took %0d cycles", cycle - return_cycle));
        end
        if (r_expect[int'(rid)].size() == 0) begin
          check(0, $sformatf("R beat for idle ID %0d", rid));
        end else begin
          automatic burst_t b = r_expect[int'(rid)][0];
          automatic longint a = beat_address(b, b.beat);
          automatic longint row = (a / BeatBytes) * BeatBytes;
          automatic bit error_line = !b.decerr && line_error(a >> 6, 0);
          automatic logic [1:0] want = b.decerr ? 2'b11 : (error_line ? 2'b10 : 2'b00);
          automatic bit ok = (rresp == want) && (rlast == (b.beat == b.len));
          if (b.decerr) ok &= (rdata == '0);
          else if (!error_line) begin
            for (int lane = lane_low(b, b.beat); lane <= lane_high(b, b.beat); lane++) begin
              ok &= rdata[lane*8+:8] == ref_mem[int'(row+lane-Base)];
            end
          end
          if (!ok && !b.failed && !b.decerr && !error_line) begin
            for (int lane = lane_low(b, b.beat); lane <= lane_high(b, b.beat); lane++) begin
              if (rdata[lane*8+:8] != ref_mem[int'(row+lane-Base)]) begin
                $display("  lane %0d at %h: got %h want %h image %h", lane, row + lane,
                         rdata[lane*8+:8], ref_mem[int'(row+lane-Base)],
                         back_mem[int'(row+lane-Base)]);
                break;
              end
            end
          end
          if (!ok && !b.failed) begin
            $display("[%0d] R id %0d addr %h beat %0d/%0d size %0d burst %0d resp %0d want %0d",
                     cycle, b.id, b.addr, b.beat, b.len, b.size, b.burst, rresp, want);
          end
          b.failed |= !ok;
          b.beat++;
          if (b.beat > b.len) begin
            check(!b.failed, $sformatf("read burst id %0d addr %h", b.id, b.addr));
            void'(r_expect[int'(rid)].pop_front());
            r_outstanding--;
          end else begin
            r_expect[int'(rid)][0] = b;
          end
        end
      end

      // Check B responses against the reference
      if (bvalid && bready) begin
        last_progress = cycle;
        if (measure_write) begin
          check(cycle - done_cycle == 3, $sformatf(
                "completion to BVALID took %0d cycles", cycle - done_cycle));
        end
        if (b_expect[int'(bid)].size() == 0) begin
          check(0, $sformatf("B for idle ID %0d", bid));
        end else begin
          automatic burst_t b = b_expect[int'(bid)].pop_front();
          automatic logic [1:0] want = 2'b00;
          if (b.decerr) want = 2'b11;
          else begin
            for (int i = 0; i <= b.len; i++) begin
              if (line_error(beat_address(b, i) >> 6, 1)) want = 2'b10;
            end
          end
          check(bresp == want, $sformatf(
                "B id %0d addr %h resp %0d want %0d", b.id, b.addr, bresp, want));
          b_outstanding--;
        end
      end

      // Accept line operations
      if (op_valid && op_ready) begin
        automatic pending_t p;
        automatic longint   line_byte = longint'(op.addr) << 6;
        last_progress = cycle;
        if (measure) begin
          check(cycle - ar_fire_cycle == 1, $sformatf(
                "AR to operation took %0d cycles", cycle - ar_fire_cycle));
        end
        check((line_byte >= Base) && (line_byte < Base + RegionBytes) && (op.port == 0), $sformatf(
              "operation address %h", line_byte));
        check(op.policy == expected_policy(page_cache[int'((line_byte-Base)/4096)]), $sformatf(
              "policy of line %h", line_byte));
        p.op = op;
        p.have_data = 0;
        p.serial = write_serial++;
        if (op.write) begin
          p.due = cycle + 1 + draw(6);
          line_order[longint'(op.addr)].push_back(p.serial);
          writes.push_back(p);
        end else begin
          p.due = measure ? cycle + 3 : cycle + 1 + draw(40);
          reads.push_back(p);
        end
      end

      // Collect write-buffer data one cycle after each accepted read
      if (pipe_pending) capture(pipe_pending_serial, pipe_data, pipe_mask);
      if (mshr_pending) capture(mshr_pending_serial, mshr_data, mshr_mask);
      pipe_pending = pipe_read;
      pipe_pending_serial = pipe_drive_serial;
      mshr_pending = mshr_read && mshr_ready;
      mshr_pending_serial = mshr_drive_serial;
      if (pipe_read) check(!mshr_ready, "MSHR read not held off by a pipeline read");

      // Drive write-buffer reads
      pipe_read <= 0;
      mshr_read <= 0;
      begin
        automatic int pick_pipe = -1;
        automatic int pick_mshr = -1;
        foreach (writes[i]) begin
          if (!writes[i].have_data && writes[i].due <= cycle &&
              !(pipe_pending && writes[i].serial == pipe_pending_serial) &&
              !(mshr_pending && writes[i].serial == mshr_pending_serial) &&
              !(mshr_read && !mshr_ready && writes[i].op.slot == mshr_slot)) begin
            if (pick_pipe < 0 && chance(50)) pick_pipe = i;
            else if (pick_mshr < 0) pick_mshr = i;
          end
        end
        // Hold a refused MSHR read to its slot
        if (mshr_read && !mshr_ready) begin
          mshr_read <= 1;
          pick_mshr = -2;
        end
        if (pick_pipe >= 0) begin
          pipe_read <= 1;
          pipe_slot <= writes[pick_pipe].op.slot;
          pipe_drive_serial = writes[pick_pipe].serial;
        end
        if (pick_mshr >= 0) begin
          mshr_read <= 1;
          mshr_slot <= writes[pick_mshr].op.slot;
          mshr_drive_serial = writes[pick_mshr].serial;
        end
      end

      // Complete writes in per-line order, up to three a cycle
      done_valid <= '0;
      begin
        automatic int count = 0;
        automatic int index = 0;
        while (index < writes.size() && count < Sources) begin
          automatic pending_t p = writes[index];
          automatic longint   key = longint'(p.op.addr);
          if (p.have_data && p.due <= cycle && line_order[key][0] == p.serial && chance(60)) begin
            automatic bit error = line_error(key, 1);
            if (!error) begin
              for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
                if (p.mask[byte_index]) begin
                  back_mem[int'((key<<6)+byte_index-Base)] = p.data[byte_index*8+:8];
                end
              end
            end
            done_valid[count] <= 1;
            done_cycle = cycle + 1;
            done[count].port  <= '0;
            done[count].slot  <= p.op.slot;
            done[count].error <= error;
            void'(line_order[key].pop_front());
            writes.delete(index);
            count++;
          end else begin
            index++;
          end
        end
      end

      // Return one due read line, picked at random; the payload is noise while valid is low
      return_valid <= 0;
      return_line.slot <= slot_t'($urandom);
      return_line.error <= 1'($urandom);
      for (int word = 0; word < LineBits / 32; word++) begin
        return_line.data[word*32+:32] <= $urandom;
      end
      begin
        automatic int due[$];
        foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
        if (due.size() > 0 && (measure || chance(80))) begin
          automatic int i = due[draw(due.size())];
          automatic longint key = longint'(reads[i].op.addr);
          return_valid <= 1;
          return_line.port <= '0;
          return_line.slot <= reads[i].op.slot;
          return_line.error <= line_error(key, 0);
          for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
            return_line.data[byte_index*8+:8] <= back_mem[int'((key<<6)+byte_index-Base)];
          end
          reads.delete(i);
          return_cycle = cycle + 1;
        end
      end

      // Drive the master channels
      if (!arvalid || arready) begin
        arvalid <= 0;
        if (ar_queue.size() > 0 && chance(valid_percent)) begin
          automatic burst_t b = ar_queue[0];
          arvalid <= 1;
          arid <= 8'(b.id);
          araddr <= b.addr;
          arlen <= 8'(b.len);
          arsize <= 3'(b.size);
          arburst <= 2'(b.burst);
          arcache <= 4'(b.cache);
          arlock <= draw(8) == 0;
          arprot <= 3'(draw(8));
        end
      end
      if (!awvalid || awready) begin
        awvalid <= 0;
        if (aw_queue.size() > 0 && chance(valid_percent)) begin
          automatic burst_t b = aw_queue[0];
          awvalid <= 1;
          awid <= 8'(b.id);
          awaddr <= b.addr;
          awlen <= 8'(b.len);
          awsize <= 3'(b.size);
          awburst <= 2'(b.burst);
          awcache <= 4'(b.cache);
          awlock <= draw(8) == 0;
          awprot <= 3'(draw(8));
        end
      end
      if (!wvalid || wready) begin
        wvalid <= 0;
        if (w_queue.size() > 0 && chance(valid_percent)) begin
          wvalid <= 1;
          wdata  <= w_queue[0].data;
          wstrb  <= w_queue[0].strb;
          wlast  <= w_queue[0].last;
        end
      end
      rready   <= chance(r_ready_percent);
      bready   <= chance(b_ready_percent);
      op_ready <= chance(back_ready_percent);
    end
  end

  // Wait until every burst has answered and the back end is empty
  task automatic drain(string name);
    longint start = cycle;
    while (ar_queue.size() > 0 || aw_queue.size() > 0 || w_queue.size() > 0 ||
           r_outstanding > 0 || b_outstanding > 0 || reads.size() > 0 || writes.size() > 0) begin
      @(posedge clk);
      if (cycle - last_progress > 5000) begin
        check(0, $sformatf(
              "%s: no progress for 5000 cycles (R %0d, B %0d, AR %0d, W %0d)",
              name,
              r_outstanding,
              b_outstanding,
              ar_queue.size(),
              w_queue.size()
              ));
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
    $display("[%0d] %s done in %0d cycles: %0d passed, %0d failed", cycle, name, cycle - start,
             passed, failed);
  endtask

  // Split the pages into read and write sets for one phase
  task automatic new_phase();
    for (int page = 0; page < Pages; page++) begin
      page_is_read[page] = (page < Pages / 2);
      page_cache[page]   = draw(16);
    end
    for (int page = 0; page < Pages; page++) begin
      int other = draw(Pages);
      bit keep = page_is_read[page];
      page_is_read[page]  = page_is_read[other];
      page_is_read[other] = keep;
    end
    for (int index = 0; index < RegionBytes; index++) written[index] = 0;
    salt++;
  endtask

  initial begin
    automatic int unsigned seed = 1;
    automatic int phases = 24;
    if ($value$plusargs("seed=%d", seed)) rng ^= longint'(seed) * 64'h2545_f491_4f6c_dd1d;
    void'($value$plusargs("phases=%d", phases));
    $display("tb_au_axi_port: %0d-bit port, %0d reorder slots, %0d write slots, seed %0d",
             DataWidth, Cfg.RobSlots, Cfg.WbufSlots, seed);

    // Idle master and back end
    {awvalid, wvalid, arvalid, bready, rready, op_ready} = '0;
    {pipe_read, mshr_read, return_valid} = '0;
    done_valid = '0;
    for (int index = 0; index < RegionBytes; index++) begin
      ref_mem[index]  = 8'(draw(256));
      back_mem[index] = ref_mem[index];
    end

    // Reset, and hold init low for a while
    repeat (5) @(posedge clk);
    rst_n <= 1;
    new_phase();
    ar_queue.push_back(make_burst(1));
    repeat (20) @(posedge clk);
    check(!arready && !awready && !wready, "ready before init done");
    check(r_outstanding == 0, "address accepted before init done");
    init_done <= 1;
    drain("first read after init");

    // Directed latency: one line read with the port idle
    measure = 1;
    back_ready_percent = 100;
    r_ready_percent = 100;
    valid_percent = 100;
    for (int probe = 0; probe < 8; probe++) begin
      automatic burst_t b = make_burst(1);
      b.decerr = 0;
      b.burst = 1;
      b.len = 0;
      b.size = MaxSize;
      b.addr = (b.addr & ~longint'(BeatBytes - 1)) & ~DecErrBit;
      ar_queue.push_back(b);
      drain("latency probe");
      repeat (4) @(posedge clk);
    end
    measure = 0;

    // Directed latency: one line write with the port idle
    measure_write = 1;
    b_ready_percent = 100;
    for (int probe = 0; probe < 8; probe++) begin
      add_write(1);
      drain("write latency probe");
      repeat (4) @(posedge clk);
    end
    measure_write = 0;

    // Random phases with shifting backpressure
    for (int phase = 0; phase < phases; phase++) begin
      new_phase();
      back_ready_percent = 30 + draw(71);
      r_ready_percent = 30 + draw(71);
      b_ready_percent = 30 + draw(71);
      valid_percent = 40 + draw(61);
      for (int n = 0; n < 40; n++) begin
        ar_queue.push_back(make_burst(1));
        add_write();
      end
      drain($sformatf("phase %0d", phase));
    end

    // Full-rate streaming of whole lines
    new_phase();
    back_ready_percent = 100;
    r_ready_percent = 100;
    b_ready_percent = 100;
    valid_percent = 100;
    for (int n = 0; n < 64; n++) begin
      automatic burst_t b = make_burst(1);
      b.decerr = 0;
      b.burst = 1;
      b.size = MaxSize;
      b.len = 64 / BeatBytes - 1;
      b.addr = (b.addr & ~longint'(63)) & ~DecErrBit;
      ar_queue.push_back(b);
    end
    drain("streaming reads");

    // Final image compare
    begin
      automatic int mismatches = 0;
      for (int index = 0; index < RegionBytes; index++) begin
        if (back_mem[index] !== ref_mem[index]) mismatches++;
      end
      check(mismatches == 0, $sformatf("final image: %0d bytes differ", mismatches));
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 400_000;
  initial begin
    #(64'd10 * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
