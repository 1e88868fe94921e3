// Bank request queue

`include "au_assert.svh"

module au_data_queue #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PointerWidth = $clog2(Depth)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  first_push_i,
    input  T                      first_data_i,
    input  logic                  second_push_i,
    input  T                      second_data_i,
    output logic [CountWidth-1:0] free_o,
    output logic                  head_valid_o,
    output T                      head_o,
    output T     [     Depth-1:0] ordered_o,
    input  logic                  pop_i
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  T storage_q[Depth];
  logic [PointerWidth-1:0] write_pointer_d, write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d, read_pointer_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic [PointerWidth-1:0] second_pointer;
  logic [  CountWidth-1:0] push_count;

  // Place the second push behind the first
  assign second_pointer = write_pointer_q + PointerWidth'(first_push_i);
  assign push_count = CountWidth'(first_push_i) + CountWidth'(second_push_i);

  assign free_o = FullCount - count_q;
  assign head_valid_o = (count_q != '0);
  assign head_o = storage_q[read_pointer_q];

  // Show every entry in queue order, the head first
  always_comb begin
    for (int unsigned position = 0; position < Depth; position++) begin
      ordered_o[position] = storage_q[read_pointer_q+PointerWidth'(position)];
    end
  end

  // Advance pointers and count
  always_comb begin
    write_pointer_d = write_pointer_q + PointerWidth'(push_count);
    read_pointer_d = read_pointer_q + PointerWidth'(pop_i);
    count_d = count_q + push_count - CountWidth'(pop_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      write_pointer_q <= write_pointer_d;
      read_pointer_q <= read_pointer_d;
      count_q <= count_d;
    end
  end

  // Store the entries
  always_ff @(posedge clk_i) begin
    if (first_push_i) begin
      storage_q[write_pointer_q] <= first_data_i;
    end
    if (second_push_i) begin
      storage_q[second_pointer] <= second_data_i;
    end
  end

  // Assertions
  `AU_ASSERT_INIT(depth_power_of_two, (Depth >= 2) && ((Depth & (Depth - 1)) == 0))
  `AU_ASSERT_KNOWN(control_known, {first_push_i, second_push_i, pop_i})
  `AU_ASSERT(count_in_range, count_q <= FullCount)
  `AU_ASSERT(no_overflow, push_count <= free_o)
  `AU_ASSERT(no_pop_when_empty, pop_i |-> head_valid_o)
  `AU_ASSERT(head_stable_until_pop, (head_valid_o && !pop_i) |=> $stable(head_o))

`ifndef SYNTHESIS
  // Follow entries from push to pop. Of two pushes in one cycle, the first is
  // the one ahead.
  au_queue_order_check #(
      .T         (T),
      .CountWidth(CountWidth)
  ) u_order_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (first_push_i || second_push_i),
      .push_data_i(first_push_i ? first_data_i : second_data_i),
      .pop_i      (pop_i),
      .pop_data_i (head_o),
      .count_i    (count_q)
  );
`endif

endmodule
