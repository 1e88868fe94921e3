// Queue order checker

`include "au_assert.svh"

`ifndef SYNTHESIS
module au_queue_order_check #(
    parameter type T = logic,
    parameter int unsigned CountWidth = 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  push_i,
    input T                      push_data_i,
    input logic                  pop_i,
    input T                      pop_data_i,
    input logic [CountWidth-1:0] count_i
);

  logic tracking_q;
  logic [CountWidth-1:0] ahead_q;
  T tracked_q;

  // Follow one entry at a time, counting the entries still ahead of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop_i) begin
        tracking_q <= (ahead_q != '0);
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (push_i) begin
      tracking_q <= 1'b1;
      ahead_q <= count_i - CountWidth'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && push_i) begin
      tracked_q <= push_data_i;
    end
  end

  `AU_ASSERT(tracked_entry_held, tracking_q |-> (ahead_q < count_i))
  `AU_ASSERT(tracked_entry_in_order,
             (tracking_q && pop_i && (ahead_q == '0)) |-> (pop_data_i == tracked_q))

endmodule
`endif
