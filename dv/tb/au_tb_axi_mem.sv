// Behavioral AXI memory with random latency

module au_tb_axi_mem
  import au_tb_axi_pkg::*;
  import au_tb_dm_pkg::*;
#(
    parameter int unsigned DataBytes = 64,
    parameter int unsigned Store = 0,
    parameter longint unsigned Seed = 1
) (
    au_tb_axi_if bus,
    input logic clk_i,
    input logic rst_ni
);

  // Latency and backpressure knobs
  int unsigned min_latency = 2;
  int unsigned max_latency = 40;
  int unsigned ready_pct = 70;
  int unsigned max_reads = 32;

  au_tb_rng rng = new(Seed);
  au_tb_axi_txn aw_jobs[$];
  bit [511:0] w_data[$];
  bit [63:0] w_strb[$];
  au_tb_axi_txn read_jobs[$];
  longint unsigned read_due[$];
  bit [7:0] b_ids[$];
  longint unsigned b_due[$];
  longint unsigned cycle;
  int read_index;
  int read_beat;
  bit b_busy;

  function automatic longint key(longint unsigned line_addr);
    return longint'((longint'(Store) << 56) | line_addr);
  endfunction

  function automatic bit [511:0] line(longint unsigned line_addr);
    bit [511:0] value;
    if (Store == 0 && au_dm_in_window(longint'(line_addr)) != 0) begin
      au_dm_image_line(longint'(line_addr), value);
      return value;
    end
    if (!mem_store.exists(key(line_addr))) begin
      au_ref_init_line(longint'(line_addr), value);
      mem_store[key(line_addr)] = value;
    end
    return mem_store[key(line_addr)];
  endfunction

  function automatic int unsigned latency();
    return min_latency + rng.below(max_latency - min_latency + 1);
  endfunction

  // Apply the next complete write to the store
  function automatic void apply_writes();
    while (aw_jobs.size() != 0 && w_data.size() > int'(aw_jobs[0].len)) begin
      au_tb_axi_txn txn = aw_jobs.pop_front();
      longint unsigned due = cycle + latency();
      for (int beat = 0; beat <= int'(txn.len); beat++) begin
        int count;
        longint unsigned addr = beat_addr(txn, beat, count);
        bit [511:0] value = line(addr / LineBytes);
        bit [511:0] data = w_data.pop_front();
        bit [63:0] strb = w_strb.pop_front();
        for (int i = 0; i < count; i++) begin
          int lane = int'((addr + longint'(i)) % DataBytes);
          int index = int'((addr + longint'(i)) % LineBytes);
          if (strb[lane]) value[8*index+:8] = data[8*lane+:8];
        end
        if (Store == 0 && au_dm_in_window(longint'(addr / LineBytes)) != 0) begin
          au_dm_image_write(longint'(addr / LineBytes), value);
        end else begin
          mem_store[key(addr/LineBytes)] = value;
        end
      end

      // Keep B of one ID in order
      for (int i = 0; i < b_ids.size(); i++) begin
        if (b_ids[i] == txn.id && b_due[i] > due) due = b_due[i];
      end
      b_ids.push_back(txn.id);
      b_due.push_back(due);
    end
  endfunction

  // Oldest due entry that is also the oldest of its ID
  function automatic int pick(bit reads);
    int count = reads ? read_jobs.size() : b_ids.size();
    for (int i = 0; i < count; i++) begin
      bit older = 1'b0;
      bit [7:0] id = reads ? read_jobs[i].id : b_ids[i];
      longint unsigned due = reads ? read_due[i] : b_due[i];
      if (due > cycle) continue;
      for (int j = 0; j < i; j++) begin
        older |= (reads ? read_jobs[j].id : b_ids[j]) == id;
      end
      if (!older) return i;
    end
    return -1;
  endfunction

  function automatic bit [511:0] beat_data(au_tb_axi_txn txn, int beat);
    int count;
    longint unsigned addr = beat_addr(txn, beat, count);
    bit [511:0] value = line(addr / LineBytes);
    bit [511:0] data = '0;
    for (int i = 0; i < count; i++) begin
      int lane = int'((addr + longint'(i)) % DataBytes);
      int index = int'((addr + longint'(i)) % LineBytes);
      data[8*lane+:8] = value[8*index+:8];
    end
    return data;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_jobs.delete();
      w_data.delete();
      w_strb.delete();
      read_jobs.delete();
      read_due.delete();
      b_ids.delete();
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
      cycle = 0;
    end else begin
      cycle++;

      // Take accepted requests
      if (bus.awvalid && bus.awready) begin
        automatic au_tb_axi_txn txn = new();
        txn.write = 1'b1;
        txn.id = bus.awid;
        txn.addr = bus.awaddr;
        txn.len = bus.awlen;
        txn.size = bus.awsize;
        txn.burst = bus.awburst;
        aw_jobs.push_back(txn);
      end
      if (bus.wvalid && bus.wready) begin
        w_data.push_back(bus.wdata);
        w_strb.push_back(64'(bus.wstrb));
      end
      if (bus.arvalid && bus.arready) begin
        automatic au_tb_axi_txn txn = new();
        txn.id = bus.arid;
        txn.addr = bus.araddr;
        txn.len = bus.arlen;
        txn.size = bus.arsize;
        txn.burst = bus.arburst;
        read_jobs.push_back(txn);
        read_due.push_back(cycle + latency());
      end
      apply_writes();

      // Retire the response that was taken
      if (bus.bvalid && bus.bready) begin
        b_busy = 1'b0;
        void'(b_ids.pop_front());
        void'(b_due.pop_front());
      end
      if (!b_busy) begin
        automatic int index = pick(1'b0);
        bus.bvalid <= 1'b0;
        if (index >= 0) begin
          // Move the chosen B to the front so that retiring pops it
          automatic bit [7:0] id = b_ids[index];
          automatic longint unsigned due = b_due[index];
          b_ids.delete(index);
          b_due.delete(index);
          b_ids.push_front(id);
          b_due.push_front(due);
          bus.bvalid <= 1'b1;
          bus.bid <= id;
          bus.bresp <= 2'b00;
          b_busy = 1'b1;
        end
      end

      // Stream one read burst at a time, bursts of different IDs out of order
      begin
        automatic int index = read_index;
        automatic int beat = read_beat;
        if (bus.rvalid && bus.rready) begin
          if (beat == int'(read_jobs[index].len)) begin
            read_jobs.delete(index);
            read_due.delete(index);
            index = -1;
            beat  = 0;
          end else begin
            beat++;
          end
        end
        if (bus.rvalid && !bus.rready) begin
          // Hold the stalled beat unchanged
        end else begin
          if (index < 0) index = pick(1'b1);
          bus.rvalid <= 1'b0;
          if (index >= 0) begin
            bus.rvalid <= 1'b1;
            bus.rid <= read_jobs[index].id;
            bus.rdata <= beat_data(read_jobs[index], beat);
            bus.rresp <= 2'b00;
            bus.rlast <= beat == int'(read_jobs[index].len);
          end
        end
        read_index <= index;
        read_beat  <= beat;
      end

      // Random backpressure on the request channels
      bus.awready <= rng.percent(ready_pct);
      bus.wready  <= rng.percent(ready_pct);
      bus.arready <= rng.percent(ready_pct) && read_jobs.size() < int'(max_reads);
    end
  end

endmodule
