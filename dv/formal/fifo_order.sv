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

  // Count the entries the FIFO should hold
  logic [CountWidth:0] model_count_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) model_count_q <= '0;
    else model_count_q <= model_count_q + push_fire - pop_fire;
  end

  // Follow one pushed entry to its pop
  logic tracking_q;
  logic done_q;
  logic [7:0] tracked_data_q;
  logic [CountWidth:0] ahead_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      done_q <= 1'b0;
      ahead_q <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop_fire) begin
        if (ahead_q == 0) begin
          tracking_q <= 1'b0;
          done_q <= 1'b1;
        end
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (push_fire && track_i && !done_q) begin
      tracking_q <= 1'b1;
      tracked_data_q <= push_data_i;
      ahead_q <= model_count_q - pop_fire;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert ({1'b0, count} == model_count_q);
      assert (pop_valid == (model_count_q != 0));
      assert (push_ready == (model_count_q != Depth));
      if (tracking_q) assert (ahead_q < model_count_q);
      if (tracking_q && pop_fire && ahead_q == 0) assert (pop_data == tracked_data_q);
    end
  end

endmodule
