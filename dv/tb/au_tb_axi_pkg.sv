// Accelerator-side testbench classes

package au_tb_axi_pkg;

  localparam int unsigned MaxPorts = 4;
  localparam int unsigned LineBytes = 64;

  // Reference model and scoreboard
  import "DPI-C" function void au_ref_init(
    input longint seed,
    input int data_bytes,
    input int verbose
  );
  import "DPI-C" function int au_ref_read_begin(
    input int port,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int cache,
    input longint cycle
  );
  import "DPI-C" function int au_ref_read_beat(
    input int ticket,
    input int beat,
    input bit [511:0] data,
    input int resp,
    input int last,
    input longint cycle
  );
  import "DPI-C" function int au_ref_write_begin(
    input int port,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int cache,
    input longint cycle
  );
  import "DPI-C" function void au_ref_write_beat(
    input int ticket,
    input int beat,
    input bit [511:0] data,
    input longint strobe
  );
  import "DPI-C" function int au_ref_write_done(
    input int ticket,
    input int resp,
    input longint cycle
  );
  import "DPI-C" function void au_ref_expect_error(
    input longint line_addr,
    input int allowed,
    input int required
  );
  import "DPI-C" function int au_ref_error_count(input longint line_addr);
  import "DPI-C" function void au_ref_core_reset(input longint cycle);
  import "DPI-C" function void au_ref_forget_line(input longint line_addr);
  import "DPI-C" function void au_ref_peer_write(
    input longint line_addr,
    input bit [511:0] data,
    input longint cycle
  );
  import "DPI-C" function void au_ref_snoop_open(
    input longint line_addr,
    input longint cycle
  );
  import "DPI-C" function int au_ref_peer_observe(
    input longint line_addr,
    input bit [511:0] data,
    input int has_data,
    input int poison,
    input longint cycle
  );
  import "DPI-C" function int au_ref_line_busy(input longint line_addr);
  import "DPI-C" function int au_ref_outstanding();
  import "DPI-C" function int au_ref_errors();
  import "DPI-C" function void au_ref_fail(input string what);
  import "DPI-C" function int au_ref_line_count();
  import "DPI-C" function longint au_ref_line_addr(input int index);
  import "DPI-C" function int au_ref_line_written(input int index);
  import "DPI-C" function int au_ref_check_image(
    input longint line_addr,
    input bit [511:0] data
  );
  import "DPI-C" function void au_ref_init_line(
    input longint line_addr,
    output bit [511:0] data
  );
  import "DPI-C" function void au_ref_summary();

  // Policies as AxCACHE values
  localparam bit [3:0] CacheWriteBack = 4'b1111;
  localparam bit [3:0] CacheStreaming = 4'b0011;
  localparam bit [3:0] CacheDirect = 4'b0000;

  localparam bit [1:0] BurstFixed = 2'd0;
  localparam bit [1:0] BurstIncr = 2'd1;
  localparam bit [1:0] BurstWrap = 2'd2;

  // Per-port progress, written by the monitors
  longint unsigned cycle_count;
  longint unsigned last_progress;
  int unsigned reads_done[MaxPorts];
  int unsigned writes_done[MaxPorts];
  int unsigned reads_accepted[MaxPorts];
  int unsigned writes_accepted[MaxPorts];
  int unsigned read_lines_done[MaxPorts];
  int unsigned slverr_beats[MaxPorts];
  int unsigned last_read_latency[MaxPorts];
  int unsigned max_read_latency[MaxPorts];
  int unsigned monitor_errors;

  // Shared store of the behavioral memories, keyed by store and line
  bit [511:0] mem_store[longint];

  function automatic void clear_stats();
    last_progress  = cycle_count;
    monitor_errors = 0;
    for (int p = 0; p < MaxPorts; p++) begin
      reads_done[p] = 0;
      writes_done[p] = 0;
      reads_accepted[p] = 0;
      writes_accepted[p] = 0;
      read_lines_done[p] = 0;
      slverr_beats[p] = 0;
      last_read_latency[p] = 0;
      max_read_latency[p] = 0;
    end
  endfunction

  function automatic void monitor_error(string what);
    monitor_errors++;
    au_ref_fail(what);
  endfunction

  // Seeded generator (splitmix64), far faster than randomize()
  class au_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state = state + 64'h9E3779B97F4A7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next64() % longint'(limit));
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction

    function bit [511:0] line();
      bit [511:0] value;
      for (int i = 0; i < 8; i++) value[64*i+:64] = next64();
      return value;
    endfunction
  endclass

  // One AXI burst
  class au_tb_axi_txn;
    bit         write;
    bit [  7:0] id;
    bit [ 63:0] addr;
    bit [  7:0] len;
    bit [  2:0] size;
    bit [  1:0] burst;
    bit         lock;
    bit [  3:0] cache;
    bit [511:0] data  [$];
    bit [ 63:0] strb  [$];

    function string describe();
      return $sformatf(
          "%s id %02x addr %h len %0d size %0d burst %0d cache %b",
          write ? "write" : "read",
          id,
          addr,
          len + 1,
          size,
          burst,
          cache
      );
    endfunction
  endclass

  // Start address and byte count of one beat
  function automatic longint unsigned beat_addr(au_tb_axi_txn txn, int beat, output int count);
    longint unsigned bytes = longint'(1) << txn.size;
    longint unsigned aligned = txn.addr & ~(bytes - 1);
    longint unsigned addr;
    longint unsigned wrap;
    longint unsigned lower;
    if (txn.burst == BurstFixed || beat == 0) begin
      addr = txn.addr;
    end else if (txn.burst == BurstWrap) begin
      wrap  = bytes * (longint'(txn.len) + 1);
      lower = txn.addr & ~(wrap - 1);
      addr  = lower + ((aligned - lower + longint'(beat) * bytes) % wrap);
    end else begin
      addr = aligned + longint'(beat) * bytes;
    end
    count = int'(((addr & ~(bytes - 1)) + bytes) - addr);
    return addr;
  endfunction

  // Lanes a beat may drive on a bus of data_bytes
  function automatic bit [63:0] beat_lanes(au_tb_axi_txn txn, int beat, int data_bytes);
    int count;
    longint unsigned addr = beat_addr(txn, beat, count);
    bit [63:0] lanes = '0;
    for (int i = 0; i < count; i++) lanes[(addr+longint'(i))%longint'(data_bytes)] = 1'b1;
    return lanes;
  endfunction

  // Random burst settings
  class au_tb_axi_gen;
    au_tb_rng rng;
    int data_bytes;
    longint unsigned base_line = 'h1000;
    int unsigned lines = 256;
    int unsigned id_count = 4;
    int unsigned max_len = 8;
    int unsigned fixed_pct = 10;
    int unsigned wrap_pct = 10;
    int unsigned narrow_pct = 20;
    int unsigned unaligned_pct = 10;
    int unsigned partial_strobe_pct = 20;
    int unsigned streaming_pct = 10;
    int unsigned direct_pct = 5;
    int unsigned lock_pct = 2;

    function new(au_tb_rng rng, int data_bytes);
      this.rng = rng;
      this.data_bytes = data_bytes;
    endfunction

    function int unsigned log2_bytes();
      return $clog2(data_bytes);
    endfunction

    function bit [3:0] pick_cache();
      int unsigned roll = rng.below(100);
      if (roll < direct_pct) return CacheDirect;
      if (roll < direct_pct + streaming_pct) return CacheStreaming;
      return rng.percent(50) ? CacheWriteBack : 4'b0111;
    endfunction

    // Build a burst inside the line pool without crossing 4 KiB
    function au_tb_axi_txn make(bit write);
      au_tb_axi_txn txn = new();
      longint unsigned line_addr = base_line + longint'(rng.below(lines));
      longint unsigned bytes;
      longint unsigned room;
      int unsigned roll = rng.below(100);
      int unsigned beats;
      txn.write = write;
      txn.id = 8'(rng.below(id_count));
      txn.size = 3'(rng.percent(narrow_pct) ? rng.below(log2_bytes() + 1) : log2_bytes());
      bytes = longint'(1) << txn.size;
      txn.cache = pick_cache();
      txn.lock = rng.percent(lock_pct);
      if (roll < fixed_pct) begin
        txn.burst = BurstFixed;
        txn.addr  = line_addr * LineBytes + longint'(rng.below(LineBytes)) & ~(bytes - 1);
        if (rng.percent(unaligned_pct)) txn.addr = line_addr * LineBytes + rng.below(LineBytes);
        txn.len = 8'(rng.below(max_len < 16 ? max_len : 16));
      end else if (roll < fixed_pct + wrap_pct) begin
        txn.burst = BurstWrap;
        txn.len   = 8'((2 << rng.below(4)) - 1);
        txn.addr  = (line_addr * LineBytes + longint'(rng.below(LineBytes))) & ~(bytes - 1);
      end else begin
        txn.burst = BurstIncr;
        txn.addr  = (line_addr * LineBytes + longint'(rng.below(LineBytes))) & ~(bytes - 1);
        if (rng.percent(unaligned_pct)) txn.addr = line_addr * LineBytes + rng.below(LineBytes);
        room  = (4096 - ((txn.addr & ~(bytes - 1)) % 4096)) / bytes;
        beats = 1 + rng.below(max_len);
        if (longint'(beats) > room) beats = int'(room);
        txn.len = 8'(beats - 1);
      end
      if (write) fill(txn);
      return txn;
    endfunction

    // Random data and strobes restricted to the lanes of each beat
    function void fill(au_tb_axi_txn txn);
      txn.data.delete();
      txn.strb.delete();
      for (int beat = 0; beat <= int'(txn.len); beat++) begin
        bit [63:0] lanes = beat_lanes(txn, beat, data_bytes);
        if (rng.percent(partial_strobe_pct)) lanes &= rng.next64();
        txn.data.push_back(rng.line());
        txn.strb.push_back(lanes);
      end
    endfunction

    // One full-width INCR burst over whole lines
    function au_tb_axi_txn lines_burst(bit write, bit [7:0] id, longint unsigned line_addr,
                                       int line_count, bit [3:0] cache);
      au_tb_axi_txn txn = new();
      txn.write = write;
      txn.id = id;
      txn.addr = line_addr * LineBytes;
      txn.size = 3'(log2_bytes());
      txn.burst = BurstIncr;
      txn.len = 8'(line_count * LineBytes / data_bytes - 1);
      txn.cache = cache;
      if (write) begin
        for (int beat = 0; beat <= int'(txn.len); beat++) begin
          txn.data.push_back(rng.line());
          txn.strb.push_back(beat_lanes(txn, beat, data_bytes));
        end
      end
      return txn;
    endfunction
  endclass

  // Master driver: queued bursts, random valid gaps and ready backpressure
  class au_tb_axi_master;
    virtual au_tb_axi_if vif;
    au_tb_rng rng;
    int port;
    int data_bytes;
    int unsigned valid_pct = 100;
    int unsigned ready_pct = 100;

    au_tb_axi_txn aw_queue[$];
    au_tb_axi_txn w_queue[$];
    au_tb_axi_txn ar_queue[$];
    bit aw_busy;
    bit w_busy;
    bit ar_busy;
    int w_beat;
    int unsigned reads_queued;
    int unsigned writes_queued;

    function new(virtual au_tb_axi_if vif, int port, int data_bytes, longint unsigned seed);
      this.vif = vif;
      this.port = port;
      this.data_bytes = data_bytes;
      this.rng = new(seed);
      clear_outputs();
    endfunction

    function void push(au_tb_axi_txn txn);
      if (txn.write) begin
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
        writes_queued++;
      end else begin
        ar_queue.push_back(txn);
        reads_queued++;
      end
    endfunction

    function bit idle();
      return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0;
    endfunction

    // Drop everything queued, as a master reset with the core does
    function void reset();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      aw_busy = 0;
      w_busy  = 0;
      ar_busy = 0;
      w_beat  = 0;
      clear_outputs();
    endfunction

    function void clear_outputs();
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.arvalid = 1'b0;
      vif.rready  = 1'b0;
      vif.bready  = 1'b0;
      vif.awuser  = 1'b0;
      vif.wuser   = 1'b0;
    endfunction

    function void drive_aw(au_tb_axi_txn txn);
      vif.awvalid = 1'b1;
      vif.awid = txn.id;
      vif.awaddr = txn.addr;
      vif.awlen = txn.len;
      vif.awsize = txn.size;
      vif.awburst = txn.burst;
      vif.awlock = txn.lock;
      vif.awcache = txn.cache;
      vif.awprot = 3'b000;
    endfunction

    function void drive_ar(au_tb_axi_txn txn);
      vif.arvalid = 1'b1;
      vif.arid = txn.id;
      vif.araddr = txn.addr;
      vif.arlen = txn.len;
      vif.arsize = txn.size;
      vif.arburst = txn.burst;
      vif.arlock = txn.lock;
      vif.arcache = txn.cache;
      vif.arprot = 3'b000;
    endfunction

    function void drive_w(au_tb_axi_txn txn, int beat);
      vif.wvalid = 1'b1;
      vif.wdata  = txn.data[beat];
      vif.wstrb  = txn.strb[beat];
      vif.wlast  = beat == int'(txn.len);
    endfunction

    // Called between clock edges: retire what fired, present what is next
    function void step();
      if (!vif.rst_ni) begin
        reset();
        return;
      end

      // Address write channel
      if (aw_busy && vif.aw_fire) begin
        void'(aw_queue.pop_front());
        aw_busy = 0;
      end
      if (!aw_busy) begin
        vif.awvalid = 1'b0;
        if (aw_queue.size() != 0 && rng.percent(valid_pct)) begin
          drive_aw(aw_queue[0]);
          aw_busy = 1;
        end
      end

      // Write data channel
      if (w_busy && vif.w_fire) begin
        w_busy = 0;
        if (w_beat == int'(w_queue[0].len)) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (!w_busy) begin
        vif.wvalid = 1'b0;
        if (w_queue.size() != 0 && rng.percent(valid_pct)) begin
          drive_w(w_queue[0], w_beat);
          w_busy = 1;
        end
      end

      // Address read channel
      if (ar_busy && vif.ar_fire) begin
        void'(ar_queue.pop_front());
        ar_busy = 0;
      end
      if (!ar_busy) begin
        vif.arvalid = 1'b0;
        if (ar_queue.size() != 0 && rng.percent(valid_pct)) begin
          drive_ar(ar_queue[0]);
          ar_busy = 1;
        end
      end

      // Response backpressure
      vif.rready = rng.percent(ready_pct);
      vif.bready = rng.percent(ready_pct);
    endfunction
  endclass

endpackage
