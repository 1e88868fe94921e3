// Entry id queue with several push ports

`include "au_assert.svh"

module au_mshr_id_queue #(
    parameter int unsigned Depth = 8,
    parameter int unsigned Pushes = 1,
    parameter int unsigned IdWidth = 3,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [    Pushes-1:0]              push_valid_i,
    input  logic [    Pushes-1:0][IdWidth-1:0] push_id_i,
    output logic                               pop_valid_o,
    input  logic                               pop_ready_i,
    output logic [   IdWidth-1:0]              pop_id_o,
    output logic                               next_valid_o,
    output logic [   IdWidth-1:0]              next_id_o,
    output logic [CountWidth-1:0]              count_o
);

  localparam int unsigned SumWidth = PointerWidth + 2;
  localparam int unsigned RankWidth = $clog2(Pushes + 1);
  localparam logic [SumWidth-1:0] DepthSum = SumWidth'(Depth);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [RankWidth-1:0] rank_t;

  logic [IdWidth-1:0] storage_q[Depth];
  pointer_t head_d, head_q;
  pointer_t tail_d, tail_q;
  logic [CountWidth-1:0] count_d, count_q;
  pointer_t [Pushes:0] place;
  logic [CountWidth-1:0] count_step[Pushes+2];
  logic [Depth-1:0] tail_select;
  logic [Pushes-1:0] slot_valid;
  logic [Pushes-1:0][IdWidth-1:0] slot_id;
  rank_t push_count;
  logic pop_fire;

  // Wrap a pointer advanced by less than Depth
  function automatic pointer_t wrap(logic [SumWidth-1:0] sum);
    return (sum >= DepthSum) ? PointerWidth'(sum - DepthSum) : PointerWidth'(sum);
  endfunction

  // Place the pushes of a cycle at the tail and the places after it. The
  // places and the count steps come from registers alone, so the late push
  // valids only pick among them and never pass through an adder.
  always_comb begin
    for (int n = 0; n <= Pushes; n++) begin
      place[n] = wrap(SumWidth'(tail_q) + SumWidth'(n));
    end
    count_step[0] = count_q - 1'b1;
    for (int n = 0; n <= Pushes; n++) begin
      count_step[n+1] = count_q + CountWidth'(n);
    end
  end

  always_comb begin
    tail_select = '0;
    tail_select[tail_q] = 1'b1;
  end

  // Pack the valid pushes in port order, the first into slot 0
  always_comb begin
    push_count = '0;
    slot_id = '0;
    for (int k = 0; k < Pushes; k++) begin
      if (push_valid_i[k]) begin
        slot_id[push_count] = push_id_i[k];
        push_count = push_count + 1'b1;
      end
    end
    for (int n = 0; n < Pushes; n++) begin
      slot_valid[n] = (push_count > rank_t'(n));
    end
  end

  assign pop_valid_o = (count_q != '0);
  assign pop_id_o = storage_q[head_q];
  assign pop_fire = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  // Next pointers and count
  always_comb begin
    head_d  = pop_fire ? wrap(SumWidth'(head_q) + 1'b1) : head_q;
    tail_d  = place[push_count];
    count_d = count_step[int'(push_count)+int'(!pop_fire)];
  end

  // Head of the next cycle, for a RAM read that must be ready then
  assign next_valid_o = (count_d != '0);

  always_comb begin
    next_id_o = storage_q[head_d];
    for (int n = 0; n < Pushes; n++) begin
      if (slot_valid[n] && (place[n] == head_d)) begin
        next_id_o = slot_id[n];
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  // Write slot n into the place n places after the tail
  for (genvar j = 0; j < Depth; j++) begin : g_place
    logic write;
    logic [IdWidth-1:0] write_id;

    always_comb begin
      write = 1'b0;
      write_id = '0;
      for (int n = 0; n < Pushes; n++) begin
        if (tail_select[(j+Depth-n)%Depth] && slot_valid[n]) begin
          write = 1'b1;
          write_id = slot_id[n];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        storage_q[j] <= write_id;
      end
    end
  end

  // Assertions
  `AU_ASSERT_INIT(size_valid, (Depth >= 2) && (Pushes >= 1) && (Pushes <= Depth))
  `AU_ASSERT_KNOWN(control_known, {push_valid_i, pop_ready_i})
  `AU_ASSERT(no_overflow,
             (SumWidth'(count_q) + SumWidth'(push_count)) <= (DepthSum + SumWidth'(pop_fire)))
  `AU_ASSERT(no_pop_when_empty, pop_fire |-> (count_q != '0))
  `AU_ASSERT(count_in_range, SumWidth'(count_q) <= DepthSum)
  `AU_ASSERT(pointers_in_range, (SumWidth'(head_q) < DepthSum) && (SumWidth'(tail_q) < DepthSum))
  `AU_ASSERT(count_matches_pointers, wrap(SumWidth'(head_q) + SumWidth'(count_q)) == tail_q)
  `AU_ASSERT(pop_stable, (pop_valid_o && !pop_ready_i) |=> (pop_valid_o && $stable(pop_id_o)))
  `AU_ASSERT(next_id_matches, next_valid_o |=> (pop_valid_o && (pop_id_o == $past(next_id_o))))

`ifndef SYNTHESIS
  // Each push lands at the tail plus the number of valid pushes before it
  for (genvar k = 0; k < Pushes; k++) begin : g_push_check
    logic [SumWidth-1:0] earlier_pushes;
    logic pushed_q;
    pointer_t pushed_place_q;
    logic [IdWidth-1:0] pushed_id_q;

    always_comb begin
      earlier_pushes = '0;
      for (int m = 0; m < k; m++) begin
        earlier_pushes = earlier_pushes + SumWidth'(push_valid_i[m]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pushed_q <= 1'b0;
      end else begin
        pushed_q <= push_valid_i[k];
      end
    end

    always_ff @(posedge clk_i) begin
      pushed_place_q <= wrap(SumWidth'(tail_q) + earlier_pushes);
      pushed_id_q <= push_id_i[k];
    end

    `AU_ASSERT(push_stored, pushed_q |-> (storage_q[pushed_place_q] == pushed_id_q))
  end
`endif

endmodule
