// FIFO tracked-entry harness

module fifo_order_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       push_valid_i,
    input logic [7:0] push_data_i,
    input logic       pop_ready_i,
    input logic       track_i
);

  localparam int unsigned Depth = 3;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic push_ready;
  logic pop_valid;
  logic [7:0] pop_data;
  logic [CountWidth-1:0] count;
  logic push_fire;
  logic pop_fire;

  au_fifo #(
      .T    (logic [7:0]),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  assign push_fire = push_valid_i && push_ready;
  assign pop_fire = pop_valid && pop_ready_i;

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // Follow one pushed entry to its pop, and count the entries
  logic [CountWidth:0] model_count;
  au_fv_queue_tracker #(
      .Depth    (Depth),
      .DataWidth(8)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .push_count_i  ({1'b0, push_fire}),
      .pop_i         (pop_fire),
      .track_i       (push_fire && track_i),
      .track_ahead_i (1'b0),
      .track_data_i  (push_data_i),
      .head_valid_i  (pop_valid),
      .head_data_i   (pop_data),
      .count_o       (model_count),
      .tracking_o    (),
      .tracked_data_o(),
      .ahead_o       ()
  );

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert ({1'b0, count} == model_count);
      assert (push_ready == (model_count != Depth));
    end
  end

endmodule
