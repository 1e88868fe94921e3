// Solver step delay

// Read with read_verilog -formal, because the slang front end does not take
// the gclk attribute that clocks a flop on every solver step.
module au_fv_step_delay (
    input  wire data_i,
    output reg  data_o
);

  (* gclk *) reg global_clock;

  initial data_o = 1'b0;

  always @(posedge global_clock) data_o <= data_i;

endmodule
