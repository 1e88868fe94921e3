// Flop FIFO

`include "au_assert.svh"

module au_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  T                      push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output T                      pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);
  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(Depth - 1);

  T [Depth-1:0] storage_q;
  logic [PointerWidth-1:0] write_pointer_d, write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d, read_pointer_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic push_fire;
  logic pop_fire;

  // push_ready_o depends on the fill level only, not on pop_ready_i, to keep
  // the two sides free of a combinational path. A full FIFO therefore takes no
  // push in the cycle it pops, and Depth 2 is needed for one transfer per
  // cycle. A flush drops every entry and any push in the same cycle, while an
  // entry popped in that cycle has been delivered.
  assign push_ready_o = (count_q != FullCount);
  assign pop_valid_o = (count_q != '0);
  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire = pop_valid_o && pop_ready_i;
  assign pop_data_o = storage_q[read_pointer_q];
  assign count_o = count_q;

  // Next pointers and count
  always_comb begin
    write_pointer_d = write_pointer_q;
    read_pointer_d = read_pointer_q;
    count_d = count_q;

    if (push_fire) begin
      write_pointer_d = (write_pointer_q == LastPointer) ? '0 : write_pointer_q + 1'b1;
    end
    if (pop_fire) begin
      read_pointer_d = (read_pointer_q == LastPointer) ? '0 : read_pointer_q + 1'b1;
    end
    if (push_fire && !pop_fire) begin
      count_d = count_q + 1'b1;
    end else if (!push_fire && pop_fire) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      write_pointer_d = '0;
      read_pointer_d = '0;
      count_d = '0;
    end
  end

  // Control state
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

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_fire && !flush_i) begin
      storage_q[write_pointer_q] <= push_data_i;
    end
  end

  // Assertions
  `AU_ASSERT_INIT(depth_nonzero, Depth >= 1)
  `AU_ASSERT_KNOWN(control_known, {flush_i, push_valid_i, pop_ready_i})
  `AU_ASSERT(count_in_range, {1'b0, count_q} <= (CountWidth + 1)'(Depth))
  `AU_ASSERT(no_push_when_full, push_fire |-> (count_q < FullCount))
  `AU_ASSERT(no_pop_when_empty, pop_fire |-> (count_q != '0))
  `AU_ASSERT(write_pointer_in_range, {1'b0, write_pointer_q} < (PointerWidth + 1)'(Depth))
  `AU_ASSERT(read_pointer_in_range, {1'b0, read_pointer_q} < (PointerWidth + 1)'(Depth))
  `AU_ASSERT(pop_payload_stable,
             (pop_valid_o && !pop_ready_i && !flush_i) |=> (pop_valid_o && $stable(pop_data_o)))

`ifndef SYNTHESIS
  // Follow entries from push to pop
  au_queue_order_check #(
      .T         (T),
      .CountWidth(CountWidth)
  ) u_order_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .push_i     (push_fire),
      .push_data_i(push_data_i),
      .pop_i      (pop_fire),
      .pop_data_i (pop_data_o),
      .count_i    (count_q)
  );
`endif

endmodule
