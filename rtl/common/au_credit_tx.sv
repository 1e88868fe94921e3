// Credit counter at a channel sender

`include "au_assert.svh"

module au_credit_tx #(
    parameter int unsigned MaxCredits = 16,
    parameter int unsigned Lanes = 1,
    localparam int unsigned CountWidth = $clog2(MaxCredits + 1),
    localparam int unsigned LaneCountWidth = $clog2(Lanes + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic [         Lanes-1:0] credit_return_i,
    input  logic [LaneCountWidth-1:0] consume_i,
    output logic [    CountWidth-1:0] available_o
);

  // The sum is one bit wider so that an overflow shows in the assertion
  localparam int unsigned SumWidth = $clog2(MaxCredits + Lanes + 1) + 1;

  logic [CountWidth-1:0] available_d, available_q;
  logic [LaneCountWidth-1:0] returned;
  logic [SumWidth-1:0] sum;

  // Count returned credits
  always_comb begin
    returned = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (credit_return_i[lane]) begin
        returned = returned + 1'b1;
      end
    end
  end

  // Add returns and subtract sends
  assign sum = SumWidth'(available_q) + SumWidth'(returned) - SumWidth'(consume_i);
  assign available_d = sum[CountWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      available_q <= '0;
    end else begin
      available_q <= available_d;
    end
  end

  assign available_o = available_q;

  // Assertions
  `AU_ASSERT_INIT(credits_nonzero, (MaxCredits >= 1) && (Lanes >= 1))
  `AU_ASSERT_KNOWN(inputs_known, {credit_return_i, consume_i})
  `AU_ASSERT(consume_within_available, SumWidth'(consume_i) <= SumWidth'(available_q))
  `AU_ASSERT(credits_bounded, sum <= SumWidth'(MaxCredits))

endmodule
