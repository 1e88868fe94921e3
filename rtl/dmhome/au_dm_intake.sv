// Device-memory home intake

`include "au_assert.svh"

module au_dm_intake
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned Trackers = Cfg.HomeTrackers,
    localparam int unsigned TrackerWidth = (Trackers > 1) ? $clog2(Trackers) : 1
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     init_done_i,
    input csr_cfg_t cfg_i,

    // M2S channels
    input  logic     m2s_req_valid_i,
    input  m2s_req_t m2s_req_i,
    output logic     m2s_req_credit_o,
    input  logic     m2s_rwd_valid_i,
    input  m2s_rwd_t m2s_rwd_i,
    output logic     m2s_rwd_credit_o,

    // Free trackers, and the line RAM's write port taken by a line return
    input logic [Trackers-1:0] free_i,
    input logic                ram_busy_i,

    // Requests moved into trackers
    output logic                        req_pop_o,
    output m2s_req_t                    req_head_o,
    output logic                        req_in_window_o,
    output logic     [TrackerWidth-1:0] req_tracker_o,
    output logic                        rwd_pop_o,
    output m2s_rwd_t                    rwd_head_o,
    output logic                        rwd_in_window_o,
    output logic     [TrackerWidth-1:0] rwd_tracker_o
);

  typedef logic [TrackerWidth-1:0] index_t;

  logic req_head_valid;
  logic req_push_ready;
  logic rwd_head_valid;
  logic rwd_push_ready;
  logic [Trackers-1:0] free_reversed;
  logic low_free_valid;
  logic high_free_valid;
  index_t low_free;
  index_t high_free_reversed;
  index_t high_free;

  // Buffer both M2S channels and return their credits as they drain
  au_fifo #(
      .T    (m2s_req_t),
      .Depth(Cfg.M2sReqCredits)
  ) u_req_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(m2s_req_valid_i),
      .push_ready_o(req_push_ready),
      .push_data_i (m2s_req_i),
      .pop_valid_o (req_head_valid),
      .pop_ready_i (req_pop_o),
      .pop_data_o  (req_head_o),
      .count_o     ()
  );

  au_fifo #(
      .T    (m2s_rwd_t),
      .Depth(Cfg.M2sRwdCredits)
  ) u_rwd_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(m2s_rwd_valid_i),
      .push_ready_o(rwd_push_ready),
      .push_data_i (m2s_rwd_i),
      .pop_valid_o (rwd_head_valid),
      .pop_ready_i (rwd_pop_o),
      .pop_data_o  (rwd_head_o),
      .count_o     ()
  );

  au_credit_rx #(
      .Credits(Cfg.M2sReqCredits),
      .Lanes  (1)
  ) u_req_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (req_pop_o),
      .credit_return_o(m2s_req_credit_o)
  );

  au_credit_rx #(
      .Credits(Cfg.M2sRwdCredits),
      .Lanes  (1)
  ) u_rwd_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (rwd_pop_o),
      .credit_return_o(m2s_rwd_credit_o)
  );

  // Find free trackers, requests from the low end and writes from the high end
  always_comb begin
    for (int index = 0; index < Trackers; index++) begin
      free_reversed[index] = free_i[Trackers-1-index];
    end
  end

  au_prio_enc #(
      .Width(Trackers)
  ) u_low_free (
      .request_i(free_i),
      .valid_o  (low_free_valid),
      .index_o  (low_free)
  );

  au_prio_enc #(
      .Width(Trackers)
  ) u_high_free (
      .request_i(free_reversed),
      .valid_o  (high_free_valid),
      .index_o  (high_free_reversed)
  );

  assign high_free = index_t'(Trackers - 1) - high_free_reversed;

  // Hold a write while the pipeline's line return uses the RAM write port
  assign req_pop_o = req_head_valid && low_free_valid;
  assign rwd_pop_o = rwd_head_valid && high_free_valid && !ram_busy_i &&
                     (!req_pop_o || (high_free != low_free));
  assign req_tracker_o = low_free;
  assign rwd_tracker_o = high_free;

  assign req_in_window_o = in_window(req_head_o.addr, cfg_i, Cfg.BiasGranules);
  assign rwd_in_window_o = in_window(rwd_head_o.addr, cfg_i, Cfg.BiasGranules);

  // Assertions
  `AU_ASSERT_KNOWN(control_known, {m2s_req_valid_i, m2s_rwd_valid_i, req_pop_o, rwd_pop_o})
  `AU_ASSERT(req_buffer_room, m2s_req_valid_i |-> req_push_ready)
  `AU_ASSERT(rwd_buffer_room, m2s_rwd_valid_i |-> rwd_push_ready)
  `AU_ASSERT(no_m2s_before_init, !init_done_i |-> !(m2s_req_valid_i || m2s_rwd_valid_i))
  `AU_ASSERT(alloc_distinct, (req_pop_o && rwd_pop_o) |-> (req_tracker_o != rwd_tracker_o))

endmodule
