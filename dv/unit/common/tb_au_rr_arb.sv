// Round-robin arbiter unit test

module tb_au_rr_arb;

  import au_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [3:0] done;

  always #5 clk = !clk;

  // Run several sizes in parallel
  arb_bench #(
      .Inputs(1)
  ) u_inputs1 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );

  arb_bench #(
      .Inputs(4)
  ) u_inputs4 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );

  arb_bench #(
      .Inputs(5)
  ) u_inputs5 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );

  arb_bench #(
      .Inputs(16)
  ) u_inputs16 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[3])
  );

  initial begin
    progress("arbiter: reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(600_000);

endmodule

module arb_bench #(
    parameter int unsigned Inputs = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  import au_tb_pkg::*;

  localparam int unsigned IndexWidth = (Inputs > 1) ? $clog2(Inputs) : 1;

  logic local_rst_n;
  logic mid_reset = 1'b0;
  logic [Inputs-1:0] request;
  logic advance;
  logic [Inputs-1:0] grant;
  logic [IndexWidth-1:0] grant_index;

  // Index of the last taken grant, or -1 after reset
  int last_taken;
  int wait_cycles[Inputs];

  assign local_rst_n = rst_ni && !mid_reset;

  au_rr_arb #(
      .Inputs(Inputs)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (local_rst_n),
      .request_i    (request),
      .advance_i    (advance),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  // First requester after the last taken grant, wrapping around
  function automatic int expected_winner();
    for (int step = 1; step <= Inputs; step++) begin
      int candidate = (last_taken + step) % Inputs;
      if (last_taken < 0) begin
        candidate = step - 1;
      end
      if (request[candidate]) begin
        return candidate;
      end
    end
    return -1;
  endfunction

  task automatic cycle(int unsigned request_percent, int unsigned advance_percent);
    int winner;
    @(negedge clk_i);
    for (int index = 0; index < Inputs; index++) begin
      request[index] = ($urandom_range(99) < request_percent);
    end
    #1;
    winner = expected_winner();
    if (winner < 0) begin
      check(grant == '0, $sformatf("inputs %0d granted without request", Inputs));
      advance = 1'b0;
    end else begin
      check(grant == (Inputs'(1) << winner), $sformatf(
            "inputs %0d grant %b expected %0d (last %0d, request %b)",
            Inputs,
            grant,
            winner,
            last_taken,
            request
            ));
      check(int'(grant_index) == winner, $sformatf(
            "inputs %0d grant index %0d expected %0d", Inputs, grant_index, winner));
      advance = ($urandom_range(99) < advance_percent);
      if (advance) begin
        last_taken = winner;
      end
    end

    // Track how long each steady request has waited for its grant
    for (int index = 0; index < Inputs; index++) begin
      if (!request[index] || (advance && winner == index)) begin
        wait_cycles[index] = 0;
      end else if (advance) begin
        wait_cycles[index]++;
        check(wait_cycles[index] < Inputs, $sformatf("inputs %0d input %0d starved", Inputs, index
              ));
      end
    end
  endtask

  initial begin
    done_o = 1'b0;
    request = '0;
    advance = 1'b0;
    last_taken = -1;
    foreach (wait_cycles[index]) wait_cycles[index] = 0;
    wait (rst_ni);

    progress($sformatf("arbiter %0d: random requests", Inputs));
    repeat (3000) cycle(40, 70);

    progress($sformatf("arbiter %0d: all requesting", Inputs));
    repeat (500) cycle(100, 100);
    repeat (500) cycle(90, 50);

    // Reset in mid-traffic, then arbitrate in the first cycle after it
    progress($sformatf("arbiter %0d: reset under traffic", Inputs));
    @(negedge clk_i);
    mid_reset = 1'b1;
    advance = 1'b0;
    last_taken = -1;
    foreach (wait_cycles[index]) wait_cycles[index] = 0;
    @(negedge clk_i);
    mid_reset = 1'b0;
    repeat (1000) cycle(60, 80);

    @(negedge clk_i);
    request = '0;
    advance = 1'b0;
    done_o  = 1'b1;
  end

endmodule
