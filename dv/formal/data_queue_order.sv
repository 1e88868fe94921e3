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

  // Follow one pushed entry, from either push port, to its pop, and count the entries
  logic [CountWidth:0] model_count;
  logic [1:0] push_count;
  logic tracking;
  logic [7:0] tracked_data;
  logic [CountWidth:0] ahead;
  assign push_count = first_push_i + second_push_i;

  au_fv_queue_tracker #(
      .Depth    (Depth),
      .DataWidth(8)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (1'b0),
      .push_count_i  (push_count),
      .pop_i         (pop_i),
      .track_i       (track_i && (track_second_i ? second_push_i : first_push_i)),
      .track_ahead_i (track_second_i && first_push_i),
      .track_data_i  (track_second_i ? second_data_i : first_data_i),
      .head_valid_i  (head_valid),
      .head_data_i   (head),
      .count_o       (model_count),
      .tracking_o    (tracking),
      .tracked_data_o(tracked_data),
      .ahead_o       (ahead)
  );

  // The bank pushes only into free entries and pops only a valid head
  always_comb begin
    if (rst_ni) begin
      assume (push_count <= free);
      assume (!pop_i || head_valid);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert ({1'b0, free} == Depth - model_count);
      if (tracking) assert (ordered[ahead[1:0]] == tracked_data);
    end
  end

endmodule
