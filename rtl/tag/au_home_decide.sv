// Host access S3 decision

`include "au_assert.svh"

module au_home_decide
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned Banks = Cfg.NumBanks,
    localparam int unsigned WayIndexWidth = $clog2(Ways)
) (
    // Host access in S3 and what S1 and S2 found
    input logic                         valid_i,
    input pipe_op_t                     op_i,
    input logic                         mshr_hit_i,
    input logic                         evict_hit_i,
    input logic                         write_held_i,
    input logic                         hit_i,
    input logic     [WayIndexWidth-1:0] hit_way_i,
    input logic                         error_i,
    input mesi_e    [         Ways-1:0] states_i,
    input logic     [         Ways-1:0] poisons_i,

    // Snoop slot of the line's bank
    input logic [Banks-1:0] bank_snoop_ready_i,

    // Decision
    output pipe_result_t result_o,
    output logic         array_snoop_valid_o,
    output array_snoop_t array_snoop_o,
    output logic         clean_line_o,

    // Tag update for S4
    output logic                     tag_write_o,
    output logic [WayIndexWidth-1:0] tag_way_o
);

  logic  write;
  logic  bank_ok;
  mesi_e found;
  logic  dirty;
  logic  done;

  assign write   = (op_i.kind == OpHostWrite);
  assign bank_ok = bank_snoop_ready_i[op_i.addr[$clog2(Banks)-1:0]];
  assign found   = hit_i ? states_i[hit_way_i] : StateI;
  assign dirty   = (found == StateM);

  // Retry while the set has an error, the line is in flight, another host
  // write holds the merged line or the slot is busy
  always_comb begin
    result_o = '0;
    result_o.op = op_i;
    result_o.op.way = way_t'(hit_way_i);
    result_o.outcome = OutcomeDone;
    result_o.reason = WaitNone;
    if (error_i) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitRetry;
    end else if (mshr_hit_i) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitMshr;
    end else if (evict_hit_i) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitEvict;
    end else if (write_held_i) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitLine;
    end else if (dirty && !bank_ok) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitBank;
    end
  end

  assign done = valid_i && (result_o.outcome == OutcomeDone);

  // A dirty copy is read through the snoop slot, tagged as the home's
  assign array_snoop_valid_o = done && dirty;
  always_comb begin
    array_snoop_o = '0;
    array_snoop_o.addr = op_i.addr;
    array_snoop_o.way = way_t'(hit_way_i);
    array_snoop_o.poisoned = poisons_i[hit_way_i];
    array_snoop_o.tracker = op_i.tracker;
    array_snoop_o.tracker[SlotHomeBit] = 1'b1;
  end

  // Every other outcome returns no data
  assign clean_line_o = done && !dirty;

  // A write takes the line from the cache
  assign tag_write_o = done && write && (found != StateI);
  assign tag_way_o = hit_way_i;

  // Assertions. The checks on the decision are clocked in the tag pipeline,
  // so that they hold off while the stage registers are in reset.
  `AU_ASSERT_INIT(home_banks_power_of_two, (Banks >= 1) && ((Banks & (Banks - 1)) == 0))

endmodule
