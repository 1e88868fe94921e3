// Credit returner at a channel receiver

`include "au_assert.svh"

module au_credit_rx #(
    parameter int unsigned Credits = 16,
    parameter int unsigned Lanes = 1,
    parameter int unsigned Releases = Lanes,
    localparam int unsigned LaneCountWidth = $clog2(Lanes + 1),
    localparam int unsigned ReleaseWidth = $clog2(Releases + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic [ReleaseWidth-1:0] release_i,
    output logic [       Lanes-1:0] credit_return_o
);

  localparam int unsigned OwedWidth = $clog2(Credits + 1);
  localparam int unsigned SumWidth = $clog2(Credits + Releases + 1) + 1;

  logic [OwedWidth-1:0] owed_d, owed_q;
  logic [Lanes-1:0] credit_return_d, credit_return_q;
  logic started_q;
  logic start;
  logic [LaneCountWidth-1:0] return_count;
  logic [SumWidth-1:0] owed_wide;
  logic [SumWidth-1:0] sum;

  // Load the initial credits once enable_i rises
  assign start = enable_i && !started_q;

  // Return up to one credit per lane
  assign owed_wide = SumWidth'(owed_q);
  assign return_count = (owed_wide >= SumWidth'(Lanes)) ? LaneCountWidth'(Lanes) :
                                                        owed_wide[LaneCountWidth-1:0];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      credit_return_d[lane] = (LaneCountWidth'(lane) < return_count);
    end
  end

  // Update the owed count
  assign sum = owed_wide - SumWidth'(return_count) + SumWidth'(release_i) +
               (start ? SumWidth'(Credits) : '0);
  assign owed_d = sum[OwedWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      credit_return_q <= '0;
      started_q <= 1'b0;
    end else begin
      owed_q <= owed_d;
      credit_return_q <= credit_return_d;
      started_q <= started_q || enable_i;
    end
  end

  assign credit_return_o = credit_return_q;

  // Assertions
  `AU_ASSERT_INIT(credits_nonzero, (Credits >= 1) && (Lanes >= 1) && (Releases >= Lanes))
  `AU_ASSERT_KNOWN(inputs_known, {enable_i, release_i})
  `AU_ASSERT(owed_bounded, owed_wide <= SumWidth'(Credits))
  `AU_ASSERT(owed_next_bounded, sum <= SumWidth'(Credits))
  `AU_ASSERT(release_within_limit, SumWidth'(release_i) <= SumWidth'(Releases))
  `AU_ASSERT(no_release_before_enable, !started_q |-> (release_i == '0))
  `AU_ASSERT(enable_held, started_q |-> enable_i)
  `AU_ASSERT(owed_returned, (owed_q != '0) |=> (credit_return_q != '0))

endmodule
