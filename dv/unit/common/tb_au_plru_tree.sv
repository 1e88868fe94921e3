// Tree pseudo-LRU unit test

module tb_au_plru_tree;

  import au_tb_pkg::*;

  logic [3:0] done;

  // Run several way counts in parallel
  plru_bench #(.Ways(2)) u_ways2 (.done_o(done[0]));
  plru_bench #(.Ways(4)) u_ways4 (.done_o(done[1]));
  plru_bench #(.Ways(8)) u_ways8 (.done_o(done[2]));
  plru_bench #(.Ways(16)) u_ways16 (.done_o(done[3]));

  initial begin
    progress("plru: start");
    wait (&done);
    finish();
  end

  // Stop the run at about ten times its length
  initial watchdog(100_000);

endmodule

// Node n has children 2n+1 (lower ways) and 2n+2 (upper ways). A set bit
// sends the victim to the upper half, and a touch points the path away.
module plru_bench #(
    parameter int unsigned Ways = 16
) (
    output logic done_o
);

  import au_tb_pkg::*;

  localparam int unsigned WayWidth = $clog2(Ways);

  logic [Ways-2:0] state;
  logic touch_valid;
  logic [WayWidth-1:0] touch_way;
  logic [Ways-2:0] next_state;
  logic [Ways-1:0] eligible;
  logic victim_valid;
  logic [WayWidth-1:0] victim_way;

  au_plru_tree #(
      .Ways(Ways)
  ) u_dut (
      .state_i       (state),
      .touch_valid_i (touch_valid),
      .touch_way_i   (touch_way),
      .state_o       (next_state),
      .eligible_i    (eligible),
      .victim_valid_o(victim_valid),
      .victim_way_o  (victim_way)
  );

  function automatic logic [Ways-2:0] model_touch(logic [Ways-2:0] bits, int way);
    int node = 0;
    int low = 0;
    int size = Ways;
    while (size > 1) begin
      size = size / 2;
      if (way < low + size) begin
        bits[node] = 1'b1;
        node = 2 * node + 1;
      end else begin
        bits[node] = 1'b0;
        low = low + size;
        node = 2 * node + 2;
      end
    end
    return bits;
  endfunction

  function automatic bit any_eligible(int low, int size);
    for (int way = low; way < low + size; way++) begin
      if (eligible[way]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int model_victim(logic [Ways-2:0] bits);
    int node = 0;
    int low = 0;
    int size = Ways;
    if (!any_eligible(0, Ways)) begin
      return -1;
    end
    while (size > 1) begin
      bit upper;
      size  = size / 2;
      upper = bits[node];
      if (upper && !any_eligible(low + size, size)) begin
        upper = 1'b0;
      end else if (!upper && !any_eligible(low, size)) begin
        upper = 1'b1;
      end
      if (upper) begin
        low  = low + size;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  task automatic apply();
    int expected;
    #1;
    check(next_state == (touch_valid ? model_touch(state, int'(touch_way)) : state), $sformatf(
          "ways %0d state %b touch %0d/%b gave %b", Ways, state, touch_way, touch_valid, next_state
          ));
    expected = model_victim(state);
    check(victim_valid == (expected >= 0), $sformatf("ways %0d victim_valid", Ways));
    if (expected >= 0) begin
      check(int'(victim_way) == expected, $sformatf(
            "ways %0d state %b eligible %b victim %0d expected %0d",
            Ways,
            state,
            eligible,
            victim_way,
            expected
            ));
    end
  endtask

  initial begin
    int victims[Ways];
    done_o = 1'b0;

    // Random state, touches and eligibility
    progress($sformatf("plru %0d: random", Ways));
    for (int round = 0; round < 5000; round++) begin
      state = (Ways - 1)'({$urandom, $urandom});
      touch_valid = $urandom_range(1);
      touch_way = WayWidth'($urandom);
      eligible = ($urandom_range(3) == 0) ? Ways'($urandom) : '1;
      if ($urandom_range(7) == 0) begin
        eligible = Ways'(1) << $urandom_range(Ways - 1);
      end
      if ($urandom_range(31) == 0) begin
        eligible = '0;
      end
      apply();
    end

    // Replace on every victim with all ways eligible, which must visit every
    // way once per Ways misses
    progress($sformatf("plru %0d: miss sequence", Ways));
    state = '0;
    eligible = '1;
    touch_valid = 1'b1;
    foreach (victims[way]) victims[way] = 0;
    for (int round = 0; round < 4 * Ways; round++) begin
      #1;
      touch_way = victim_way;
      victims[victim_way]++;
      apply();
      state = next_state;
    end
    foreach (victims[way]) begin
      check(victims[way] == 4, $sformatf(
            "ways %0d way %0d chosen %0d times in %0d misses", Ways, way, victims[way], 4 * Ways));
    end
    done_o = 1'b1;
  end

endmodule
