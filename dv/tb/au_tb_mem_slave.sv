// Memory controller slave over the device-memory image

`include "au_assert.svh"

module au_tb_mem_slave
  import au_tb_axi_pkg::*;
  import au_tb_dm_pkg::*;
#(
    parameter int unsigned DataBytes = 64,
    parameter int unsigned Master = 0,
    parameter longint unsigned Seed = 1
) (
    au_tb_axi_if bus,
    input logic clk_i,
    input logic rst_ni
);


  // Latency and backpressure knobs, also plusargs with the master's prefix
  string prefix = Master != 0 ? "mem_host_" : "mem_cache_";
  int unsigned min_latency = 4;
  int unsigned max_latency = 60;
  int unsigned ready_pct = 70;
  int unsigned max_reads = 16;

  // No B is sent before this cycle (hold_b), and the B handshakes seen
  longint unsigned b_hold_until = 0;
  longint unsigned b_count = 0;

  // No AW or AR is taken before these cycles (hold_aw, hold_ar)
  longint unsigned aw_hold_until = 0;
  longint unsigned ar_hold_until = 0;

  // One accepted burst
  typedef struct {
    bit [7:0] id;
    longint unsigned addr;
    int len;
    int size;
    int burst;
    int user;
    int ticket;
    int resp;
  } burst_t;

  au_tb_rng rng = new(Seed);
  burst_t aw_jobs[$];
  bit [511:0] w_data[$];
  bit [63:0] w_strb[$];
  bit w_last[$];
  bit w_user[$];
  burst_t read_jobs[$];
  longint unsigned read_due[$];
  burst_t b_jobs[$];
  longint unsigned b_due[$];
  int read_index;
  int read_beat;
  bit b_busy;
  int errors;

  initial begin
    int unsigned value;
    if ($value$plusargs({prefix, "min_latency=%d"}, value)) min_latency = value;
    if ($value$plusargs({prefix, "max_latency=%d"}, value)) max_latency = value;
    if ($value$plusargs({prefix, "ready_pct=%d"}, value)) ready_pct = value;
    if ($value$plusargs({prefix, "max_reads=%d"}, value)) max_reads = value;
    if ($value$plusargs({prefix, "b_hold=%d"}, value)) b_hold_until = longint'(value);
    if ($value$plusargs({prefix, "aw_hold=%d"}, value)) aw_hold_until = longint'(value);
    if ($value$plusargs({prefix, "ar_hold=%d"}, value)) ar_hold_until = longint'(value);
  end

  function automatic void slave_error(string what);
    errors++;
    au_ref_fail($sformatf("%s memory slave: %s", Master != 0 ? "host-path" : "cache-path", what));
  endfunction

  // Hold every B, also of writes taken later, for the next cycles
  function automatic void hold_b(int unsigned cycles);
    b_hold_until = cycle_count + longint'(cycles);
  endfunction

  // Hold AWREADY or ARREADY low for the next cycles, or release them with zero
  function automatic void hold_aw(int unsigned cycles);
    aw_hold_until = cycle_count + longint'(cycles);
  endfunction

  function automatic void hold_ar(int unsigned cycles);
    ar_hold_until = cycle_count + longint'(cycles);
  endfunction

  function automatic int unsigned latency();
    return min_latency + rng.below(max_latency - min_latency + 1);
  endfunction

  function automatic longint unsigned addr_of(burst_t job, int beat, output int count);
    au_tb_axi_txn txn = new();
    txn.addr  = job.addr;
    txn.len   = 8'(job.len);
    txn.size  = 3'(job.size);
    txn.burst = 2'(job.burst);
    return beat_addr(txn, beat, count);
  endfunction

  // Apply every write whose beats have all arrived
  function automatic void apply_writes();
    while (aw_jobs.size() != 0 && w_data.size() > aw_jobs[0].len) begin
      burst_t job = aw_jobs.pop_front();
      longint unsigned due = cycle_count + latency();
      for (int beat = 0; beat <= job.len; beat++) begin
        int count;
        longint unsigned addr = addr_of(job, beat, count);
        bit [511:0] data = w_data.pop_front();
        bit [63:0] strb = w_strb.pop_front();
        bit last = w_last.pop_front();
        bit user = w_user.pop_front();
        bit [511:0] line_data = '0;
        bit [63:0] mask = '0;
        if (last != (beat == job.len)) begin
          slave_error(
              $sformatf(
              "WLAST %0d on beat %0d of a %0d-beat write at %h", last, beat, job.len + 1, job.addr
              ));
        end
        for (int i = 0; i < count; i++) begin
          int lane = int'((addr + longint'(i)) % DataBytes);
          int index = int'((addr + longint'(i)) % LineBytes);
          if (strb[lane]) begin
            line_data[8*index+:8] = data[8*lane+:8];
            mask[index] = 1'b1;
          end
        end
        if (job.resp != 0) begin
          au_dm_mem_write_failed(longint'(addr / LineBytes));
        end else if (mask != 0 || job.user != 0 || user) begin
          au_dm_mem_write(Master, longint'(addr / LineBytes), line_data, longint'(mask),
                          job.user | int'(user));
        end
      end

      // Keep B of one ID in order
      for (int i = 0; i < b_jobs.size(); i++) begin
        if (b_jobs[i].id == job.id && b_due[i] > due) due = b_due[i];
      end
      b_jobs.push_back(job);
      b_due.push_back(due);
    end
  endfunction

  // Oldest due entry that is also the oldest of its ID
  function automatic int pick(bit reads);
    int count = reads ? read_jobs.size() : b_jobs.size();
    if (!reads && cycle_count < b_hold_until) return -1;
    for (int i = 0; i < count; i++) begin
      bit older = 1'b0;
      bit [7:0] id = reads ? read_jobs[i].id : b_jobs[i].id;
      longint unsigned due = reads ? read_due[i] : b_due[i];
      if (due > cycle_count) continue;
      for (int j = 0; j < i; j++) older |= (reads ? read_jobs[j].id : b_jobs[j].id) == id;
      if (!older) return i;
    end
    return -1;
  endfunction

  function automatic bit [511:0] beat_data(burst_t job, int beat, output bit poison);
    int count;
    int line_poison;
    longint unsigned addr = addr_of(job, beat, count);
    bit [511:0] value;
    bit [511:0] data = '0;
    au_dm_mem_read(longint'(addr / LineBytes), value, line_poison);
    for (int i = 0; i < count; i++) begin
      int lane = int'((addr + longint'(i)) % DataBytes);
      int index = int'((addr + longint'(i)) % LineBytes);
      data[8*lane+:8] = value[8*index+:8];
    end
    poison = line_poison != 0;
    return data;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_jobs.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      w_user.delete();
      read_jobs.delete();
      read_due.delete();
      b_jobs.delete();
      b_due.delete();
      read_index <= -1;
      read_beat  <= 0;
      b_busy = 1'b0;
      bus.awready <= 1'b0;
      bus.wready  <= 1'b0;
      bus.arready <= 1'b0;
      bus.bvalid  <= 1'b0;
      bus.rvalid  <= 1'b0;
      bus.rlast   <= 1'b0;
      bus.ruser   <= 1'b0;
    end else begin
      // Take accepted requests
      if (bus.awvalid && bus.awready) begin
        burst_t job;
        job.id = bus.awid;
        job.addr = bus.awaddr;
        job.len = int'(bus.awlen);
        job.size = int'(bus.awsize);
        job.burst = int'(bus.awburst);
        job.user = int'(bus.awuser);
        job.ticket = au_dm_mem_request(
          Master,
          1,
          longint'(bus.awaddr),
          job.len,
          job.size,
          job.burst,
          job.user,
          DataBytes,
          longint'(cycle_count),
          job.resp
        );
        aw_jobs.push_back(job);
      end
      if (bus.wvalid && bus.wready) begin
        w_data.push_back(bus.wdata);
        w_strb.push_back(64'(bus.wstrb));
        w_last.push_back(bus.wlast);
        w_user.push_back(bus.wuser);
      end
      if (bus.arvalid && bus.arready) begin
        burst_t job;
        job.id = bus.arid;
        job.addr = bus.araddr;
        job.len = int'(bus.arlen);
        job.size = int'(bus.arsize);
        job.burst = int'(bus.arburst);
        job.user = 0;
        job.ticket = au_dm_mem_request(
          Master,
          0,
          longint'(bus.araddr),
          job.len,
          job.size,
          job.burst,
          0,
          DataBytes,
          longint'(cycle_count),
          job.resp
        );
        read_jobs.push_back(job);
        read_due.push_back(cycle_count + latency());
      end
      apply_writes();

      // Retire the response that was taken
      if (bus.bvalid && bus.bready) begin
        b_busy = 1'b0;
        b_count++;
        au_dm_mem_release(b_jobs[0].ticket, longint'(cycle_count));
        void'(b_jobs.pop_front());
        void'(b_due.pop_front());
      end
      if (!b_busy) begin
        automatic int index = pick(1'b0);
        bus.bvalid <= 1'b0;
        if (index >= 0) begin
          // Move the chosen B to the front so that retiring pops it
          automatic burst_t job = b_jobs[index];
          automatic longint unsigned due = b_due[index];
          b_jobs.delete(index);
          b_due.delete(index);
          b_jobs.push_front(job);
          b_due.push_front(due);
          bus.bvalid <= 1'b1;
          bus.bid <= job.id;
          bus.bresp <= 2'(job.resp);
          b_busy = 1'b1;
        end
      end

      // Stream one read burst at a time, bursts of different IDs out of order
      begin
        automatic int index = read_index;
        automatic int beat = read_beat;
        if (bus.rvalid && bus.rready) begin
          if (beat == read_jobs[index].len) begin
            au_dm_mem_release(read_jobs[index].ticket, longint'(cycle_count));
            read_jobs.delete(index);
            read_due.delete(index);
            index = -1;
            beat  = 0;
          end else begin
            beat++;
          end
        end
        if (!(bus.rvalid && !bus.rready)) begin
          if (index < 0) index = pick(1'b1);
          bus.rvalid <= 1'b0;
          if (index >= 0) begin
            automatic bit poison;
            bus.rvalid <= 1'b1;
            bus.rid <= read_jobs[index].id;
            bus.rdata <= beat_data(read_jobs[index], beat, poison);
            bus.rresp <= 2'(read_jobs[index].resp);
            bus.ruser <= poison;
            bus.rlast <= beat == read_jobs[index].len;
          end
        end
        read_index <= index;
        read_beat  <= beat;
      end

      // Random backpressure on the request channels
      bus.awready <= rng.percent(ready_pct) && cycle_count + 1 >= aw_hold_until;
      bus.wready  <= rng.percent(ready_pct);
      bus.arready <= rng.percent(ready_pct) && read_jobs.size() < int'(max_reads) &&
          cycle_count + 1 >= ar_hold_until;
    end
  end

  // AXI rules of the master
  `AU_ASSERT_KNOWN(ValidKnown_A, {bus.awvalid, bus.wvalid, bus.arvalid, bus.bready, bus.rready})
  `AU_ASSERT_STABLE_VALID(AwStable_A, bus.awvalid, bus.awready, {
                          bus.awid, bus.awaddr, bus.awlen, bus.awsize, bus.awburst, bus.awuser})
  `AU_ASSERT_STABLE_VALID(WStable_A, bus.wvalid, bus.wready, {bus.wdata[8*DataBytes-1:0],
                                                              bus.wstrb[DataBytes-1:0], bus.wlast,
                                                              bus.wuser})
  `AU_ASSERT_STABLE_VALID(ArStable_A, bus.arvalid, bus.arready, {bus.arid, bus.araddr, bus.arlen,
                                                                 bus.arsize, bus.arburst})
  `AU_ASSERT(AwPayloadKnown_A, !bus.awvalid || !$isunknown
             ({bus.awid, bus.awaddr, bus.awlen, bus.awsize, bus.awburst, bus.awuser}))
  `AU_ASSERT(WPayloadKnown_A, !bus.wvalid || !$isunknown
             ({bus.wstrb[DataBytes-1:0], bus.wlast, bus.wuser}))
  `AU_ASSERT(ArPayloadKnown_A, !bus.arvalid || !$isunknown
             ({bus.arid, bus.araddr, bus.arlen, bus.arsize, bus.arburst}))

endmodule
