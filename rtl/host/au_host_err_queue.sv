// Error event collector

`include "au_assert.svh"

module au_host_err_queue
  import au_pkg::*;
#(
    parameter int unsigned Inputs = 2,
    parameter int unsigned Depth  = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic       [Inputs-1:0] event_valid_i,
    input  err_event_t [Inputs-1:0] event_i,
    output logic                    err_valid_o,
    output err_event_t              err_o
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SumWidth = $clog2(Depth + Inputs + 1) + 1;

  err_event_t storage_q[Depth];
  logic [PointerWidth-1:0] write_pointer_d, write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d, read_pointer_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic [Inputs-1:0] accepted;
  logic [Inputs-1:0][PointerWidth-1:0] slot;
  logic pop;

  function automatic logic [PointerWidth-1:0] advance(logic [PointerWidth-1:0] pointer,
                                                      logic [SumWidth-1:0] steps);
    logic [SumWidth-1:0] sum;
    sum = SumWidth'(pointer) + steps;
    if (sum >= SumWidth'(Depth)) sum = sum - SumWidth'(Depth);
    return sum[PointerWidth-1:0];
  endfunction

  // Give each event a slot in input order while space lasts. Events beyond
  // the free space are dropped, because the log has no backpressure.
  always_comb begin
    logic [SumWidth-1:0] taken;
    taken = '0;
    accepted = '0;
    slot = '0;
    for (int unsigned index = 0; index < Inputs; index++) begin
      if (event_valid_i[index] && (SumWidth'(count_q) + taken < SumWidth'(Depth))) begin
        accepted[index] = 1'b1;
        slot[index] = advance(write_pointer_q, taken);
        taken = taken + 1'b1;
      end
    end
    pop = (count_q != '0);
    write_pointer_d = advance(write_pointer_q, taken);
    read_pointer_d = pop ? advance(read_pointer_q, SumWidth'(1)) : read_pointer_q;
    count_d = CountWidth'(SumWidth'(count_q) + taken - (pop ? SumWidth'(1) : '0));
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

  // Store accepted events
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Inputs; index++) begin
      if (accepted[index]) begin
        storage_q[slot[index]] <= event_i[index];
      end
    end
  end

  assign err_valid_o = pop;
  assign err_o = storage_q[read_pointer_q];

  // Assertions
  `AU_ASSERT_INIT(sizes_valid, (Inputs >= 1) && (Depth >= 1))
  `AU_ASSERT_KNOWN(event_valid_known, event_valid_i)
  `AU_ASSERT(count_in_range, {1'b0, count_q} <= (CountWidth + 1)'(Depth))
  `AU_COVER(event_dropped, |(event_valid_i & ~accepted))

endmodule
