// Device-memory home bias lookup and flip requests

`include "au_assert.svh"

module au_dm_lookup
  import au_pkg::*;
  import au_dm_pkg::*;
#(
    parameter int unsigned Trackers = 32,
    localparam int unsigned TrackerWidth = (Trackers > 1) ? $clog2(Trackers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Trackers that wait for a lookup or a flip, and their granules
    input logic        [Trackers-1:0] want_lookup_i,
    input logic        [Trackers-1:0] want_flip_i,
    input granule_id_t [Trackers-1:0] granule_i,
    input logic        [Trackers-1:0] caching_i,

    // Bias lookup, answered two cycles later
    output logic                           lookup_any_o,
    output logic        [TrackerWidth-1:0] lookup_pick_o,
    output logic                           home_lookup_valid_o,
    output granule_id_t                    home_lookup_granule_o,
    output logic                           home_lookup_caching_o,
    input  logic                           home_lookup_hold_i,
    input  logic                           home_lookup_valid_i,
    input  logic        [             1:0] home_lookup_flip_i,
    output logic                           answer_valid_o,
    output logic        [TrackerWidth-1:0] answer_tracker_o,
    output flip_state_e                    answer_flip_o,

    // Flip request register
    output logic                           flip_load_o,
    output logic        [TrackerWidth-1:0] flip_pick_o,
    output logic                           flip_taken_o,
    output logic        [TrackerWidth-1:0] flip_tracker_o,
    output logic                           home_flip_valid_o,
    output granule_id_t                    home_flip_granule_o,
    input  logic                           home_flip_ready_i
);

  localparam int unsigned LookupDelay = 2;

  typedef logic [TrackerWidth-1:0] index_t;

  logic [Trackers-1:0] lookup_grant;
  logic lookup_valid_q;
  index_t lookup_tracker_q;
  granule_id_t lookup_granule_q;
  logic lookup_caching_q;
  logic [LookupDelay-1:0] answer_valid_q;
  index_t [LookupDelay-1:0] answer_tracker_q;

  logic [Trackers-1:0] flip_grant;
  logic flip_any;
  logic flip_valid_q;
  index_t flip_tracker_q;
  granule_id_t flip_granule_q;

  // Pick a tracker for the bias lookup
  au_rr_arb #(
      .Inputs(Trackers)
  ) u_lookup_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (want_lookup_i),
      .advance_i    (lookup_any_o),
      .grant_o      (lookup_grant),
      .grant_index_o(lookup_pick_o)
  );

  // No lookup in a cycle the flip engine holds, so that it can read the bias
  assign lookup_any_o = (|want_lookup_i) && !home_lookup_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      answer_valid_q <= '0;
    end else begin
      lookup_valid_q <= lookup_any_o;
      answer_valid_q <= {answer_valid_q[LookupDelay-2:0], lookup_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_tracker_q <= lookup_pick_o;
    lookup_granule_q <= granule_i[lookup_pick_o];
    lookup_caching_q <= caching_i[lookup_pick_o];
    answer_tracker_q <= {answer_tracker_q[LookupDelay-2:0], lookup_tracker_q};
  end

  assign home_lookup_valid_o = lookup_valid_q;
  assign home_lookup_granule_o = lookup_granule_q;
  assign home_lookup_caching_o = lookup_caching_q;
  assign answer_valid_o = answer_valid_q[LookupDelay-1];
  assign answer_tracker_o = answer_tracker_q[LookupDelay-1];
  assign answer_flip_o = flip_state_e'(home_lookup_flip_i);

  // Load a flip request into the output register
  au_rr_arb #(
      .Inputs(Trackers)
  ) u_flip_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (want_flip_i),
      .advance_i    (flip_load_o),
      .grant_o      (flip_grant),
      .grant_index_o(flip_pick_o)
  );

  assign flip_any = |want_flip_i;
  assign flip_load_o = flip_any && (!flip_valid_q || home_flip_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_valid_q <= 1'b0;
    end else if (flip_load_o) begin
      flip_valid_q <= 1'b1;
    end else if (home_flip_ready_i) begin
      flip_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flip_load_o) begin
      flip_tracker_q <= flip_pick_o;
      flip_granule_q <= granule_i[flip_pick_o];
    end
  end

  assign flip_taken_o = flip_valid_q && home_flip_ready_i;
  assign flip_tracker_o = flip_tracker_q;
  assign home_flip_valid_o = flip_valid_q;
  assign home_flip_granule_o = flip_granule_q;

  // Assertions
  `AU_ASSERT_KNOWN(control_known, {
                   home_lookup_valid_i, home_flip_ready_i, lookup_any_o, flip_load_o})
  `AU_ASSERT(lookup_answer_aligned, home_lookup_valid_i == answer_valid_o)
  `AU_ASSERT(lookup_flip_legal, answer_valid_o |-> (home_lookup_flip_i != 2'd3))
  `AU_ASSERT_STABLE_VALID(flip_held, home_flip_valid_o, home_flip_ready_i, home_flip_granule_o)

endmodule
