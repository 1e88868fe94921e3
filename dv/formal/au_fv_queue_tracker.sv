// Queue tracked-entry checks

module au_fv_queue_tracker #(
    parameter int unsigned Depth = 4,
    parameter int unsigned DataWidth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic [          1:0] push_count_i,
    input  logic                 pop_i,
    input  logic                 track_i,
    input  logic                 track_ahead_i,
    input  logic [DataWidth-1:0] track_data_i,
    input  logic                 head_valid_i,
    input  logic [DataWidth-1:0] head_data_i,
    output logic [ CountWidth:0] count_o,
    output logic                 tracking_o,
    output logic [DataWidth-1:0] tracked_data_o,
    output logic [ CountWidth:0] ahead_o
);

  // Count the entries the queue should hold
  logic [CountWidth:0] model_count_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) model_count_q <= '0;
    else model_count_q <= model_count_q + push_count_i - pop_i;
  end

  // Follow one pushed entry to its pop. A push of the same cycle that goes
  // ahead of the tracked one is counted among the entries before it.
  logic tracking_q;
  logic done_q;
  logic [DataWidth-1:0] tracked_data_q;
  logic [CountWidth:0] ahead_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      done_q <= 1'b0;
      ahead_q <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop_i) begin
        if (ahead_q == 0) begin
          tracking_q <= 1'b0;
          done_q <= 1'b1;
        end
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (track_i && !done_q) begin
      tracking_q <= 1'b1;
      tracked_data_q <= track_data_i;
      ahead_q <= model_count_q + track_ahead_i - pop_i;
    end
  end

  assign count_o = model_count_q;
  assign tracking_o = tracking_q;
  assign tracked_data_o = tracked_data_q;
  assign ahead_o = ahead_q;

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (head_valid_i == (model_count_q != 0));
      if (tracking_q) assert (ahead_q < model_count_q);
      if (tracking_q && pop_i && ahead_q == 0) assert (head_data_i == tracked_data_q);
    end
  end

endmodule
