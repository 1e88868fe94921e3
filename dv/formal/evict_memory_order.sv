// Eviction buffer memory write harness

module evict_memory_order_fv
  import au_pkg::*;
  import au_mem_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic       [2:0]       due_i,
    input logic       [2:0]       from_victim_i,
    input logic       [2:0]       poison_i,
    input line_addr_t [2:0]       addr_i,
    input line_mask_t [2:0]       mask_i,
    input logic                   port_free_i,
    input logic                   send_waiting_i,
    input line_data_t             victim_rdata_i,
    input line_data_t             write_rdata_i,
    input logic                   mem_req_ready_i,
    input logic                   mem_rsp_valid_i,
    input mem_wr_rsp_t            mem_rsp_i
);

  function automatic au_cfg_t formal_cfg();
    au_cfg_t cfg;
    cfg = AuCfgSmall;
    cfg.NumEvicts = 3;
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = formal_cfg();
  localparam int unsigned Entries = Cfg.NumEvicts;

  logic read;
  logic [1:0] read_index;
  logic mem_req_valid;
  mem_req_t mem_req;
  logic mem_rsp_ready;
  logic taken;
  logic [1:0] taken_index;
  logic done;
  logic [1:0] done_index;
  logic done_error;

  au_evict_memory #(
      .Cfg(Cfg)
  ) u_memory (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .due_i          (due_i),
      .from_victim_i  (from_victim_i),
      .poison_i       (poison_i),
      .addr_i         (addr_i),
      .mask_i         (mask_i),
      .port_free_i    (port_free_i),
      .send_waiting_i (send_waiting_i),
      .read_o         (read),
      .read_index_o   (read_index),
      .victim_rdata_i (victim_rdata_i),
      .write_rdata_i  (write_rdata_i),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_req_o      (mem_req),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_ready_o(mem_rsp_ready),
      .mem_rsp_i      (mem_rsp_i),
      .taken_o        (taken),
      .taken_index_o  (taken_index),
      .done_o         (done),
      .done_index_o   (done_index),
      .done_error_o   (done_error)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // Where each entry's write is: read from the RAM, taken by the memory
  // port, or answered
  logic [Entries-1:0] read_q;
  logic [Entries-1:0] taken_q;
  line_addr_t [Entries-1:0] addr_seen_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= '0;
      taken_q <= '0;
    end else begin
      if (done) taken_q[done_index] <= 1'b0;
      if (taken) begin
        read_q[taken_index] <= 1'b0;
        taken_q[taken_index] <= 1'b1;
      end
      if (read) begin
        read_q[read_index] <= 1'b1;
      end
    end
  end

  // The entry's line, mask and poison hold while its write is due, an entry
  // stays due until its write is taken and is not due again before its
  // answer, and memory answers only a taken write, with the entry's tag
  always_comb begin
    if (rst_ni) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (taken_q[entry]) assume (!due_i[entry]);
        if (read_q[entry]) assume (due_i[entry]);
      end
      if (mem_rsp_valid_i) begin
        assume (mem_rsp_i.tag < Entries);
        assume (taken_q[mem_rsp_i.tag[1:0]]);
      end
    end
  end

  logic [Entries-1:0] due_q;
  line_addr_t [Entries-1:0] addr_q;
  always_ff @(posedge clk_i) begin
    due_q  <= due_i;
    addr_q <= addr_i;
  end
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (due_q[entry] && due_i[entry]) assume (addr_i[entry] == addr_q[entry]);
      end
    end
  end

  // Properties: an entry is read once per write, only while due, and the
  // request the port takes is the entry read, with its line and tag
  always_comb begin
    if (rst_ni) begin
      if (read) begin
        assert (read_index < Entries);
        assert (due_i[read_index]);
        assert (!read_q[read_index] && !taken_q[read_index]);
      end
      assert ($countones(read_q) <= 1);
      if (mem_req_valid) begin
        assert (mem_req.tag < Entries);
        assert (read_q[mem_req.tag[1:0]]);
        assert (mem_req.write);
        assert (mem_req.addr == addr_i[mem_req.tag[1:0]]);
      end
      if (taken) assert (taken_index == mem_req.tag[1:0]);
      if (done) assert (taken_q[done_index]);
    end
  end

endmodule
