// Credit sender and receiver unit test

module tb_au_credit;

  import au_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [2:0] done;

  always #5 clk = !clk;

  // Run several channel shapes in parallel
  credit_bench #(
      .Credits(16),
      .Lanes  (1)
  ) u_single (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );

  credit_bench #(
      .Credits(8),
      .Lanes  (2)
  ) u_dual (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );

  credit_bench #(
      .Credits(2),
      .Lanes  (3)
  ) u_wide (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );

  initial begin
    progress("credit: reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(600_000);

endmodule

// A sender and a receiver joined into one channel with a buffer model
module credit_bench #(
    parameter int unsigned Credits = 16,
    parameter int unsigned Lanes   = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  import au_tb_pkg::*;

  localparam int unsigned CountWidth = $clog2(Credits + 1);
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);

  logic local_rst_n;
  logic mid_reset = 1'b0;
  logic enable;
  logic [LaneCountWidth-1:0] consume;
  logic [LaneCountWidth-1:0] release_count;
  logic [Lanes-1:0] credit_return;
  logic [CountWidth-1:0] available;

  // Model state
  int available_model;
  int owed_model;
  int returns_pending;
  int occupancy;
  bit started;

  assign local_rst_n = rst_ni && !mid_reset;

  au_credit_tx #(
      .MaxCredits(Credits),
      .Lanes     (Lanes)
  ) u_tx (
      .clk_i          (clk_i),
      .rst_ni         (local_rst_n),
      .credit_return_i(credit_return),
      .consume_i      (consume),
      .available_o    (available)
  );

  au_credit_rx #(
      .Credits(Credits),
      .Lanes  (Lanes)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (local_rst_n),
      .enable_i       (enable),
      .release_i      (release_count),
      .credit_return_o(credit_return)
  );

  function automatic int count_ones(logic [Lanes-1:0] value);
    int ones = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      ones += int'(value[lane]);
    end
    return ones;
  endfunction

  function automatic int minimum(int first, int second);
    return (first < second) ? first : second;
  endfunction

  task automatic reset_model();
    available_model = 0;
    owed_model = 0;
    returns_pending = 0;
    occupancy = 0;
    started = 1'b0;
  endtask

  // Compare, drive one cycle and advance the model
  task automatic cycle(int unsigned send_percent, int unsigned release_percent, bit enable_next);
    int returned;
    int sent;
    int freed;
    @(negedge clk_i);

    returned = count_ones(credit_return);
    check(
        int'(available) == available_model, $sformatf(
        "credits %0d lanes %0d available %0d model %0d", Credits, Lanes, available, available_model
        ));
    check(
        returned == returns_pending, $sformatf(
        "credits %0d lanes %0d returned %0d expected %0d", Credits, Lanes, returned, returns_pending
        ));
    check(credit_return == Lanes'((1 << returned) - 1), $sformatf(
          "credits %0d lanes %0d returns not packed from lane 0", Credits, Lanes));
    check(available_model + occupancy + owed_model + returns_pending == (started ? Credits : 0),
          $sformatf("credits %0d lanes %0d credit total", Credits, Lanes));

    // Send only on credits held, free only what is buffered
    sent = 0;
    if ($urandom_range(99) < send_percent) begin
      sent = $urandom_range(minimum(available_model, Lanes));
    end
    freed = 0;
    if ($urandom_range(99) < release_percent) begin
      freed = $urandom_range(minimum(occupancy, Lanes));
    end
    consume = LaneCountWidth'(sent);
    release_count = LaneCountWidth'(freed);
    enable = enable_next;

    available_model = available_model + returned - sent;
    occupancy = occupancy + sent - freed;
    check(occupancy <= Credits, $sformatf("credits %0d lanes %0d buffer overrun", Credits, Lanes));
    returns_pending = minimum(owed_model, Lanes);
    owed_model = owed_model - returns_pending + freed;
    if (enable_next && !started) begin
      owed_model += Credits;
      started = 1'b1;
    end
  endtask

  initial begin
    done_o = 1'b0;
    enable = 1'b0;
    consume = '0;
    release_count = '0;
    reset_model();
    wait (rst_ni);

    // Hold enable low for a while, then start the channel
    progress($sformatf("credit %0d/%0d: enable", Credits, Lanes));
    repeat (10) cycle(0, 0, 1'b0);
    repeat (Credits + 4) cycle(0, 0, 1'b1);
    check(available_model == Credits, $sformatf(
          "credits %0d lanes %0d initial credits", Credits, Lanes));

    // Random traffic
    progress($sformatf("credit %0d/%0d: random traffic", Credits, Lanes));
    repeat (3000) cycle(70, 50, 1'b1);

    // Starve the receiver, then drain it
    progress($sformatf("credit %0d/%0d: starve and drain", Credits, Lanes));
    repeat (3 * Credits) cycle(100, 0, 1'b1);
    check(available_model == 0, $sformatf("credits %0d lanes %0d starved", Credits, Lanes));
    repeat (3 * Credits + 4) cycle(0, 100, 1'b1);
    check(available_model == Credits, $sformatf("credits %0d lanes %0d all returned", Credits, Lanes
          ));

    // Reset in mid-traffic, then send in the first cycle after it
    progress($sformatf("credit %0d/%0d: reset under traffic", Credits, Lanes));
    repeat (20) cycle(70, 50, 1'b1);
    @(negedge clk_i);
    mid_reset = 1'b1;
    enable = 1'b0;
    consume = '0;
    release_count = '0;
    reset_model();
    @(negedge clk_i);
    mid_reset = 1'b0;
    cycle(100, 0, 1'b1);
    repeat (2000) cycle(80, 60, 1'b1);

    // Go idle while the other benches finish
    @(negedge clk_i);
    consume = '0;
    release_count = '0;
    done_o = 1'b1;
  end

endmodule
