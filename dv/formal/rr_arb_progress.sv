// Round-robin progress harness

module rr_arb_progress_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] request_i,
    input logic       advance_i,
    input logic [1:0] watched_i
);

  localparam int unsigned Inputs = 3;

  logic [Inputs-1:0] grant;
  logic [1:0] grant_index;

  au_rr_arb #(
      .Inputs(Inputs)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // One arbitrary input is watched for the whole run
  logic [1:0] watched_q;
  always_ff @(posedge clk_i) begin
    if (first_q) watched_q <= watched_i;
  end
  always_comb assume (watched_i < Inputs);
  always_comb if (!first_q) assume (watched_q < Inputs);

  // A request is held until it is taken, and a taken grant is a grant
  logic [Inputs-1:0] request_q;
  logic [Inputs-1:0] taken_q;
  always_ff @(posedge clk_i) begin
    request_q <= request_i;
    taken_q   <= advance_i ? grant : '0;
  end
  always_comb begin
    if (rst_ni) begin
      assume (!advance_i || (grant != '0));
      if (!first_q) assume ((request_q & ~taken_q & ~request_i) == '0);
    end
  end

  // Count the grants taken by other inputs while the watched one waits
  logic [1:0] passed_q;
  logic waiting;
  assign waiting = request_i[watched_q];
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !waiting || (advance_i && grant[watched_q])) passed_q <= '0;
    else if (advance_i) passed_q <= passed_q + 1'b1;
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (passed_q < Inputs);
      if (waiting && passed_q == Inputs - 1) assert (grant[watched_q]);
    end
  end

endmodule
