// Tag array reset sequencer

`include "au_assert.svh"

module au_tag_init #(
    parameter int unsigned Sets = 2048,
    localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                write_o,
    output logic [SetWidth-1:0] set_o,
    output logic                done_o
);

  localparam logic [SetWidth-1:0] LastSet = SetWidth'(Sets - 1);

  logic [SetWidth-1:0] set_q;
  logic done_q;

  // Walk every set once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q  <= '0;
      done_q <= 1'b0;
    end else if (!done_q) begin
      set_q <= set_q + 1'b1;
      if (set_q == LastSet) begin
        done_q <= 1'b1;
      end
    end
  end

  assign write_o = !done_q;
  assign set_o   = set_q;
  assign done_o  = done_q;

  // Assertions
  `AU_ASSERT_INIT(sets_power_of_two, (Sets >= 2) && ((Sets & (Sets - 1)) == 0))
  `AU_ASSERT(done_stays, done_q |=> done_q)

endmodule
