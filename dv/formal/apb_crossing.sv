// APB crossing harness

module apb_crossing_fv
  import au_regs_pkg::*;
(
    input logic                         pclk_i,
    input logic                         clk_i,
    input logic                         apb_reset_i,
    input logic                         core_reset_i,
    input logic                         start_i,
    input logic                         pwrite_i,
    input logic      [ApbAddrWidth-1:0] paddr_i,
    input reg_data_t                    pwdata_i,
    input reg_strb_t                    pstrb_i,
    input reg_rsp_t                     rsp_i
);

  localparam int unsigned IdBits = 2;
  localparam int unsigned Ids = 1 << IdBits;

  typedef logic [IdBits-1:0] id_t;

  // Both resets are released at the first APB clock edge
  logic reset_done_q = 1'b0;
  always_ff @(posedge pclk_i) reset_done_q <= 1'b1;

  // Either reset can then be asserted alone at any solver step, between clock
  // edges too, and for any length of time
  logic presetn;
  logic rst_n;
  assign presetn = reset_done_q && !apb_reset_i;
  assign rst_n   = reset_done_q && !core_reset_i;

  always_comb assume (!(apb_reset_i && core_reset_i));

  // APB master: setup, then access until pready. Word address bits 1:0
  // carry the number of the transfer, so that every core access names the
  // transfer it serves. A number is skipped while the front end still holds
  // it, because a transfer that an APB reset dropped may still be crossing.
  logic psel_q;
  logic penable_q;
  logic pwrite_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  reg_data_t pwdata_q;
  reg_strb_t pstrb_q;
  logic pready;
  reg_data_t prdata;
  logic pslverr;
  logic setup;
  id_t transfer_id_q = '0;
  id_t following_id;
  id_t next_id;
  logic req;
  reg_req_t req_data;
  logic ack_q;
  reg_rsp_t rsp_q;

  assign following_id = transfer_id_q + 1'b1;
  assign next_id = following_id + id_t'(following_id == req_data.addr[IdBits-1:0]);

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
      paddr_q  <= {paddr_i[ApbAddrWidth-1:IdBits+2], next_id, paddr_i[1:0]};
      pwdata_q <= pwdata_i;
      pstrb_q  <= pstrb_i;
    end
  end

  assign setup = psel_q && !penable_q;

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

  // Keep what the last access saw and answered, both taken when the access
  // is performed
  id_t start_id;
  reg_req_t taken_q;
  reg_req_t seen_q;
  reg_rsp_t answer_q;

  assign start_id = req_data.addr[IdBits-1:0];

  always_ff @(posedge clk_i) begin
    if (start) taken_q <= req_data;
    if (access_valid_q) begin
      seen_q   <= taken_q;
      answer_q <= rsp_i;
    end
  end

  // Follow every transfer from its setup to its answer, or to the APB reset
  // that drops it
  logic apb_reset_seen_q;
  logic transfer_live_q = 1'b0;
  logic reset_since_apb_reset_q;
  logic [Ids-1:0] answered_q = '0;
  logic [Ids-1:0] aborted_q = '0;
  logic [Ids-1:0] reset_since_abort_q;

  always_ff @(posedge pclk_i or negedge presetn) begin
    if (!presetn) begin
      apb_reset_seen_q <= 1'b1;
    end else begin
      apb_reset_seen_q <= 1'b0;
    end
  end

  always_ff @(negedge presetn or negedge rst_n) begin
    if (!rst_n) begin
      reset_since_apb_reset_q <= 1'b1;
    end else begin
      reset_since_apb_reset_q <= 1'b0;
    end
  end

  always_ff @(posedge pclk_i or negedge rst_n) begin
    if (!rst_n) begin
      reset_since_abort_q <= '1;
    end else if (apb_reset_seen_q && transfer_live_q) begin
      reset_since_abort_q[transfer_id_q] <= reset_since_apb_reset_q;
    end
  end

  always_ff @(posedge pclk_i) begin
    if (apb_reset_seen_q && transfer_live_q) begin
      transfer_live_q <= 1'b0;
      aborted_q[transfer_id_q] <= 1'b1;
    end
    if (setup) begin
      transfer_live_q <= 1'b1;
      transfer_id_q <= next_id;
      answered_q[next_id] <= 1'b0;
      aborted_q[next_id] <= 1'b0;
    end
    if (pready) begin
      transfer_live_q <= 1'b0;
      answered_q[transfer_id_q] <= 1'b1;
    end
  end

  // Keep the values of the last solver step
  logic stepped;
  logic pclk_past;
  logic presetn_past;
  logic answer_past;
  logic issue_past;
  logic front_req_next_past;
  logic clk_past;
  logic setup_past;
  logic start_past;
  id_t  start_id_past;
  logic pclk_rose;
  logic clk_rose;
  logic presetn_held;

  au_fv_step_delay u_stepped (
      .data_i(1'b1),
      .data_o(stepped)
  );
  au_fv_step_delay u_pclk_past (
      .data_i(pclk_i),
      .data_o(pclk_past)
  );
  au_fv_step_delay u_presetn_past (
      .data_i(presetn),
      .data_o(presetn_past)
  );
  au_fv_step_delay u_answer_past (
      .data_i(u_apb.answer),
      .data_o(answer_past)
  );
  au_fv_step_delay u_issue_past (
      .data_i(u_apb.issue),
      .data_o(issue_past)
  );
  au_fv_step_delay u_front_req_next_past (
      .data_i(u_apb.front_req_d),
      .data_o(front_req_next_past)
  );

  au_fv_step_delay u_clk_past (
      .data_i(clk_i),
      .data_o(clk_past)
  );
  au_fv_step_delay u_setup_past (
      .data_i(setup),
      .data_o(setup_past)
  );
  au_fv_step_delay u_start_past (
      .data_i(start),
      .data_o(start_past)
  );

  for (genvar bit_index = 0; bit_index < IdBits; bit_index++) begin : g_start_id_past
    au_fv_step_delay u_delay (
        .data_i(start_id[bit_index]),
        .data_o(start_id_past[bit_index])
    );
  end

  assign pclk_rose = pclk_i && !pclk_past;
  assign clk_rose = clk_i && !clk_past;
  assign presetn_held = presetn && presetn_past;

  // Note, for every transfer, an access since its setup and the last core
  // reset. The flags change at solver steps because the setup is seen at
  // pclk_i edges, the access at clk_i edges and the reset at any step.
  logic [Ids-1:0] performed;
  logic [Ids-1:0] performed_d;

  always_comb begin
    performed_d = performed;
    if (pclk_rose && setup_past) performed_d[transfer_id_q] = 1'b0;
    if (clk_rose && start_past) performed_d[start_id_past] = 1'b1;
    if (!rst_n) performed_d = '0;
  end

  for (genvar id = 0; id < Ids; id++) begin : g_performed
    au_fv_step_delay u_delay (
        .data_i(performed_d[id]),
        .data_o(performed[id])
    );
  end

  // Properties
  reg_req_t expected;
  always_comb begin
    expected.write = pwrite_q;
    expected.addr  = paddr_q[ApbAddrWidth-1:2];
    expected.wdata = pwdata_q;
    expected.strb  = pwrite_q ? pstrb_q : '0;
  end

  always_comb begin
    if (reset_done_q) begin
      // Answer with the last access, which served this transfer
      if (pready) begin
        assert (psel_q && penable_q);
        assert (seen_q == expected);
        assert (prdata == answer_q.rdata);
        assert (pslverr == answer_q.error);
      end

      // Serve only the latest transfer or one that an APB reset dropped,
      // never one already answered, never twice between core resets, and a
      // dropped one only before the next core reset
      if (start) begin
        assert ((start_id == transfer_id_q) || aborted_q[start_id]);
        assert (!answered_q[start_id]);
        assert (!performed[start_id]);
        if (aborted_q[start_id]) assert (!reset_since_abort_q[start_id]);
      end

      // Keep the request low between transfers
      if (!transfer_live_q && !aborted_q[transfer_id_q]) assert (!req);
    end

    // Change the front end's decisions only at pclk_i edges
    if (stepped && presetn_held && !pclk_rose) begin
      assert (u_apb.answer == answer_past);
      assert (u_apb.issue == issue_past);
      assert (u_apb.front_req_d == front_req_next_past);
    end
  end

endmodule
