// Device-memory home

`include "au_assert.svh"

module au_dm_home
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::*;
  import au_dm_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned Trackers = Cfg.HomeTrackers,
    parameter int unsigned ReadReserve = Trackers / 4,
    parameter int unsigned WriteReserve = Trackers / 4,
    parameter int unsigned StallCycles = 256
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

    // S2M channels
    output logic     s2m_ndr_valid_o,
    output s2m_ndr_t s2m_ndr_o,
    input  logic     s2m_ndr_credit_i,
    output logic     s2m_drs_valid_o,
    output s2m_drs_t s2m_drs_o,
    input  logic     s2m_drs_credit_i,

    // Bias lookup, answered two cycles later
    output logic              home_lookup_valid_o,
    output granule_id_t       home_lookup_granule_o,
    output logic              home_lookup_caching_o,
    input  logic              home_lookup_hold_i,
    input  logic              home_lookup_valid_i,
    input  logic              home_lookup_device_i,
    input  logic        [1:0] home_lookup_flip_i,

    // Flip request and flip end broadcast
    output logic        home_flip_valid_o,
    output granule_id_t home_flip_granule_o,
    input  logic        home_flip_ready_i,
    input  logic        flip_end_valid_i,
    input  granule_id_t flip_end_granule_i,

    // Host operations through the tag pipeline
    output logic         host_op_valid_o,
    input  logic         host_op_ready_i,
    output pipe_op_t     host_op_o,
    input  logic         result_valid_i,
    input  pipe_result_t result_i,
    input  logic         host_line_valid_i,
    input  host_line_t   host_line_i,

    // Lines held by host accesses, for the conflict checks in S1. The write
    // answer leaves out the tracker of the host operation that asks.
    input  line_addr_t  lookup_addr_i,
    input  tracker_id_t lookup_tracker_i,
    output logic        lookup_hit_o,
    output logic        lookup_write_hit_o,
    output logic        release_valid_o,
    output line_addr_t  release_addr_o,

    // Lines held inside the granule the flip engine has blocked, and a caching
    // M2S read of the flip's line range crossing the port
    input  logic       block_valid_i,
    input  line_addr_t block_base_i,
    input  line_addr_t block_mask_i,
    output logic       in_granule_o,
    output logic       m2s_cancel_o,

    // An access of the blocked granule decided as host bias has not yet been
    // taken by the host-path master, registered
    output logic pending_in_granule_o,

    // An M2S message has waited StallCycles cycles for a tracker
    output logic intake_stalled_o,

    // Host-path memory clients, one for reads and one for writes
    output logic        mem_rd_req_valid_o,
    input  logic        mem_rd_req_ready_i,
    output mem_req_t    mem_rd_req_o,
    output logic        mem_wr_req_valid_o,
    input  logic        mem_wr_req_ready_i,
    output mem_req_t    mem_wr_req_o,
    input  logic        mem_rd_rsp_valid_i,
    output logic        mem_rd_rsp_ready_o,
    input  mem_rd_rsp_t mem_rd_rsp_i,
    input  logic        mem_wr_rsp_valid_i,
    output logic        mem_wr_rsp_ready_o,
    input  mem_wr_rsp_t mem_wr_rsp_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned TrackerWidth = (Trackers > 1) ? $clog2(Trackers) : 1;

  typedef logic [TrackerWidth-1:0] index_t;

  // Tracker table
  track_state_e [Trackers-1:0] state_d, state_q;
  track_kind_e [Trackers-1:0] kind_q;
  track_action_e [Trackers-1:0] action_d, action_q;
  logic [Trackers-1:0] caching_q;
  logic [Trackers-1:0] outside_q;
  logic [Trackers-1:0] poison_d, poison_q;
  logic [Trackers-1:0] full_d, full_q;
  logic [Trackers-1:0] holds_line_d, holds_line_q;
  logic [Trackers-1:0] host_pending_d, host_pending_q;
  logic [Trackers-1:0] end_seen_d, end_seen_q;
  logic [Trackers-1:0] release_seen_d, release_seen_q;
  mem_tag_t [Trackers-1:0] tag_q;
  line_addr_t [Trackers-1:0] addr_q;
  granule_id_t [Trackers-1:0] granule_q;
  line_mask_t [Trackers-1:0] mask_q;
  logic [Trackers-1:0] free;
  logic [Trackers-1:0] want_lookup;
  logic [Trackers-1:0] want_flip;
  logic [Trackers-1:0] want_pipe;
  logic [Trackers-1:0] want_issue;
  logic [Trackers-1:0] issue_held;
  logic [Trackers-1:0] want_release;

  // Intake
  logic req_pop;
  m2s_req_t req_head;
  logic req_in_window;
  index_t low_free;
  logic rwd_pop;
  m2s_rwd_t rwd_head;
  logic rwd_in_window;
  index_t high_free;
  logic [RetireSources-1:0] retire_valid;
  logic [RetireSources-1:0] retire_ndr;
  logic [$clog2(Cfg.TxMaxCredits + 1)-1:0] drs_spare;
  logic [$clog2(Cfg.TxMaxCredits + 1)-1:0] ndr_spare;
  logic outside_leave;
  logic drop_valid;
  mem_tag_t drop_tag;
  line_addr_t drop_addr;

  // Bias lookup and flip requests
  logic lookup_any;
  index_t lookup_pick;
  logic answer_valid;
  index_t answer_tracker;
  flip_state_e answer_flip;
  logic flip_load;
  index_t flip_pick;
  logic flip_taken;
  index_t flip_tracker;

  // Pipeline operations
  logic [Trackers-1:0] pipe_grant;
  index_t pipe_pick;
  logic pipe_any;
  logic pipe_load;
  logic pipe_valid_q;
  pipe_op_t pipe_op_q;
  logic result_mine;
  index_t result_tracker;
  index_t line_tracker;

  // Issue stages
  logic issue_fire;
  index_t issue_pick;
  logic first_valid;
  index_t first_tracker;
  logic second_valid;
  logic second_leave;
  logic second_bounce;
  logic second_mem;
  logic second_drs;
  logic second_ndr;
  index_t second_tracker;
  track_action_e second_action;
  line_data_t second_data;
  logic read_full;
  logic write_full;

  // Responses
  logic drs_ready;
  logic ndr_ready;
  logic rd_rsp_fire;
  logic rd_rsp_direct;
  logic wr_rsp_fire;
  logic wr_rsp_direct;
  logic ram_free;
  logic answer_to_ram;
  index_t rd_rsp_tracker;
  index_t wr_rsp_tracker;
  logic drs_full_q;
  logic ndr_full_q;
  logic read_stall_q;

  // Release of held lines
  logic release_any;
  index_t release_pick;
  logic release_frees;
  logic write_release_q;

  // Trackers inside the blocked granule
  logic [Trackers-1:0] in_block;
  logic rd_take;
  logic wr_take;
  logic pending_in_granule_q;

  logic err_valid_q;
  err_event_t err_q;

  // Take M2S requests into free trackers
  au_dm_intake #(
      .Cfg         (Cfg),
      .Trackers    (Trackers),
      .ReadReserve (ReadReserve),
      .WriteReserve(WriteReserve),
      .StallCycles (StallCycles)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .cfg_i           (cfg_i),
      .m2s_req_valid_i (m2s_req_valid_i),
      .m2s_req_i       (m2s_req_i),
      .m2s_req_credit_o(m2s_req_credit_o),
      .m2s_rwd_valid_i (m2s_rwd_valid_i),
      .m2s_rwd_i       (m2s_rwd_i),
      .m2s_rwd_credit_o(m2s_rwd_credit_o),
      .free_i          (free),
      .ram_busy_i      (!ram_free || (mem_rd_rsp_valid_i && !rd_rsp_direct)),
      .retire_valid_i  (retire_valid),
      .retire_ndr_i    (retire_ndr),
      .read_full_i     (read_full),
      .write_full_i    (write_full),
      .err_free_i      (!outside_leave),
      .drs_spare_i     (drs_spare),
      .ndr_spare_i     (ndr_spare),
      .req_pop_o       (req_pop),
      .req_head_o      (req_head),
      .req_in_window_o (req_in_window),
      .req_tracker_o   (low_free),
      .rwd_pop_o       (rwd_pop),
      .rwd_head_o      (rwd_head),
      .rwd_in_window_o (rwd_in_window),
      .rwd_tracker_o   (high_free),
      .drop_valid_o    (drop_valid),
      .drop_tag_o      (drop_tag),
      .drop_addr_o     (drop_addr),
      .stalled_o       (intake_stalled_o)
  );

  // Keep trackers out of the issue stages while their destination is stopped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drs_full_q   <= 1'b0;
      ndr_full_q   <= 1'b0;
      read_stall_q <= 1'b0;
    end else begin
      drs_full_q   <= !drs_ready;
      ndr_full_q   <= !ndr_ready;
      read_stall_q <= mem_rd_rsp_valid_i && !mem_rd_rsp_ready_o;
    end
  end

  always_comb begin
    for (int index = 0; index < Trackers; index++) begin
      case (action_q[index])
        ActionMemRead: issue_held[index] = read_stall_q || read_full;
        ActionMemWrite: issue_held[index] = write_full;
        ActionDrsLine, ActionDrsPoison: issue_held[index] = drs_full_q;
        default: issue_held[index] = ndr_full_q;
      endcase
    end
  end

  // Decode the tracker states. A held line is released once its data is
  // safe: a write's at memory's B, a read's once the line is in the RAM or
  // its DRS is queued, so a starved S2M channel holds no line.
  always_comb begin
    for (int index = 0; index < Trackers; index++) begin
      free[index] = (state_q[index] == TrackFree);
      want_lookup[index] = (state_q[index] == TrackLookup);
      want_flip[index] = (state_q[index] == TrackFlip);
      want_pipe[index] = (state_q[index] == TrackPipe);
      want_issue[index] = (state_q[index] == TrackIssue) && !issue_held[index];
      want_release[index] = holds_line_q[index] &&
          ((state_q[index] == TrackRelease) ||
           ((state_q[index] == TrackIssue) &&
            (action_q[index] inside {ActionDrsLine, ActionNdr})));
    end
  end

  // Look up the bias and request flips
  au_dm_lookup #(
      .Trackers(Trackers)
  ) u_lookup (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .want_lookup_i        (want_lookup),
      .want_flip_i          (want_flip),
      .granule_i            (granule_q),
      .caching_i            (caching_q),
      .lookup_any_o         (lookup_any),
      .lookup_pick_o        (lookup_pick),
      .home_lookup_valid_o  (home_lookup_valid_o),
      .home_lookup_granule_o(home_lookup_granule_o),
      .home_lookup_caching_o(home_lookup_caching_o),
      .home_lookup_hold_i   (home_lookup_hold_i),
      .home_lookup_valid_i  (home_lookup_valid_i),
      .home_lookup_flip_i   (home_lookup_flip_i),
      .answer_valid_o       (answer_valid),
      .answer_tracker_o     (answer_tracker),
      .answer_flip_o        (answer_flip),
      .flip_load_o          (flip_load),
      .flip_pick_o          (flip_pick),
      .flip_taken_o         (flip_taken),
      .flip_tracker_o       (flip_tracker),
      .home_flip_valid_o    (home_flip_valid_o),
      .home_flip_granule_o  (home_flip_granule_o),
      .home_flip_ready_i    (home_flip_ready_i)
  );

  // Load a host operation into the output register
  au_rr_arb #(
      .Inputs(Trackers)
  ) u_pipe_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (want_pipe),
      .advance_i    (pipe_load),
      .grant_o      (pipe_grant),
      .grant_index_o(pipe_pick)
  );

  assign pipe_any  = |want_pipe;
  assign pipe_load = pipe_any && (!pipe_valid_q || host_op_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= 1'b0;
    end else if (pipe_load) begin
      pipe_valid_q <= 1'b1;
    end else if (host_op_ready_i) begin
      pipe_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_load) begin
      pipe_op_q <= '0;
      pipe_op_q.source <= SrcHost;
      pipe_op_q.kind <= (kind_q[pipe_pick] == TrackWrite) ? OpHostWrite : OpHostRead;
      pipe_op_q.policy <= PolicyDirect;
      pipe_op_q.full <= full_q[pipe_pick];
      pipe_op_q.addr <= addr_q[pipe_pick];
      pipe_op_q.tracker <= tracker_id_t'(pipe_pick);
    end
  end

  assign host_op_valid_o = pipe_valid_q;
  assign host_op_o = pipe_op_q;
  assign result_mine = result_valid_i && (result_i.op.source == SrcHost);
  assign result_tracker = index_t'(result_i.op.tracker);
  assign line_tracker = index_t'(host_line_i.tracker);

  // Read the line RAM and send each tracker to its destination
  au_dm_issue #(
      .Trackers(Trackers)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .want_issue_i      (want_issue),
      .action_i          (action_q),
      .kind_i            (kind_q),
      .addr_i            (addr_q),
      .poison_i          (poison_q),
      .full_i            (full_q),
      .mask_i            (mask_q),
      .rwd_pop_i         (rwd_pop),
      .rwd_tracker_i     (high_free),
      .rwd_data_i        (rwd_head.data),
      .host_line_valid_i (host_line_valid_i),
      .host_line_i       (host_line_i),
      .answer_write_i    (answer_to_ram),
      .answer_tracker_i  (rd_rsp_tracker),
      .answer_data_i     (mem_rd_rsp_i.data),
      .issue_fire_o      (issue_fire),
      .issue_pick_o      (issue_pick),
      .first_valid_o     (first_valid),
      .first_tracker_o   (first_tracker),
      .drs_ready_i       (drs_ready),
      .ndr_ready_i       (ndr_ready),
      .second_valid_o    (second_valid),
      .second_leave_o    (second_leave),
      .second_bounce_o   (second_bounce),
      .second_mem_o      (second_mem),
      .second_drs_o      (second_drs),
      .second_ndr_o      (second_ndr),
      .second_tracker_o  (second_tracker),
      .second_action_o   (second_action),
      .second_data_o     (second_data),
      .read_full_o       (read_full),
      .write_full_o      (write_full),
      .mem_rd_req_valid_o(mem_rd_req_valid_o),
      .mem_rd_req_ready_i(mem_rd_req_ready_i),
      .mem_rd_req_o      (mem_rd_req_o),
      .mem_wr_req_valid_o(mem_wr_req_valid_o),
      .mem_wr_req_ready_i(mem_wr_req_ready_i),
      .mem_wr_req_o      (mem_wr_req_o)
  );

  // Queue and send the S2M answers. A read answer that the DRS queue cannot
  // take goes into the line RAM unless a dirty line return writes it.
  assign rd_rsp_tracker = index_t'(mem_rd_rsp_i.tag);
  assign wr_rsp_tracker = index_t'(mem_wr_rsp_i.tag);
  assign ram_free = !(host_line_valid_i && host_line_i.dirty);
  assign answer_to_ram = rd_rsp_fire && !rd_rsp_direct;

  au_dm_send #(
      .Cfg(Cfg)
  ) u_send (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .second_valid_i    (second_valid),
      .second_drs_i      (second_drs),
      .second_ndr_i      (second_ndr),
      .second_action_i   (second_action),
      .second_data_i     (second_data),
      .second_tag_i      (tag_q[second_tracker]),
      .second_poison_i   (poison_q[second_tracker]),
      .drs_ready_o       (drs_ready),
      .ndr_ready_o       (ndr_ready),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid_i),
      .mem_rd_rsp_ready_o(mem_rd_rsp_ready_o),
      .mem_rd_rsp_i      (mem_rd_rsp_i),
      .rd_tag_i          (tag_q[rd_rsp_tracker]),
      .ram_free_i        (ram_free),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_ready_o(mem_wr_rsp_ready_o),
      .wr_tag_i          (tag_q[wr_rsp_tracker]),
      .rd_rsp_fire_o     (rd_rsp_fire),
      .rd_rsp_direct_o   (rd_rsp_direct),
      .wr_rsp_fire_o     (wr_rsp_fire),
      .wr_rsp_direct_o   (wr_rsp_direct),
      .s2m_ndr_valid_o   (s2m_ndr_valid_o),
      .s2m_ndr_o         (s2m_ndr_o),
      .s2m_ndr_credit_i  (s2m_ndr_credit_i),
      .s2m_drs_valid_o   (s2m_drs_valid_o),
      .s2m_drs_o         (s2m_drs_o),
      .s2m_drs_credit_i  (s2m_drs_credit_i),
      .drs_spare_o       (drs_spare),
      .ndr_spare_o       (ndr_spare)
  );

  // Release one held line per cycle
  au_prio_enc #(
      .Width(Trackers)
  ) u_release_enc (
      .request_i(want_release),
      .valid_o  (release_any),
      .index_o  (release_pick)
  );

  assign release_valid_o = release_any;
  assign release_addr_o = addr_q[release_pick];
  assign release_frees = release_any && (state_q[release_pick] == TrackRelease);

  // Trackers freed this cycle, classed by the S2M channel that answers them.
  // A memory answer frees its tracker only when it is queued at once.
  assign retire_valid = {
    release_frees,
    wr_rsp_fire && wr_rsp_direct && !holds_line_q[wr_rsp_tracker],
    rd_rsp_fire && rd_rsp_direct && !holds_line_q[rd_rsp_tracker],
    second_leave && !second_mem && !holds_line_q[second_tracker]
  };
  assign retire_ndr = {
    kind_q[release_pick] != TrackRead,
    kind_q[wr_rsp_tracker] != TrackRead,
    kind_q[rd_rsp_tracker] != TrackRead,
    kind_q[second_tracker] != TrackRead
  };

  // Lines held by host accesses, and by host writes of other trackers
  always_comb begin
    lookup_hit_o = 1'b0;
    lookup_write_hit_o = 1'b0;
    for (int index = 0; index < Trackers; index++) begin
      if (holds_line_q[index] && (addr_q[index] == lookup_addr_i)) begin
        lookup_hit_o = 1'b1;
        if ((kind_q[index] == TrackWrite) && (tracker_id_t'(index) != lookup_tracker_i)) begin
          lookup_write_hit_o = 1'b1;
        end
      end
    end
  end

  // Register the release of a host write's line. It wakes every tracker that
  // waits behind a held line, and the register keeps the release pick off
  // the tracker state paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_release_q <= 1'b0;
    end else begin
      write_release_q <= release_any && (kind_q[release_pick] == TrackWrite);
    end
  end

  // A caching read of the flip's line range at the port cancels a flip to
  // device bias there, so that the flip cannot end before the read's lookup.
  // The flip engine takes it only while the range is valid.
  assign m2s_cancel_o = m2s_req_valid_i &&
                        (m2s_req_i.opcode inside {MemRd, MemInv, MemBiConflict}) &&
                        ((m2s_req_i.snp_type == MemSnpData) || (m2s_req_i.snp_type == MemSnpInv)) &&
                        ((m2s_req_i.addr & block_mask_i) == block_base_i);

  // Lines held inside the blocked granule
  always_comb begin
    for (int index = 0; index < Trackers; index++) begin
      in_block[index] = block_valid_i && ((addr_q[index] & block_mask_i) == block_base_i);
    end
  end

  assign in_granule_o = |(holds_line_q & in_block);

  // A flip to device bias keeps its granule blocked while a request of it,
  // decided as host bias, waits in the issue stages or the memory queues. The
  // answer is registered, and the flip engine waits a cycle for it.
  assign rd_take = mem_rd_req_valid_o && mem_rd_req_ready_i;
  assign wr_take = mem_wr_req_valid_o && mem_wr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_in_granule_q <= 1'b0;
    end else begin
      pending_in_granule_q <= |(host_pending_q & in_block);
    end
  end

  assign pending_in_granule_o = pending_in_granule_q;

  // Tracker state
  always_comb begin
    state_d = state_q;
    action_d = action_q;
    poison_d = poison_q;
    full_d = full_q;
    holds_line_d = holds_line_q;
    host_pending_d = host_pending_q;
    end_seen_d = end_seen_q;
    release_seen_d = release_seen_q;

    // Start a request without data
    if (req_pop) begin
      holds_line_d[low_free] = 1'b0;
      end_seen_d[low_free] = 1'b0;
      poison_d[low_free] = 1'b0;
      full_d[low_free] = 1'b1;
      if (req_in_window) begin
        state_d[low_free] = TrackLookup;
      end else begin
        state_d[low_free]  = TrackIssue;
        action_d[low_free] = (req_head.opcode == MemRd) ? ActionDrsPoison : ActionNdr;
      end
    end

    // Start a write
    if (rwd_pop) begin
      holds_line_d[high_free] = 1'b0;
      end_seen_d[high_free] = 1'b0;
      poison_d[high_free] = rwd_head.poison;
      full_d[high_free] = (rwd_head.mask == '1);
      if (rwd_in_window) begin
        state_d[high_free] = TrackLookup;
      end else begin
        state_d[high_free]  = TrackIssue;
        action_d[high_free] = ActionNdr;
      end
    end

    // Send the lookup
    if (lookup_any) begin
      state_d[lookup_pick] = TrackLookupWait;
      end_seen_d[lookup_pick] = 1'b0;
    end

    // A flip end seen during the lookup makes its answer stale
    if (flip_end_valid_i) begin
      for (int index = 0; index < Trackers; index++) begin
        if (granule_q[index] == flip_end_granule_i) begin
          if (state_q[index] == TrackLookupWait) begin
            end_seen_d[index] = 1'b1;
          end
          if (state_q[index] == TrackFlipWait) begin
            state_d[index] = TrackLookup;
          end
        end
      end
    end

    // Take the lookup answer
    if (answer_valid) begin
      if (end_seen_q[answer_tracker] || (flip_end_valid_i &&
                                         (flip_end_granule_i == granule_q[answer_tracker]))) begin
        state_d[answer_tracker] = TrackLookup;
      end else if (answer_flip == FlipToHost) begin
        state_d[answer_tracker] = TrackFlipWait;
      end else if (home_lookup_device_i) begin
        if (caching_q[answer_tracker]) begin
          state_d[answer_tracker] = TrackFlip;
        end else if (kind_q[answer_tracker] == TrackInv) begin
          state_d[answer_tracker]  = TrackIssue;
          action_d[answer_tracker] = ActionNdr;
        end else begin
          state_d[answer_tracker] = TrackPipe;
        end
      end else begin
        case (kind_q[answer_tracker])
          TrackRead: action_d[answer_tracker] = ActionMemRead;
          TrackWrite: action_d[answer_tracker] = ActionMemWrite;
          default: action_d[answer_tracker] = ActionNdr;
        endcase
        host_pending_d[answer_tracker] = (kind_q[answer_tracker] != TrackInv);
        // A caching read that finds a flip to device bias running has
        // cancelled it with its lookup, and goes on at once like every other
        // host-bias access
        state_d[answer_tracker] = TrackIssue;
      end
    end

    // Flip request loaded and taken
    if (flip_load) begin
      state_d[flip_pick] = TrackFlipSent;
    end
    if (flip_taken) begin
      state_d[flip_tracker] = TrackFlipWait;
    end

    // Host operation loaded
    if (pipe_load) begin
      state_d[pipe_pick] = TrackPipeWait;
      release_seen_d[pipe_pick] = 1'b0;
    end

    // Wake the trackers behind a held line, and note the release for those
    // whose operation is in the pipeline, as it may have looked up the line
    // before the release
    if (write_release_q) begin
      for (int index = 0; index < Trackers; index++) begin
        if (state_q[index] == TrackPipeWait) begin
          release_seen_d[index] = 1'b1;
        end
        if (state_q[index] == TrackLineBusy) begin
          state_d[index] = TrackPipe;
        end
      end
    end

    // S3 outcome. A line held by another tracker's write waits for a release.
    if (result_mine) begin
      if (result_i.outcome == OutcomeDone) begin
        state_d[result_tracker] = TrackLineWait;
        holds_line_d[result_tracker] = 1'b1;
      end else if ((result_i.reason == WaitLine) && !release_seen_q[result_tracker] &&
                   !write_release_q) begin
        state_d[result_tracker] = TrackLineBusy;
      end else begin
        state_d[result_tracker] = TrackPipe;
      end
    end

    // The line after the S3 decision
    if (host_line_valid_i) begin
      if (kind_q[line_tracker] == TrackWrite) begin
        action_d[line_tracker] = ActionMemWrite;
        if (host_line_i.dirty) begin
          full_d[line_tracker] = 1'b1;
          poison_d[line_tracker] = full_q[line_tracker] ? poison_q[line_tracker] :
              (poison_q[line_tracker] || host_line_i.poison);
        end
      end else if (host_line_i.dirty) begin
        action_d[line_tracker] = ActionDrsLine;
        poison_d[line_tracker] = host_line_i.poison;
      end else begin
        action_d[line_tracker] = ActionMemRead;
      end
      state_d[line_tracker] = TrackIssue;
    end

    // Memory requests taken by the host-path master
    if (rd_take) begin
      host_pending_d[index_t'(mem_rd_req_o.tag)] = 1'b0;
    end
    if (wr_take) begin
      host_pending_d[index_t'(mem_wr_req_o.tag)] = 1'b0;
    end

    // Issue stages
    if (issue_fire) begin
      state_d[issue_pick] = TrackIssued;
    end
    if (second_bounce) begin
      state_d[second_tracker] = TrackIssue;
    end
    if (second_leave) begin
      if (second_mem) begin
        state_d[second_tracker] = TrackMemWait;
      end else begin
        state_d[second_tracker] = holds_line_q[second_tracker] ? TrackRelease : TrackFree;
      end
    end

    // Memory answers, queued at once or kept for the issue stages
    if (rd_rsp_fire) begin
      if (rd_rsp_direct) begin
        state_d[rd_rsp_tracker] = holds_line_q[rd_rsp_tracker] ? TrackRelease : TrackFree;
      end else begin
        state_d[rd_rsp_tracker]  = TrackIssue;
        action_d[rd_rsp_tracker] = ActionDrsLine;
        poison_d[rd_rsp_tracker] = mem_rd_rsp_i.poison || mem_rd_rsp_i.error;
      end
    end
    if (wr_rsp_fire) begin
      if (wr_rsp_direct) begin
        state_d[wr_rsp_tracker] = holds_line_q[wr_rsp_tracker] ? TrackRelease : TrackFree;
      end else begin
        state_d[wr_rsp_tracker]  = TrackIssue;
        action_d[wr_rsp_tracker] = ActionNdr;
      end
    end

    // Line released. A tracker in Issue keeps its state and may be picked in
    // the same cycle.
    if (release_any) begin
      holds_line_d[release_pick] = 1'b0;
      if (state_q[release_pick] == TrackRelease) begin
        state_d[release_pick] = TrackFree;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Trackers; index++) begin
        state_q[index] <= TrackFree;
      end
      holds_line_q   <= '0;
      host_pending_q <= '0;
      release_seen_q <= '0;
    end else begin
      state_q <= state_d;
      holds_line_q <= holds_line_d;
      host_pending_q <= host_pending_d;
      release_seen_q <= release_seen_d;
    end
  end

  always_ff @(posedge clk_i) begin
    action_q <= action_d;
    poison_q <= poison_d;
    full_q <= full_d;
    end_seen_q <= end_seen_d;
    if (req_pop) begin
      kind_q[low_free] <= (req_head.opcode == MemRd) ? TrackRead : TrackInv;
      caching_q[low_free] <= (req_head.snp_type == MemSnpData) || (req_head.snp_type == MemSnpInv);
      outside_q[low_free] <= !req_in_window;
      tag_q[low_free] <= req_head.tag;
      addr_q[low_free] <= req_head.addr;
      granule_q[low_free] <= granule_of(req_head.addr, cfg_i);
      mask_q[low_free] <= '0;
    end
    if (rwd_pop) begin
      kind_q[high_free] <= TrackWrite;
      caching_q[high_free] <= 1'b0;
      outside_q[high_free] <= !rwd_in_window;
      tag_q[high_free] <= rwd_head.tag;
      addr_q[high_free] <= rwd_head.addr;
      granule_q[high_free] <= granule_of(rwd_head.addr, cfg_i);
      mask_q[high_free] <= rwd_head.mask;
    end
  end

  // Log an access outside the window as it is answered, and otherwise a
  // dropped message
  assign outside_leave = second_leave && outside_q[second_tracker];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= outside_leave || drop_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q.cls <= ErrProtocol;
    if (outside_leave) begin
      err_q.addr <= addr_q[second_tracker];
      err_q.info <= tag_q[second_tracker];
    end else if (drop_valid) begin
      err_q.addr <= drop_addr;
      err_q.info <= drop_tag;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Trackers whose held line came from a host write, for the checks below
`ifndef SYNTHESIS
  logic [Trackers-1:0] holds_write;

  always_comb begin
    for (int index = 0; index < Trackers; index++) begin
      holds_write[index] = holds_line_q[index] && (kind_q[index] == TrackWrite);
    end
  end
`endif

  // Assertions
  `AU_ASSERT_INIT(
      trackers_fit,
      (Trackers >= 2) && (Trackers <= 2 ** SlotHomeBit) && (Trackers <= 2 ** MemClientTagWidth))
  `AU_ASSERT_KNOWN(control_known, {result_valid_i, host_line_valid_i, flip_end_valid_i,
                                   mem_rd_rsp_valid_i, mem_wr_rsp_valid_i, host_op_ready_i})
  `AU_ASSERT(lookup_answer_waiting, answer_valid |-> (state_q[answer_tracker] == TrackLookupWait))
  `AU_ASSERT(result_no_replay, result_mine |-> (result_i.outcome != OutcomeReplay))
  `AU_ASSERT(
      result_waiting,
      result_mine |-> ((32'(result_i.op.tracker) < Trackers) && (state_q[result_tracker] == TrackPipeWait)))
  `AU_ASSERT(
      line_waiting,
      host_line_valid_i |-> ((32'(host_line_i.tracker) < Trackers) && (state_q[line_tracker] == TrackLineWait)))
  `AU_ASSERT(
      read_answer_waiting,
      mem_rd_rsp_valid_i |-> ((32'(mem_rd_rsp_i.tag) < Trackers) && (state_q[rd_rsp_tracker] == TrackMemWait) && (action_q[rd_rsp_tracker] == ActionMemRead)))
  `AU_ASSERT(
      write_answer_waiting,
      mem_wr_rsp_valid_i |-> ((32'(mem_wr_rsp_i.tag) < Trackers) && (state_q[wr_rsp_tracker] == TrackMemWait) && (action_q[wr_rsp_tracker] == ActionMemWrite)))
  `AU_ASSERT_STABLE_VALID(host_op_held, host_op_valid_o, host_op_ready_i, host_op_o)
  `AU_ASSERT(issue_stage_tracker, first_valid |-> (state_q[first_tracker] == TrackIssued))
  `AU_ASSERT(pending_set_once, answer_valid |-> !host_pending_q[answer_tracker])
  `AU_ASSERT(
      read_take_waiting,
      rd_take |-> (state_q[index_t'(mem_rd_req_o.tag)] == TrackMemWait) && (action_q[index_t'(mem_rd_req_o.tag)] == ActionMemRead))
  `AU_ASSERT(
      write_take_waiting,
      wr_take |-> (state_q[index_t'(mem_wr_req_o.tag)] == TrackMemWait) && (action_q[index_t'(mem_wr_req_o.tag)] == ActionMemWrite))
  `AU_ASSERT(read_answer_after_take, mem_rd_rsp_valid_i |-> !host_pending_q[rd_rsp_tracker])
  `AU_ASSERT(write_answer_after_take, mem_wr_rsp_valid_i |-> !host_pending_q[wr_rsp_tracker])
  for (genvar index = 0; index < Trackers; index++) begin : g_pending
    `AU_ASSERT(
        pending_in_flight,
        host_pending_q[index] |-> (state_q[index] inside {TrackIssue, TrackIssued, TrackMemWait}))
    `AU_ASSERT(pending_not_held, host_pending_q[index] |-> !holds_line_q[index])
    `AU_ASSERT(line_busy_behind_write,
               ((state_q[index] == TrackLineBusy) && !write_release_q) |-> (holds_write != '0))
    `AU_ASSERT(done_clear_of_writes,
               (result_mine && (result_i.outcome == OutcomeDone) && holds_write[index]) |-> (addr_q[index] != addr_q[result_tracker]))
    `AU_ASSERT(write_held_to_answer,
               holds_write[index] |-> ((state_q[index] inside {TrackLineWait, TrackIssued, TrackMemWait, TrackRelease}) || ((state_q[index] == TrackIssue) && (action_q[index] inside {ActionMemWrite, ActionNdr}))))
    `AU_ASSERT(read_held_to_data,
               (holds_line_q[index] && (kind_q[index] == TrackRead)) |-> ((state_q[index] inside {TrackLineWait, TrackIssued, TrackMemWait, TrackRelease}) || ((state_q[index] == TrackIssue) && (action_q[index] inside {ActionMemRead, ActionDrsLine}))))
  end
  `AU_ASSERT(
      owed_answer_kept,
      (mem_wr_rsp_valid_i && !wr_rsp_direct) |-> ((state_d[wr_rsp_tracker] == TrackIssue) && (action_d[wr_rsp_tracker] == ActionNdr)))

endmodule
