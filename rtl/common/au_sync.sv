// Flop synchronizer

`include "au_assert.svh"

module au_sync #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Stages-1:0][Width-1:0] stage_q;

  // Shift through the chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], data_i};
    end
  end

  assign data_o = stage_q[Stages-1];

  // Assertions
  `AU_ASSERT_INIT(stages_enough, Stages >= 2)
  `AU_ASSERT_KNOWN(output_known, data_o)

endmodule
