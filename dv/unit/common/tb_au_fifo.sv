// FIFO unit test

module tb_au_fifo;

  import au_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [3:0] done;

  always #5 clk = !clk;

  // Run every depth in parallel
  fifo_bench #(
      .Depth(1)
  ) u_depth1 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );

  fifo_bench #(
      .Depth(2)
  ) u_depth2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );

  fifo_bench #(
      .Depth(3)
  ) u_depth3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );

  fifo_bench #(
      .Depth(8)
  ) u_depth8 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[3])
  );


  initial begin
    progress("fifo: reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(500_000);

endmodule

module fifo_bench #(
    parameter int unsigned Depth = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  import au_tb_pkg::*;

  typedef struct packed {
    logic [3:0]  tag;
    logic [19:0] payload;
  } entry_t;

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic local_rst_n;
  logic flush;
  logic push_valid;
  logic push_ready;
  entry_t push_data;
  logic pop_valid;
  logic pop_ready;
  entry_t pop_data;
  logic [CountWidth-1:0] count;

  entry_t model[$];
  int unsigned transfers;

  logic mid_reset = 1'b0;

  assign local_rst_n = rst_ni && !mid_reset;

  au_fifo #(
      .T(entry_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (local_rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // Compare outputs with the queue model
  task automatic compare();
    check(count == CountWidth'(model.size()), $sformatf(
          "depth %0d count %0d model %0d", Depth, count, model.size()));
    check(push_ready == (model.size() < Depth), $sformatf("depth %0d push_ready", Depth));
    check(pop_valid == (model.size() > 0), $sformatf("depth %0d pop_valid", Depth));
    if (model.size() > 0) begin
      check(pop_data == model[0], $sformatf(
            "depth %0d pop_data %h model %h", Depth, pop_data, model[0]));
    end
  endtask

  // Drive one cycle and advance the model
  task automatic cycle(int unsigned push_percent, int unsigned pop_percent,
                       int unsigned flush_permille);
    @(negedge clk_i);
    compare();
    push_valid = ($urandom_range(99) < push_percent);
    push_data  = entry_t'($urandom);
    pop_ready  = ($urandom_range(99) < pop_percent);
    flush      = ($urandom_range(999) < flush_permille);
    if (pop_valid && pop_ready) begin
      void'(model.pop_front());
      transfers++;
    end
    if (flush) begin
      model.delete();
    end else if (push_valid && push_ready) begin
      model.push_back(push_data);
    end
  endtask

  initial begin
    done_o = 1'b0;
    flush = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    wait (rst_ni);

    // Random traffic with flushes
    progress($sformatf("fifo depth %0d: random traffic", Depth));
    for (int round = 0; round < 4000; round++) begin
      cycle(60, 50, 5);
    end

    // Fill to the top, then drain
    progress($sformatf("fifo depth %0d: fill and drain", Depth));
    repeat (Depth + 4) cycle(100, 0, 0);
    repeat (Depth + 4) cycle(0, 100, 0);

    // Reset in mid-traffic, then push in the first cycle after it
    progress($sformatf("fifo depth %0d: reset under traffic", Depth));
    repeat (Depth) cycle(100, 0, 0);
    @(negedge clk_i);
    mid_reset  = 1'b1;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    model.delete();
    @(negedge clk_i);
    mid_reset = 1'b0;
    repeat (200) cycle(70, 70, 0);

    // Measure throughput with both sides always ready
    progress($sformatf("fifo depth %0d: throughput", Depth));
    repeat (10) cycle(100, 100, 0);
    transfers = 0;
    repeat (100) cycle(100, 100, 0);
    if (Depth >= 2) begin
      check(transfers == 100, $sformatf("depth %0d moved %0d in 100 cycles", Depth, transfers));
    end else begin
      check(transfers == 50, $sformatf("depth 1 moved %0d in 100 cycles", transfers));
    end

    // Go idle while the other benches finish
    @(negedge clk_i);
    push_valid = 1'b0;
    pop_ready = 1'b0;
    flush = 1'b0;
    done_o = 1'b1;
  end

endmodule
