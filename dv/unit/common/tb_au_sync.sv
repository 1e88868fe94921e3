// Synchronizer unit test

module tb_au_sync;

  import au_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [2:0] done;

  always #5 clk = !clk;

  sync_bench #(
      .Stages(2),
      .Width(1),
      .ResetValue(1'b0)
  ) u_two (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );
  sync_bench #(
      .Stages(3),
      .Width(4),
      .ResetValue(4'hA)
  ) u_three (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );
  sync_bench #(
      .Stages(4),
      .Width(1),
      .ResetValue(1'b1)
  ) u_four (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );

  initial begin
    progress("sync: reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(300_000);

endmodule

module sync_bench #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  import au_tb_pkg::*;

  logic local_rst_n;
  logic mid_reset = 1'b0;
  logic [Width-1:0] data_in;
  logic [Width-1:0] data_out;
  logic [Width-1:0] history[$];

  assign local_rst_n = rst_ni && !mid_reset;

  au_sync #(
      .Stages    (Stages),
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(local_rst_n),
      .data_i(data_in),
      .data_o(data_out)
  );

  // Expect the input from Stages clocks ago, or the reset value before that
  task automatic restart_model();
    history.delete();
    repeat (Stages) history.push_back(ResetValue);
  endtask

  // Check and drive at a falling edge, then move to the next one
  task automatic cycle();
    check(data_out == history[0], $sformatf(
          "stages %0d output %h expected %h", Stages, data_out, history[0]));
    data_in = Width'($urandom);
    void'(history.pop_front());
    history.push_back(data_in);
    @(negedge clk_i);
  endtask

  initial begin
    done_o  = 1'b0;
    data_in = '0;
    restart_model();
    wait (rst_ni);
    progress($sformatf("sync %0d stages: random input", Stages));
    repeat (2000) cycle();

    // Reset in mid-traffic
    progress($sformatf("sync %0d stages: reset under traffic", Stages));
    @(negedge clk_i);
    mid_reset = 1'b1;
    #1;
    check(data_out == ResetValue, $sformatf("stages %0d reset value", Stages));
    restart_model();
    @(negedge clk_i);
    mid_reset = 1'b0;
    repeat (500) cycle();
    done_o = 1'b1;
  end

endmodule
