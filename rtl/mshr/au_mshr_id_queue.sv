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
  localparam logic [SumWidth-1:0] DepthSum = SumWidth'(Depth);

  logic [IdWidth-1:0] storage_q[Depth];
  logic [PointerWidth-1:0] head_d, head_q;
  logic [PointerWidth-1:0] tail_d, tail_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic [Pushes-1:0][PointerWidth-1:0] write_pointer;
  logic [SumWidth-1:0] push_count;
  logic pop_fire;

  // Wrap a pointer advanced by less than Depth
  function automatic logic [PointerWidth-1:0] wrap(logic [SumWidth-1:0] sum);
    return (sum >= DepthSum) ? PointerWidth'(sum - DepthSum) : PointerWidth'(sum);
  endfunction

  // Give each valid push the next free place in port order
  always_comb begin
    push_count = '0;
    for (int k = 0; k < Pushes; k++) begin
      write_pointer[k] = wrap(SumWidth'(tail_q) + push_count);
      if (push_valid_i[k]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  assign pop_valid_o = (count_q != '0);
  assign pop_id_o = storage_q[head_q];
  assign pop_fire = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  // Next pointers and count
  always_comb begin
    head_d  = pop_fire ? wrap(SumWidth'(head_q) + 1'b1) : head_q;
    tail_d  = wrap(SumWidth'(tail_q) + push_count);
    count_d = CountWidth'(SumWidth'(count_q) + push_count - SumWidth'(pop_fire));
  end

  // Head of the next cycle, for a RAM read that must be ready then
  assign next_valid_o = (count_d != '0);

  always_comb begin
    next_id_o = storage_q[head_d];
    for (int k = 0; k < Pushes; k++) begin
      if (push_valid_i[k] && (write_pointer[k] == head_d)) begin
        next_id_o = push_id_i[k];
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

  // Storage
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pushes; k++) begin
      if (push_valid_i[k]) begin
        storage_q[write_pointer[k]] <= push_id_i[k];
      end
    end
  end

  // Assertions
  `AU_ASSERT_INIT(size_valid, (Depth >= 2) && (Pushes >= 1) && (Pushes <= Depth))
  `AU_ASSERT_KNOWN(control_known, {push_valid_i, pop_ready_i})
  `AU_ASSERT(no_overflow, (SumWidth'(count_q) + push_count) <= (DepthSum + SumWidth'(pop_fire)))
  `AU_ASSERT(no_pop_when_empty, pop_fire |-> (count_q != '0))
  `AU_ASSERT(count_in_range, SumWidth'(count_q) <= DepthSum)
  `AU_ASSERT(pop_stable, (pop_valid_o && !pop_ready_i) |=> (pop_valid_o && $stable(pop_id_o)))
  `AU_ASSERT(next_id_matches, next_valid_o |=> (pop_valid_o && (pop_id_o == $past(next_id_o))))

endmodule
