// Credit loop harness

module credit_loop_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       enable_i,
    input logic [1:0] consume_i,
    input logic [1:0] release_i
);

  localparam int unsigned Credits = 5;
  localparam int unsigned Lanes = 2;
  localparam int unsigned CountWidth = $clog2(Credits + 1);

  // Cycles after the last release by which every credit is back
  localparam int unsigned ReturnBound = (Credits + Lanes - 1) / Lanes + 1;

  logic [CountWidth-1:0] available;
  logic [Lanes-1:0] credit_return;

  au_credit_tx #(
      .MaxCredits(Credits),
      .Lanes     (Lanes)
  ) u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(credit_return),
      .consume_i      (consume_i),
      .available_o    (available)
  );

  au_credit_rx #(
      .Credits(Credits),
      .Lanes  (Lanes)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .release_i      (release_i),
      .credit_return_o(credit_return)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // Messages held by the receiver, taken off the channel as they arrive
  logic [3:0] held_q;
  logic started_q;
  logic [2:0] quiet_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
      started_q <= 1'b0;
      quiet_q <= '0;
    end else begin
      held_q <= held_q + consume_i - release_i;
      started_q <= started_q || enable_i;
      if (!started_q || release_i != 0) quiet_q <= '0;
      else if (quiet_q != ReturnBound) quiet_q <= quiet_q + 1'b1;
    end
  end

  // Channel rules of the sender and the receiver
  always_comb begin
    if (rst_ni) begin
      assume (consume_i <= available);
      assume (consume_i <= Lanes);
      assume (release_i <= Lanes);
      assume (release_i <= held_q);
      assume (!started_q || enable_i);
      assume (started_q || (consume_i == 0 && release_i == 0));
    end
  end

  // Properties
  logic [CountWidth+1:0] outside;
  assign outside = available + held_q + credit_return[0] + credit_return[1];
  always_comb begin
    if (rst_ni) begin
      assert (outside <= Credits);
      if (quiet_q == ReturnBound) assert (available + held_q == Credits);
    end
  end

endmodule
