// Accelerator-side AXI monitor and scoreboard feed

module au_tb_axi_monitor
  import au_tb_axi_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    au_tb_axi_if bus,
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned NumIds = 256;

  // Outstanding bursts per ID, by ticket
  int read_tickets[NumIds][$];
  int read_beat[NumIds];
  longint unsigned read_start[NumIds][$];
  int write_tickets[NumIds][$];
  bit write_data_done[int];

  // Writes whose data is still arriving, and W beats ahead of their AW
  int write_waiting[$];
  int write_lens[int];
  int write_ids[int];
  bit [511:0] early_data[$];
  bit [63:0] early_strb[$];
  bit early_last[$];
  int w_beat;
  int reset_cycles = 0;

  // Previous-cycle view for the stability rules
  logic aw_stall_q;
  logic w_stall_q;
  logic ar_stall_q;
  logic r_stall_q;
  logic b_stall_q;
  logic [97:0] aw_payload_q;
  logic [97:0] ar_payload_q;
  logic [576:0] w_payload_q;
  logic [522:0] r_payload_q;
  logic [9:0] b_payload_q;

  function automatic logic [97:0] aw_payload();
    return {
      bus.awid,
      bus.awaddr,
      bus.awlen,
      bus.awsize,
      bus.awburst,
      bus.awlock,
      bus.awcache,
      bus.awprot,
      2'b00
    };
  endfunction

  function automatic logic [97:0] ar_payload();
    return {
      bus.arid,
      bus.araddr,
      bus.arlen,
      bus.arsize,
      bus.arburst,
      bus.arlock,
      bus.arcache,
      bus.arprot,
      2'b00
    };
  endfunction

  function automatic void fail(string what);
    monitor_error($sformatf("port %0d: %s", Port, what));
  endfunction

  // Drop all tracking at core reset
  function automatic void clear();
    for (int id = 0; id < NumIds; id++) begin
      read_tickets[id].delete();
      read_start[id].delete();
      write_tickets[id].delete();
      read_beat[id] = 0;
    end
    write_data_done.delete();
    write_waiting.delete();
    write_lens.delete();
    write_ids.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    w_beat = 0;
  endfunction

  // Pair W beats with the oldest write whose data is incomplete
  function automatic void match_write_data();
    while (write_waiting.size() != 0 && early_data.size() != 0) begin
      int ticket = write_waiting[0];
      au_ref_write_beat(ticket, w_beat, early_data[0], longint'(early_strb[0]));
      if (early_last[0] != (w_beat == write_lens[ticket])) begin
        fail($sformatf(
             "WLAST %0d on beat %0d of a %0d-beat write",
             early_last[0],
             w_beat,
             write_lens[ticket] + 1
             ));
      end
      void'(early_data.pop_front());
      void'(early_strb.pop_front());
      void'(early_last.pop_front());
      if (w_beat == write_lens[ticket]) begin
        write_data_done[ticket] = 1'b1;
        void'(write_waiting.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      clear();
      reset_cycles <= reset_cycles + 1;
      aw_stall_q <= 1'b0;
      w_stall_q <= 1'b0;
      ar_stall_q <= 1'b0;
      r_stall_q <= 1'b0;
      b_stall_q <= 1'b0;

      // Check no ready is raised once reset has been seen at an edge
      if (reset_cycles > 0 && (bus.awready === 1'b1 || bus.wready === 1'b1 || bus.arready === 1'b1)) begin
        fail($sformatf(
             "ready raised during reset (cycle %0d, reset cycle %0d, %b%b%b)",
             cycle_count,
             reset_cycles,
             bus.awready,
             bus.wready,
             bus.arready
             ));
      end
    end else begin
      reset_cycles <= 0;

      // Check valid is held and payload stable until the handshake
      if (aw_stall_q && (!bus.awvalid || aw_payload() != aw_payload_q)) begin
        fail("AW dropped or changed before AWREADY");
      end
      if (ar_stall_q && (!bus.arvalid || ar_payload() != ar_payload_q)) begin
        fail("AR dropped or changed before ARREADY");
      end
      if (w_stall_q && (!bus.wvalid || {bus.wdata, bus.wstrb, bus.wlast} != w_payload_q)) begin
        fail("W dropped or changed before WREADY");
      end
      if (r_stall_q && (!bus.rvalid || {bus.rid, bus.rdata, bus.rresp, bus.rlast} != r_payload_q))
      begin
        fail("R dropped or changed before RREADY");
      end
      if (b_stall_q && (!bus.bvalid || {bus.bid, bus.bresp} != b_payload_q)) begin
        fail("B dropped or changed before BREADY");
      end
      if ($isunknown({bus.awvalid, bus.wvalid, bus.arvalid, bus.rvalid, bus.bvalid})) begin
        fail("valid is unknown");
      end
      aw_stall_q <= bus.awvalid && !bus.awready;
      ar_stall_q <= bus.arvalid && !bus.arready;
      w_stall_q <= bus.wvalid && !bus.wready;
      r_stall_q <= bus.rvalid && !bus.rready;
      b_stall_q <= bus.bvalid && !bus.bready;
      aw_payload_q <= aw_payload();
      ar_payload_q <= ar_payload();
      w_payload_q <= {bus.wdata, bus.wstrb, bus.wlast};
      r_payload_q <= {bus.rid, bus.rdata, bus.rresp, bus.rlast};
      b_payload_q <= {bus.bid, bus.bresp};

      // Accepted read address
      if (bus.arvalid && bus.arready) begin
        automatic
        int
        ticket = au_ref_read_begin(
            Port,
            int'(bus.arid),
            longint'(bus.araddr),
            int'(bus.arlen),
            int'(bus.arsize),
            int'(bus.arburst),
            int'(bus.arcache),
            longint'(cycle_count)
        );
        read_tickets[bus.arid].push_back(ticket);
        read_start[bus.arid].push_back(cycle_count);
        reads_accepted[Port]++;
      end

      // Read data, matched to the oldest read of its ID
      if (bus.rvalid && bus.rready) begin
        if ($isunknown({bus.rid, bus.rresp, bus.rlast})) begin
          fail("R control is unknown");
        end else if (read_tickets[bus.rid].size() == 0) begin
          fail($sformatf("R beat for id %02x with no read outstanding", bus.rid));
        end else begin
          automatic int ticket = read_tickets[bus.rid][0];
          if (read_beat[bus.rid] == 0) begin
            last_read_latency[Port] = int'(cycle_count - read_start[bus.rid][0]);
            if (last_read_latency[Port] > max_read_latency[Port]) begin
              max_read_latency[Port] = last_read_latency[Port];
            end
          end
          if (bus.rresp == 2'b10) slverr_beats[Port]++;
          void'(au_ref_read_beat(
              ticket,
              read_beat[bus.rid],
              bus.rdata,
              int'(bus.rresp),
              int'(bus.rlast),
              longint'(cycle_count)
          ));
          last_progress = cycle_count;
          if (bus.rlast) begin
            void'(read_tickets[bus.rid].pop_front());
            void'(read_start[bus.rid].pop_front());
            read_beat[bus.rid] = 0;
            reads_done[Port]++;
          end else begin
            read_beat[bus.rid]++;
          end
        end
      end

      // Accepted write address
      if (bus.awvalid && bus.awready) begin
        automatic
        int
        ticket = au_ref_write_begin(
            Port,
            int'(bus.awid),
            longint'(bus.awaddr),
            int'(bus.awlen),
            int'(bus.awsize),
            int'(bus.awburst),
            int'(bus.awcache),
            longint'(cycle_count)
        );
        write_tickets[bus.awid].push_back(ticket);
        write_waiting.push_back(ticket);
        write_lens[ticket] = int'(bus.awlen);
        write_ids[ticket] = int'(bus.awid);
        write_data_done[ticket] = 1'b0;
        writes_accepted[Port]++;
      end

      // Write data, in AW order
      if (bus.wvalid && bus.wready) begin
        early_data.push_back(bus.wdata);
        early_strb.push_back(bus.wstrb);
        early_last.push_back(bus.wlast);
      end
      match_write_data();

      // Write response, matched to the oldest write of its ID
      if (bus.bvalid && bus.bready) begin
        if ($isunknown({bus.bid, bus.bresp})) begin
          fail("B is unknown");
        end else if (write_tickets[bus.bid].size() == 0) begin
          fail($sformatf("B for id %02x with no write outstanding", bus.bid));
        end else begin
          automatic int ticket = write_tickets[bus.bid].pop_front();
          if (!write_data_done[ticket]) begin
            fail($sformatf("B for id %02x before its last W beat", bus.bid));
          end
          void'(au_ref_write_done(ticket, int'(bus.bresp), longint'(cycle_count)));
          write_data_done.delete(ticket);
          write_lens.delete(ticket);
          write_ids.delete(ticket);
          last_progress = cycle_count;
          writes_done[Port]++;
        end
      end
    end
  end

endmodule
