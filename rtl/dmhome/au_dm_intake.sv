// Device-memory home intake

`include "au_assert.svh"

module au_dm_intake
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::*;
  import au_dm_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned Trackers = Cfg.HomeTrackers,
    parameter int unsigned ReadReserve = Trackers / 4,
    parameter int unsigned WriteReserve = Trackers / 4,
    parameter int unsigned StallCycles = 256,
    localparam int unsigned TrackerWidth = (Trackers > 1) ? $clog2(Trackers) : 1,
    localparam int unsigned SpareWidth = $clog2(Cfg.TxMaxCredits + 1)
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

    // Free trackers, and the line RAM's write port taken by a line return or
    // a read answer
    input logic [Trackers-1:0] free_i,
    input logic                ram_busy_i,

    // Trackers freed this cycle, and whether each was answered on NDR
    input logic [RetireSources-1:0] retire_valid_i,
    input logic [RetireSources-1:0] retire_ndr_i,

    // S2M credits held beyond the queued messages, and full memory queues
    input logic [SpareWidth-1:0] drs_spare_i,
    input logic [SpareWidth-1:0] ndr_spare_i,
    input logic                  read_full_i,
    input logic                  write_full_i,

    // The home's error register is free for a dropped message
    input logic err_free_i,

    // Requests moved into trackers
    output logic                        req_pop_o,
    output m2s_req_t                    req_head_o,
    output logic                        req_in_window_o,
    output logic     [TrackerWidth-1:0] req_tracker_o,
    output logic                        rwd_pop_o,
    output m2s_rwd_t                    rwd_head_o,
    output logic                        rwd_in_window_o,
    output logic     [TrackerWidth-1:0] rwd_tracker_o,

    // Malformed messages dropped from a buffer head
    output logic       drop_valid_o,
    output mem_tag_t   drop_tag_o,
    output line_addr_t drop_addr_o,

    // A buffer head has waited StallCycles cycles for a tracker
    output logic stalled_o
);

  localparam int unsigned DrsLimit = Trackers - WriteReserve;
  localparam int unsigned NdrLimit = Trackers - ReadReserve;
  localparam int unsigned DrsExtraMax = WriteReserve - 1;
  localparam int unsigned NdrExtraMax = ReadReserve - 1;
  localparam int unsigned HeldWidth = $clog2(Trackers + 1);
  localparam int unsigned ShareWidth = ((HeldWidth > SpareWidth) ? HeldWidth : SpareWidth) + 1;
  localparam int unsigned WaitWidth = $clog2(StallCycles + 1);

  typedef logic [TrackerWidth-1:0] index_t;
  typedef logic [HeldWidth-1:0] held_t;
  typedef logic [ShareWidth-1:0] share_t;
  typedef logic [WaitWidth-1:0] wait_t;

  logic read_head_valid;
  logic read_push_ready;
  m2s_req_t read_head;
  logic inv_head_valid;
  logic inv_push_ready;
  m2s_req_t inv_head;
  logic read_ready;
  logic inv_ready;
  logic pick_inv;
  logic inv_first_q;
  logic rwd_head_valid;
  logic rwd_push_ready;
  logic inv_head_bad;
  logic rwd_head_bad;
  logic inv_drop_want;
  logic rwd_drop_want;
  logic inv_drop;
  logic rwd_drop;
  logic drop_rwd_first_q;
  logic [Trackers-1:0] free_reversed;
  logic low_free_valid;
  logic high_free_valid;
  index_t low_free;
  index_t high_free_reversed;
  index_t high_free;
  held_t drs_held_d, drs_held_q;
  held_t ndr_held_d, ndr_held_q;
  held_t  drs_retired;
  held_t  ndr_retired;
  share_t drs_extra;
  share_t ndr_extra;
  share_t drs_share;
  share_t ndr_share;
  logic   drs_room;
  logic   ndr_room;
  logic   ndr_room_two;
  wait_t read_wait_d, read_wait_q;
  wait_t inv_wait_d, inv_wait_q;
  wait_t rwd_wait_d, rwd_wait_q;
  logic stalled_d, stalled_q;

  // Buffer both M2S channels and return their credits as they drain. MemRd
  // and MemInv wait apart, so that a MemInv held back by a starved NDR
  // channel lets the reads behind it pass. Both share the channel's credits,
  // so each buffer is as deep as all of them.
  au_fifo #(
      .T    (m2s_req_t),
      .Depth(Cfg.M2sReqCredits)
  ) u_read_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(m2s_req_valid_i && (m2s_req_i.opcode == MemRd)),
      .push_ready_o(read_push_ready),
      .push_data_i (m2s_req_i),
      .pop_valid_o (read_head_valid),
      .pop_ready_i (req_pop_o && !pick_inv),
      .pop_data_o  (read_head),
      .count_o     ()
  );

  au_fifo #(
      .T    (m2s_req_t),
      .Depth(Cfg.M2sReqCredits)
  ) u_inv_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(m2s_req_valid_i && (m2s_req_i.opcode != MemRd)),
      .push_ready_o(inv_push_ready),
      .push_data_i (m2s_req_i),
      .pop_valid_o (inv_head_valid),
      .pop_ready_i ((req_pop_o && pick_inv) || inv_drop),
      .pop_data_o  (inv_head),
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
      .pop_ready_i (rwd_pop_o || rwd_drop),
      .pop_data_o  (rwd_head_o),
      .count_o     ()
  );

  // A drop from the MemInv buffer can meet a MemRd taking a tracker, so the
  // request channel frees up to two messages in a cycle
  au_credit_rx #(
      .Credits (Cfg.M2sReqCredits),
      .Lanes   (1),
      .Releases(2)
  ) u_req_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (2'(req_pop_o) + 2'(inv_drop)),
      .credit_return_o(m2s_req_credit_o)
  );

  au_credit_rx #(
      .Credits(Cfg.M2sRwdCredits),
      .Lanes  (1)
  ) u_rwd_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (rwd_pop_o || rwd_drop),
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

  // Count the trackers held by each S2M class
  always_comb begin
    drs_retired = '0;
    ndr_retired = '0;
    for (int source = 0; source < RetireSources; source++) begin
      if (retire_valid_i[source] && retire_ndr_i[source]) begin
        ndr_retired = ndr_retired + 1'b1;
      end
      if (retire_valid_i[source] && !retire_ndr_i[source]) begin
        drs_retired = drs_retired + 1'b1;
      end
    end
  end

  assign drs_held_d = drs_held_q + held_t'(req_pop_o && !pick_inv) - drs_retired;
  assign ndr_held_d = ndr_held_q + held_t'(req_pop_o && pick_inv) + held_t'(rwd_pop_o) -
      ndr_retired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drs_held_q <= '0;
      ndr_held_q <= '0;
    end else begin
      drs_held_q <= drs_held_d;
      ndr_held_q <= ndr_held_d;
    end
  end

  // Keep each class out of the other one's reserve, so that a starved S2M
  // channel cannot take the trackers the other kind of request needs. A
  // class may go past its share by the S2M credits already in hand, because
  // those trackers are freed without new credits. It does not while its
  // memory requests back up, because then they are not freed, and it always
  // leaves one tracker to the other class, because a memory that stops
  // taking its requests is only seen once some of them wait.
  assign drs_extra = (share_t'(drs_spare_i) > share_t'(DrsExtraMax)) ? share_t'(DrsExtraMax) :
      share_t'(drs_spare_i);
  assign ndr_extra = (share_t'(ndr_spare_i) > share_t'(NdrExtraMax)) ? share_t'(NdrExtraMax) :
      share_t'(ndr_spare_i);
  assign drs_share = share_t'(DrsLimit) + (read_full_i ? '0 : drs_extra);
  assign ndr_share = share_t'(NdrLimit) + (write_full_i ? '0 : ndr_extra);
  assign drs_room = (share_t'(drs_held_q) < drs_share);
  assign ndr_room = (share_t'(ndr_held_q) < ndr_share);
  assign ndr_room_two = (share_t'(ndr_held_q) + share_t'(1) < ndr_share);

  // Drop heads with an opcode the channel does not carry. They take no
  // tracker, and they leave one at a time through the home's error register.
  assign inv_head_bad = !(inv_head.opcode inside {MemInv, MemBiConflict});
  assign rwd_head_bad = !(rwd_head_o.opcode inside {MemWr, MemWrPtl});
  assign inv_drop_want = inv_head_valid && inv_head_bad;
  assign rwd_drop_want = rwd_head_valid && rwd_head_bad;
  assign inv_drop = inv_drop_want && err_free_i && (!rwd_drop_want || !drop_rwd_first_q);
  assign rwd_drop = rwd_drop_want && err_free_i && (!inv_drop_want || drop_rwd_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_rwd_first_q <= 1'b0;
    end else if (inv_drop || rwd_drop) begin
      drop_rwd_first_q <= inv_drop;
    end
  end

  assign drop_valid_o = inv_drop || rwd_drop;
  assign drop_tag_o = rwd_drop ? rwd_head_o.tag : inv_head.tag;
  assign drop_addr_o = rwd_drop ? rwd_head_o.addr : inv_head.addr;

  // Alternate between MemRd and MemInv when both can go
  assign read_ready = read_head_valid && drs_room;
  assign inv_ready = inv_head_valid && !inv_head_bad && ndr_room;
  assign pick_inv = inv_ready && (!read_ready || inv_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_first_q <= 1'b0;
    end else if (read_ready && inv_ready && low_free_valid) begin
      inv_first_q <= !pick_inv;
    end
  end

  // Hold a write while a line return or a read answer uses the RAM write
  // port, and while a MemInv takes the last tracker of the NDR share
  assign req_head_o = pick_inv ? inv_head : read_head;
  assign req_pop_o = (read_ready || inv_ready) && low_free_valid;
  assign rwd_pop_o = rwd_head_valid && !rwd_head_bad && high_free_valid && ndr_room &&
                     !ram_busy_i && (!req_pop_o || (high_free != low_free)) &&
                     (!(req_pop_o && pick_inv) || ndr_room_two);
  assign req_tracker_o = low_free;
  assign rwd_tracker_o = high_free;

  assign req_in_window_o = in_window(req_head_o.addr, cfg_i, Cfg.BiasGranules);
  assign rwd_in_window_o = in_window(rwd_head_o.addr, cfg_i, Cfg.BiasGranules);

  // Count how long each buffer head has waited for a tracker. The flip
  // engine preempts a flip to device bias for another granule only after
  // such a wait, because until then the host's reads still reach a lookup.
  assign read_wait_d = (!read_head_valid || (req_pop_o && !pick_inv)) ? '0 :
      (read_wait_q == wait_t'(StallCycles)) ? read_wait_q : read_wait_q + 1'b1;
  assign inv_wait_d = (!inv_head_valid || (req_pop_o && pick_inv) || inv_drop) ? '0 :
      (inv_wait_q == wait_t'(StallCycles)) ? inv_wait_q : inv_wait_q + 1'b1;
  assign rwd_wait_d = (!rwd_head_valid || rwd_pop_o || rwd_drop) ? '0 :
      (rwd_wait_q == wait_t'(StallCycles)) ? rwd_wait_q : rwd_wait_q + 1'b1;
  assign stalled_d = (read_wait_d == wait_t'(StallCycles)) ||
                     (inv_wait_d == wait_t'(StallCycles)) ||
                     (rwd_wait_d == wait_t'(StallCycles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= '0;
      inv_wait_q  <= '0;
      rwd_wait_q  <= '0;
      stalled_q   <= 1'b0;
    end else begin
      read_wait_q <= read_wait_d;
      inv_wait_q  <= inv_wait_d;
      rwd_wait_q  <= rwd_wait_d;
      stalled_q   <= stalled_d;
    end
  end

  assign stalled_o = stalled_q;

  // Assertions
  `AU_ASSERT_INIT(
      reserves_fit,
      (ReadReserve >= 1) && (WriteReserve >= 1) && (ReadReserve + WriteReserve <= Trackers))
  `AU_ASSERT(held_matches_table, 32'(drs_held_q) + 32'(ndr_held_q) + $countones(free_i) == Trackers)
  `AU_ASSERT(retire_drs_held, drs_held_q >= drs_retired)
  `AU_ASSERT(retire_ndr_held, ndr_held_q >= ndr_retired)
  `AU_ASSERT(ndr_takes_within_share,
             rwd_pop_o |-> (share_t'(ndr_held_q) + share_t'(req_pop_o && pick_inv) < ndr_share))
  `AU_ASSERT(inv_takes_within_share, (req_pop_o && pick_inv) |-> ndr_room)
  `AU_ASSERT(drs_takes_within_share, (req_pop_o && !pick_inv) |-> drs_room)
  `AU_ASSERT(one_tracker_left, (32'(drs_held_q) < Trackers) && (32'(ndr_held_q) < Trackers))
  `AU_ASSERT_KNOWN(control_known, {m2s_req_valid_i, m2s_rwd_valid_i, req_pop_o, rwd_pop_o})
  `AU_ASSERT(req_buffer_room,
             m2s_req_valid_i |-> ((m2s_req_i.opcode == MemRd) ? read_push_ready : inv_push_ready))
  `AU_ASSERT(rwd_buffer_room, m2s_rwd_valid_i |-> rwd_push_ready)
  `AU_ASSERT(no_m2s_before_init, !init_done_i |-> !(m2s_req_valid_i || m2s_rwd_valid_i))
  `AU_ASSERT_INIT(stall_cycles_legal, StallCycles >= 1)
  `AU_ASSERT(stalled_with_head, stalled_q |-> $past
                                (read_head_valid || inv_head_valid || rwd_head_valid))
  `AU_ASSERT(alloc_distinct, (req_pop_o && rwd_pop_o) |-> (req_tracker_o != rwd_tracker_o))
  `AU_ASSERT(req_tracker_well_formed,
             req_pop_o |-> (req_head_o.opcode inside {MemRd, MemInv, MemBiConflict}))
  `AU_ASSERT(rwd_tracker_well_formed, rwd_pop_o |-> (rwd_head_o.opcode inside {MemWr, MemWrPtl}))
  `AU_ASSERT(drop_with_room, drop_valid_o |-> err_free_i)
  `AU_ASSERT(one_drop, !(inv_drop && rwd_drop))
  `AU_ASSERT(inv_drop_not_taken, inv_drop |-> !(req_pop_o && pick_inv))
  `AU_ASSERT(rwd_drop_not_taken, rwd_drop |-> !rwd_pop_o)

endmodule
