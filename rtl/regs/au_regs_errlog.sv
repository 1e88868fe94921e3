// Error log

`include "au_assert.svh"

module au_regs_errlog
  import au_pkg::*;
  import au_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Events of every unit
    input logic       [ErrSources-1:0] err_valid_i,
    input err_event_t [ErrSources-1:0] err_i,

    // Clears from register writes
    input logic                           clear_valid_i,
    input logic                           clear_overflow_i,
    input logic                           count_clear_i,
    input logic       [ErrSourceBits-1:0] count_clear_class_i,
    input err_count_t                     count_clear_mask_i,

    // First-error record and counters
    output logic                           record_valid_o,
    output logic                           overflow_o,
    output err_class_e                     record_class_o,
    output logic       [ErrSourceBits-1:0] record_source_o,
    output line_addr_t                     record_addr_o,
    output logic       [             15:0] record_info_o,
    output err_count_t [   ErrClasses-1:0] count_o,
    output logic       [   ErrClasses-1:0] class_seen_o
);

  localparam int unsigned IncrementBits = $clog2(ErrSources + 1);

  logic [ErrSources-1:0] event_valid_q;
  err_event_t [ErrSources-1:0] event_q;
  logic [ErrSources-1:0] event_live;
  logic any_event;
  logic multiple_events;
  logic [ErrSources-1:0] first_onehot;
  err_event_t first_event;
  logic [ErrSourceBits-1:0] first_source;
  logic record_kept;
  logic [ErrClasses-1:0][IncrementBits-1:0] increment;

  logic record_valid_d, record_valid_q;
  logic overflow_d, overflow_q;
  err_class_e record_class_q;
  logic [ErrSourceBits-1:0] record_source_q;
  line_addr_t record_addr_q;
  logic [15:0] record_info_q;
  err_count_t [ErrClasses-1:0] count_d, count_q;
  logic [ErrClasses-1:0] class_seen_d, class_seen_q;

  // Register the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
    end else begin
      event_valid_q <= err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    event_q <= err_i;
  end

  // Pick the event of the lowest source
  always_comb begin
    for (int unsigned source = 0; source < ErrSources; source++) begin
      event_live[source] = event_valid_q[source] && (event_q[source].cls != ErrNone);
    end
  end

  assign any_event = |event_live;
  assign multiple_events = (event_live & (event_live - 1'b1)) != '0;
  assign first_onehot = event_live & (~event_live + 1'b1);

  always_comb begin
    first_event  = '0;
    first_source = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      first_event |= event_q[source] & {$bits(err_event_t) {first_onehot[source]}};
      first_source |= ErrSourceBits'(source) & {ErrSourceBits{first_onehot[source]}};
    end
  end

  // Count the events of each class
  always_comb begin
    for (int unsigned cls = 0; cls < ErrClasses; cls++) begin
      increment[cls] = '0;
      for (int unsigned source = 0; source < ErrSources; source++) begin
        increment[cls] += IncrementBits'(event_live[source] &&
                                         (event_q[source].cls == err_class_e'(cls)));
      end
    end
  end

  always_comb begin
    for (int unsigned cls = 0; cls < ErrClasses; cls++) begin
      logic [ErrCountBits:0] sum;
      err_count_t kept;
      kept = count_q[cls];
      if (count_clear_i && (count_clear_class_i == ErrSourceBits'(cls))) begin
        kept = kept & ~count_clear_mask_i;
      end
      sum = {1'b0, kept} + (ErrCountBits + 1)'(increment[cls]);
      count_d[cls] = sum[ErrCountBits] ? {ErrCountBits{1'b1}} : sum[ErrCountBits-1:0];
      class_seen_d[cls] = (increment[cls] != '0);
    end
    count_d[0] = '0;
    class_seen_d[0] = 1'b0;
  end

  // Keep the first event. A clear in the same cycle lets the new one in.
  assign record_kept = record_valid_q && !clear_valid_i;
  assign record_valid_d = record_kept || any_event;
  assign overflow_d = (overflow_q && !clear_overflow_i) || (any_event && record_kept) ||
      multiple_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q  <= 1'b0;
      overflow_q      <= 1'b0;
      record_class_q  <= ErrNone;
      record_source_q <= '0;
      record_addr_q   <= '0;
      record_info_q   <= '0;
      count_q         <= '0;
      class_seen_q    <= '0;
    end else begin
      record_valid_q <= record_valid_d;
      overflow_q     <= overflow_d;
      count_q        <= count_d;
      class_seen_q   <= class_seen_d;
      if (any_event && !record_kept) begin
        record_class_q  <= first_event.cls;
        record_source_q <= first_source;
        record_addr_q   <= first_event.addr;
        record_info_q   <= first_event.info;
      end
    end
  end

  assign record_valid_o = record_valid_q;
  assign overflow_o = overflow_q;
  assign record_class_o = record_class_q;
  assign record_source_o = record_source_q;
  assign record_addr_o = record_addr_q;
  assign record_info_o = record_info_q;
  assign count_o = count_q;
  assign class_seen_o = class_seen_q;

  // Assertions
  `AU_ASSERT_INIT(sources_fit, ErrSources <= (1 << ErrSourceBits))
  `AU_ASSERT_INIT(classes_fit, ErrClasses == (1 << $bits(err_class_e)))
  `AU_ASSERT_KNOWN(event_valid_known, err_valid_i)
  `AU_ASSERT(class_none_never_valid, !(|(event_valid_q & ~event_live)))
  `AU_ASSERT_ONEHOT0(first_one_source, first_onehot)
  `AU_ASSERT(record_held, (record_valid_q && !clear_valid_i) |=> $stable(record_addr_q))

  for (genvar source = 0; source < ErrSources; source++) begin : g_source_check
    `AU_ASSERT(event_known, event_valid_q[source] |-> !$isunknown(event_q[source]))
  end

  for (genvar cls = 1; cls < ErrClasses; cls++) begin : g_class_check
    `AU_ASSERT(counter_never_wraps,
               (count_q[cls] == {ErrCountBits{1'b1}} && !count_clear_i) |=>
               (count_q[cls] == {ErrCountBits{1'b1}}))
  end

  `AU_COVER(two_events_one_cycle, multiple_events)

endmodule
