// Round-robin arbiter

`include "au_assert.svh"

module au_rr_arb #(
    parameter int unsigned Inputs = 4,
    localparam int unsigned IndexWidth = (Inputs > 1) ? $clog2(Inputs) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [    Inputs-1:0] request_i,
    input  logic                  advance_i,
    output logic [    Inputs-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o
);

  // Inputs above the last taken grant go first
  logic [Inputs-1:0] upper_mask_d, upper_mask_q;
  logic [Inputs-1:0] upper_request;
  logic upper_valid;
  logic any_valid;
  logic [IndexWidth-1:0] upper_index;
  logic [IndexWidth-1:0] any_index;

  assign upper_request = request_i & upper_mask_q;

  // Find the first request above the mask edge and overall
  au_prio_enc #(
      .Width(Inputs)
  ) u_upper_enc (
      .request_i(upper_request),
      .valid_o  (upper_valid),
      .index_o  (upper_index)
  );

  au_prio_enc #(
      .Width(Inputs)
  ) u_any_enc (
      .request_i(request_i),
      .valid_o  (any_valid),
      .index_o  (any_index)
  );

  // Pick the grant
  assign grant_index_o = upper_valid ? upper_index : any_index;

  always_comb begin
    for (int unsigned index = 0; index < Inputs; index++) begin
      grant_o[index] = any_valid && (grant_index_o == IndexWidth'(index));
    end
  end

  // Move the mask past a taken grant
  always_comb begin
    for (int unsigned index = 0; index < Inputs; index++) begin
      upper_mask_d[index] = (IndexWidth'(index) > grant_index_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_mask_q <= '0;
    end else if (advance_i && any_valid) begin
      upper_mask_q <= upper_mask_d;
    end
  end

  // Assertions
  `AU_ASSERT_INIT(inputs_nonzero, Inputs >= 1)
  `AU_ASSERT_KNOWN(control_known, {request_i, advance_i})
  `AU_ASSERT_ONEHOT0(grant_onehot0, grant_o)
  `AU_ASSERT(grant_has_request, (grant_o & ~request_i) == '0)
  `AU_ASSERT(grant_when_requested, (|request_i) |-> (|grant_o))
  `AU_ASSERT(advance_needs_grant, advance_i |-> (|grant_o))

`ifndef SYNTHESIS
  // Count the grants taken by others while each input keeps its request up
  localparam int unsigned PassedWidth = $clog2(Inputs + 1);
  logic [Inputs-1:0][PassedWidth-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Inputs; index++) begin
        if (!request_i[index] || (advance_i && grant_o[index])) begin
          passed_q[index] <= '0;
        end else if (advance_i && (passed_q[index] != PassedWidth'(Inputs))) begin
          passed_q[index] <= passed_q[index] + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < Inputs; index++) begin : g_progress
    `AU_ASSERT(granted_within_bound, 32'(passed_q[index]) < Inputs)
  end
`endif

endmodule
