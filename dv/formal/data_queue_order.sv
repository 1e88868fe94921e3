// Bank queue tracked-entry harness

module data_queue_order_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       first_push_i,
    input logic [7:0] first_data_i,
    input logic       second_push_i,
    input logic [7:0] second_data_i,
    input logic       pop_i,
    input logic       track_i,
    input logic       track_second_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [CountWidth-1:0] free;
  logic head_valid;
  logic [7:0] head;
  logic [Depth-1:0][7:0] ordered;

  au_data_queue #(
      .T    (logic [7:0]),
      .Depth(Depth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_push_i (first_push_i),
      .first_data_i (first_data_i),
      .second_push_i(second_push_i),
      .second_data_i(second_data_i),
      .free_o       (free),
      .head_valid_o (head_valid),
      .head_o       (head),
      .ordered_o    (ordered),
      .pop_i        (pop_i)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // Count the entries the queue should hold
  logic [CountWidth:0] model_count_q;
  logic [1:0] push_count;
  assign push_count = first_push_i + second_push_i;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) model_count_q <= '0;
    else model_count_q <= model_count_q + push_count - pop_i;
  end

  // The bank pushes only into free entries and pops only a valid head
  always_comb begin
    if (rst_ni) begin
      assume (push_count <= free);
      assume (!pop_i || head_valid);
    end
  end

  // Follow one pushed entry, from either push port, to its pop
  logic tracking_q;
  logic done_q;
  logic [7:0] tracked_data_q;
  logic [CountWidth:0] ahead_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      done_q <= 1'b0;
      ahead_q <= '0;
    end else if (tracking_q) begin
      if (pop_i) begin
        if (ahead_q == 0) begin
          tracking_q <= 1'b0;
          done_q <= 1'b1;
        end
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (track_i && !done_q) begin
      if (track_second_i && second_push_i) begin
        tracking_q <= 1'b1;
        tracked_data_q <= second_data_i;
        ahead_q <= model_count_q + first_push_i - pop_i;
      end else if (!track_second_i && first_push_i) begin
        tracking_q <= 1'b1;
        tracked_data_q <= first_data_i;
        ahead_q <= model_count_q - pop_i;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert ({1'b0, free} == Depth - model_count_q);
      assert (head_valid == (model_count_q != 0));
      if (tracking_q) begin
        assert (ahead_q < model_count_q);
        assert (ordered[ahead_q[1:0]] == tracked_data_q);
      end
      if (tracking_q && pop_i && ahead_q == 0) assert (head == tracked_data_q);
    end
  end

endmodule
