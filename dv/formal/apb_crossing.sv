// APB crossing harness

module apb_crossing_fv
  import au_regs_pkg::*;
(
    input logic                    pclk_i,
    input logic                    clk_i,
    input logic                    start_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input reg_data_t               pwdata_i,
    input reg_strb_t               pstrb_i,
    input reg_rsp_t                rsp_i
);

  // Both resets are released at the first APB clock edge
  logic reset_done_q = 1'b0;
  always_ff @(posedge pclk_i) reset_done_q <= 1'b1;

  logic presetn;
  logic rst_n;
  assign presetn = reset_done_q;
  assign rst_n = reset_done_q;

  // APB master: setup, then access until pready
  logic psel_q;
  logic penable_q;
  logic pwrite_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  reg_data_t pwdata_q;
  reg_strb_t pstrb_q;
  logic pready;
  reg_data_t prdata;
  logic pslverr;

  always_ff @(posedge pclk_i or negedge presetn) begin
    if (!presetn) begin
      psel_q <= 1'b0;
      penable_q <= 1'b0;
    end else if (!psel_q) begin
      psel_q <= start_i;
    end else if (!penable_q) begin
      penable_q <= 1'b1;
    end else if (pready) begin
      psel_q <= 1'b0;
      penable_q <= 1'b0;
    end
  end

  always_ff @(posedge pclk_i) begin
    if (!psel_q) begin
      pwrite_q <= pwrite_i;
      paddr_q  <= paddr_i;
      pwdata_q <= pwdata_i;
      pstrb_q  <= pstrb_i;
    end
  end

  logic req;
  reg_req_t req_data;
  logic ack_q;
  reg_rsp_t rsp_q;

  au_regs_apb u_apb (
      .pclk_i    (pclk_i),
      .presetn_i (presetn),
      .rst_ni    (rst_n),
      .psel_i    (psel_q),
      .penable_i (penable_q),
      .pwrite_i  (pwrite_q),
      .paddr_i   (paddr_q),
      .pwdata_i  (pwdata_q),
      .pstrb_i   (pstrb_q),
      .pready_o  (pready),
      .prdata_o  (prdata),
      .pslverr_o (pslverr),
      .req_o     (req),
      .req_data_o(req_data),
      .ack_i     (ack_q),
      .rsp_i     (rsp_q)
  );

  // Core side of the handshake, as the register block runs it
  logic req_sync;
  logic access_valid_q;
  logic start;

  au_sync #(
      .Stages    (2),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(req),
      .data_o(req_sync)
  );

  assign start = req_sync && !access_valid_q && !ack_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_q <= 1'b0;
      ack_q <= 1'b0;
    end else begin
      access_valid_q <= start;
      if (access_valid_q) ack_q <= 1'b1;
      else if (!req_sync) ack_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_valid_q) rsp_q <= rsp_i;
  end

  // Count core accesses, modulo eight, and keep what the core saw and answered
  logic [2:0] accesses_q;
  reg_req_t seen_q;
  reg_rsp_t answer_q;
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      accesses_q <= '0;
    end else begin
      if (start) begin
        accesses_q <= accesses_q + 1'b1;
        seen_q <= req_data;
      end
      if (access_valid_q) answer_q <= rsp_i;
    end
  end

  // Take the count at the start of each transfer
  logic transfer_q;
  logic [2:0] counted_q;
  always_ff @(posedge pclk_i or negedge presetn) begin
    if (!presetn) begin
      transfer_q <= 1'b0;
      counted_q <= '0;
    end else begin
      if (psel_q && !penable_q) begin
        transfer_q <= 1'b1;
        counted_q <= accesses_q;
      end
      if (pready) transfer_q <= 1'b0;
    end
  end

  // Properties
  reg_req_t expected;
  always_comb begin
    expected.write = pwrite_q;
    expected.addr = paddr_q[ApbAddrWidth-1:2];
    expected.wdata = pwdata_q;
    expected.strb = pwrite_q ? pstrb_q : '0;
  end

  always_comb begin
    if (reset_done_q) begin
      if (pready) begin
        assert (psel_q && penable_q);
        assert (accesses_q == counted_q + 3'd1);
        assert (seen_q == expected);
        assert (prdata == answer_q.rdata);
        assert (pslverr == answer_q.error);
      end
      if (!transfer_q) assert (!req);
    end
  end

endmodule
