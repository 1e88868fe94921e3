// Device-memory home

`include "au_assert.svh"

module au_dm_home
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::*;
  import au_dm_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned Trackers = Cfg.HomeTrackers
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

    // Lines held by host accesses, for the conflict check in S1
    input  line_addr_t lookup_addr_i,
    output logic       lookup_hit_o,
    output logic       release_valid_o,
    output line_addr_t release_addr_o,

    // Lines held inside the granule the flip engine has blocked
    input  logic       block_valid_i,
    input  line_addr_t block_base_i,
    input  line_addr_t block_mask_i,
    output logic       in_granule_o,

    // Host-path memory client
    output logic        mem_req_valid_o,
    input  logic        mem_req_ready_i,
    output mem_req_t    mem_req_o,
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
  localparam int unsigned TxCountWidth = $clog2(Cfg.TxMaxCredits + 1);
  localparam int unsigned LookupDelay = 2;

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
  logic [Trackers-1:0] cancel_d, cancel_q;
  logic [Trackers-1:0] end_seen_d, end_seen_q;
  mem_tag_t [Trackers-1:0] tag_q;
  line_addr_t [Trackers-1:0] addr_q;
  granule_id_t [Trackers-1:0] granule_q;
  line_mask_t [Trackers-1:0] mask_q;

  // Intake
  logic req_head_valid;
  m2s_req_t req_head;
  logic req_pop;
  logic req_push_ready;
  logic rwd_head_valid;
  m2s_rwd_t rwd_head;
  logic rwd_pop;
  logic rwd_push_ready;
  logic [Trackers-1:0] free;
  logic [Trackers-1:0] free_reversed;
  logic low_free_valid;
  logic high_free_valid;
  index_t low_free;
  index_t high_free_reversed;
  index_t high_free;
  logic req_in_window;
  logic rwd_in_window;

  // Line RAM
  logic ram_write;
  index_t ram_waddr;
  line_data_t ram_wdata;
  line_data_t ram_wmask;
  logic ram_read;
  index_t ram_raddr;
  line_data_t ram_rdata;
  line_data_t merge_mask;

  // Bias lookup
  logic [Trackers-1:0] want_lookup;
  logic [Trackers-1:0] lookup_grant;
  index_t lookup_pick;
  logic lookup_any;
  logic lookup_valid_q;
  index_t lookup_tracker_q;
  granule_id_t lookup_granule_q;
  logic [LookupDelay-1:0] answer_valid_q;
  index_t [LookupDelay-1:0] answer_tracker_q;
  index_t answer_tracker;
  logic answer_valid;
  flip_state_e answer_flip;

  // Flip requests
  logic [Trackers-1:0] want_flip;
  logic [Trackers-1:0] flip_grant;
  index_t flip_pick;
  logic flip_any;
  logic flip_load;
  logic flip_valid_q;
  index_t flip_tracker_q;
  granule_id_t flip_granule_q;

  // Pipeline operations
  logic [Trackers-1:0] want_pipe;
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
  logic [Trackers-1:0] want_issue;
  logic [Trackers-1:0] issue_grant;
  index_t issue_pick;
  logic issue_any;
  logic issue_fire;
  logic first_valid_q;
  index_t first_tracker_q;
  logic second_valid_q;
  index_t second_tracker_q;
  track_action_e second_action_q;
  line_data_t second_data_q;
  logic first_advance;
  logic second_leave;
  logic second_mem;
  logic second_drs;
  logic second_ndr;

  // Responses
  logic drs_push_valid;
  logic drs_push_ready;
  s2m_drs_t drs_push;
  logic drs_head_valid;
  logic drs_send;
  logic [TxCountWidth-1:0] drs_credits;
  logic ndr_push_valid;
  logic ndr_push_ready;
  s2m_ndr_t ndr_push;
  logic ndr_head_valid;
  logic ndr_send;
  logic [TxCountWidth-1:0] ndr_credits;
  logic rd_rsp_fire;
  logic wr_rsp_fire;
  index_t rd_rsp_tracker;
  index_t wr_rsp_tracker;

  // Release of held lines
  logic [Trackers-1:0] want_release;
  logic release_any;
  index_t release_pick;

  logic err_valid_q;
  err_event_t err_q;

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
      .pop_ready_i (req_pop),
      .pop_data_o  (req_head),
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
      .pop_ready_i (rwd_pop),
      .pop_data_o  (rwd_head),
      .count_o     ()
  );

  au_credit_rx #(
      .Credits(Cfg.M2sReqCredits),
      .Lanes  (1)
  ) u_req_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (req_pop),
      .credit_return_o(m2s_req_credit_o)
  );

  au_credit_rx #(
      .Credits(Cfg.M2sRwdCredits),
      .Lanes  (1)
  ) u_rwd_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (rwd_pop),
      .credit_return_o(m2s_rwd_credit_o)
  );

  // Find free trackers, requests from the low end and writes from the high end
  always_comb begin
    for (int index = 0; index < Trackers; index++) begin
      free[index] = (state_q[index] == TrackFree);
      free_reversed[index] = (state_q[Trackers-1-index] == TrackFree);
    end
  end

  au_prio_enc #(
      .Width(Trackers)
  ) u_low_free (
      .request_i(free),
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

  // A write waits while the pipeline's line return uses the RAM write port
  assign req_pop = req_head_valid && low_free_valid;
  assign rwd_pop = rwd_head_valid && high_free_valid && !(host_line_valid_i && host_line_i.dirty) &&
                   (!req_pop || (high_free != low_free));

  assign req_in_window = in_window(req_head.addr, cfg_i, Cfg.BiasGranules);
  assign rwd_in_window = in_window(rwd_head.addr, cfg_i, Cfg.BiasGranules);

  // Pick a tracker for the bias lookup
  always_comb begin
    for (int index = 0; index < Trackers; index++) begin
      want_lookup[index] = (state_q[index] == TrackLookup);
      want_flip[index] = (state_q[index] == TrackFlip);
      want_pipe[index] = (state_q[index] == TrackPipe);
      want_issue[index] = (state_q[index] == TrackIssue);
      want_release[index] = (state_q[index] == TrackRelease);
    end
  end

  au_rr_arb #(
      .Inputs(Trackers)
  ) u_lookup_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (want_lookup),
      .advance_i    (lookup_any),
      .grant_o      (lookup_grant),
      .grant_index_o(lookup_pick)
  );

  assign lookup_any = |want_lookup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      answer_valid_q <= '0;
    end else begin
      lookup_valid_q <= lookup_any;
      answer_valid_q <= {answer_valid_q[LookupDelay-2:0], lookup_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_tracker_q <= lookup_pick;
    lookup_granule_q <= granule_q[lookup_pick];
    answer_tracker_q <= {answer_tracker_q[LookupDelay-2:0], lookup_tracker_q};
  end

  assign home_lookup_valid_o = lookup_valid_q;
  assign home_lookup_granule_o = lookup_granule_q;
  assign answer_valid = answer_valid_q[LookupDelay-1];
  assign answer_tracker = answer_tracker_q[LookupDelay-1];
  assign answer_flip = flip_state_e'(home_lookup_flip_i);

  // Load a flip request into the output register
  au_rr_arb #(
      .Inputs(Trackers)
  ) u_flip_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (want_flip),
      .advance_i    (flip_load),
      .grant_o      (flip_grant),
      .grant_index_o(flip_pick)
  );

  assign flip_any  = |want_flip;
  assign flip_load = flip_any && (!flip_valid_q || home_flip_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_valid_q <= 1'b0;
    end else if (flip_load) begin
      flip_valid_q <= 1'b1;
    end else if (home_flip_ready_i) begin
      flip_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flip_load) begin
      flip_tracker_q <= flip_pick;
      flip_granule_q <= granule_q[flip_pick];
    end
  end

  assign home_flip_valid_o   = flip_valid_q;
  assign home_flip_granule_o = flip_granule_q;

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

  // Pick a tracker for the issue stages
  au_rr_arb #(
      .Inputs(Trackers)
  ) u_issue_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (want_issue),
      .advance_i    (issue_fire),
      .grant_o      (issue_grant),
      .grant_index_o(issue_pick)
  );

  assign issue_any = |want_issue;

  // The first stage reads the line RAM, and the second holds the result until
  // its destination takes it
  assign second_mem = (second_action_q == ActionMemRead) || (second_action_q == ActionMemWrite);
  assign second_drs = (second_action_q == ActionDrsLine) || (second_action_q == ActionDrsPoison);
  assign second_ndr = (second_action_q == ActionNdr);
  assign second_leave = second_valid_q && ((second_mem && mem_req_ready_i) ||
                                           (second_drs && drs_push_ready) ||
                                           (second_ndr && ndr_push_ready));
  assign first_advance = first_valid_q && (!second_valid_q || second_leave);
  assign issue_fire = issue_any && (!first_valid_q || first_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (issue_fire) begin
        first_valid_q <= 1'b1;
      end else if (first_advance) begin
        first_valid_q <= 1'b0;
      end
      if (first_advance) begin
        second_valid_q <= 1'b1;
      end else if (second_leave) begin
        second_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      first_tracker_q <= issue_pick;
    end
    if (first_advance) begin
      second_tracker_q <= first_tracker_q;
      second_action_q <= action_q[first_tracker_q];
      second_data_q <= ram_rdata;
    end
  end

  // Memory request of the second stage
  assign mem_req_valid_o = second_valid_q && second_mem;
  always_comb begin
    mem_req_o = '0;
    mem_req_o.write = (second_action_q == ActionMemWrite);
    mem_req_o.addr = addr_q[second_tracker_q];
    mem_req_o.tag = mem_client_tag_t'(second_tracker_q);
    mem_req_o.poison = poison_q[second_tracker_q];
    mem_req_o.mask = full_q[second_tracker_q] ? '1 : mask_q[second_tracker_q];
    mem_req_o.data = second_data_q;
  end

  // Line RAM: write data at intake, the cached line at its return
  always_comb begin
    for (int index = 0; index < LineBytes; index++) begin
      merge_mask[index*8+:8] = {8{!mask_q[line_tracker][index]}};
    end
  end

  always_comb begin
    ram_write = 1'b0;
    ram_waddr = high_free;
    ram_wdata = rwd_head.data;
    ram_wmask = '1;
    if (host_line_valid_i && host_line_i.dirty) begin
      ram_write = 1'b1;
      ram_waddr = line_tracker;
      ram_wdata = host_line_i.data;
      ram_wmask = (kind_q[line_tracker] == TrackWrite) ? merge_mask : '1;
    end else if (rwd_pop) begin
      ram_write = 1'b1;
    end
  end

  assign ram_read  = issue_fire;
  assign ram_raddr = issue_pick;

  au_ram_1r1w #(
      .Depth(Trackers),
      .Width(LineBits)
  ) u_line_ram (
      .clk_i  (clk_i),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .read_i (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // S2M data: the issue stage goes ahead of read data from memory
  assign rd_rsp_tracker = index_t'(mem_rd_rsp_i.tag);
  assign wr_rsp_tracker = index_t'(mem_wr_rsp_i.tag);
  assign mem_rd_rsp_ready_o = drs_push_ready && !(second_valid_q && second_drs);
  assign rd_rsp_fire = mem_rd_rsp_valid_i && mem_rd_rsp_ready_o;
  assign mem_wr_rsp_ready_o = ndr_push_ready && !(second_valid_q && second_ndr);
  assign wr_rsp_fire = mem_wr_rsp_valid_i && mem_wr_rsp_ready_o;

  always_comb begin
    drs_push_valid = 1'b0;
    drs_push = '0;
    if (second_valid_q && second_drs && drs_push_ready) begin
      drs_push_valid = 1'b1;
      drs_push.tag = tag_q[second_tracker_q];
      drs_push.poison = (second_action_q == ActionDrsPoison) || poison_q[second_tracker_q];
      drs_push.data = (second_action_q == ActionDrsPoison) ? '0 : second_data_q;
    end else if (rd_rsp_fire) begin
      drs_push_valid = 1'b1;
      drs_push.tag = tag_q[rd_rsp_tracker];
      drs_push.poison = mem_rd_rsp_i.poison || mem_rd_rsp_i.error;
      drs_push.data = mem_rd_rsp_i.data;
    end
  end

  always_comb begin
    ndr_push_valid = 1'b0;
    ndr_push = '0;
    ndr_push.opcode = Cmp;
    if (second_valid_q && second_ndr && ndr_push_ready) begin
      ndr_push_valid = 1'b1;
      ndr_push.tag   = tag_q[second_tracker_q];
    end else if (wr_rsp_fire) begin
      ndr_push_valid = 1'b1;
      ndr_push.tag   = tag_q[wr_rsp_tracker];
    end
  end

  au_fifo #(
      .T    (s2m_drs_t),
      .Depth(2)
  ) u_drs_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(drs_push_valid),
      .push_ready_o(drs_push_ready),
      .push_data_i (drs_push),
      .pop_valid_o (drs_head_valid),
      .pop_ready_i (drs_send),
      .pop_data_o  (s2m_drs_o),
      .count_o     ()
  );

  au_fifo #(
      .T    (s2m_ndr_t),
      .Depth(2)
  ) u_ndr_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ndr_push_valid),
      .push_ready_o(ndr_push_ready),
      .push_data_i (ndr_push),
      .pop_valid_o (ndr_head_valid),
      .pop_ready_i (ndr_send),
      .pop_data_o  (s2m_ndr_o),
      .count_o     ()
  );

  // Send on S2M while credits last
  au_credit_tx #(
      .MaxCredits(Cfg.TxMaxCredits),
      .Lanes     (1)
  ) u_drs_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(s2m_drs_credit_i),
      .consume_i      (drs_send),
      .available_o    (drs_credits)
  );

  au_credit_tx #(
      .MaxCredits(Cfg.TxMaxCredits),
      .Lanes     (1)
  ) u_ndr_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(s2m_ndr_credit_i),
      .consume_i      (ndr_send),
      .available_o    (ndr_credits)
  );

  assign drs_send = drs_head_valid && (drs_credits != '0);
  assign ndr_send = ndr_head_valid && (ndr_credits != '0);
  assign s2m_drs_valid_o = drs_send;
  assign s2m_ndr_valid_o = ndr_send;

  // Release one held line per cycle
  au_prio_enc #(
      .Width(Trackers)
  ) u_release_enc (
      .request_i(want_release),
      .valid_o  (release_any),
      .index_o  (release_pick)
  );

  assign release_valid_o = release_any;
  assign release_addr_o  = addr_q[release_pick];

  // Lines held by host accesses
  always_comb begin
    lookup_hit_o = 1'b0;
    for (int index = 0; index < Trackers; index++) begin
      if (holds_line_q[index] && (addr_q[index] == lookup_addr_i)) begin
        lookup_hit_o = 1'b1;
      end
    end
  end

  // Lines held inside the blocked granule
  always_comb begin
    in_granule_o = 1'b0;
    for (int index = 0; index < Trackers; index++) begin
      if (block_valid_i && holds_line_q[index] &&
          ((addr_q[index] & block_mask_i) == block_base_i)) begin
        in_granule_o = 1'b1;
      end
    end
  end

  // Tracker state
  always_comb begin
    state_d = state_q;
    action_d = action_q;
    poison_d = poison_q;
    full_d = full_q;
    holds_line_d = holds_line_q;
    cancel_d = cancel_q;
    end_seen_d = end_seen_q;

    // Start a request without data
    if (req_pop) begin
      holds_line_d[low_free] = 1'b0;
      cancel_d[low_free] = 1'b0;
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
      cancel_d[high_free] = 1'b0;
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
          state_d[answer_tracker]  = TrackFlip;
          cancel_d[answer_tracker] = 1'b0;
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
        // A caching read cancels a flip to device bias and goes on at once
        if ((answer_flip == FlipToDevice) && caching_q[answer_tracker]) begin
          state_d[answer_tracker]  = TrackFlip;
          cancel_d[answer_tracker] = 1'b1;
        end else begin
          state_d[answer_tracker] = TrackIssue;
        end
      end
    end

    // Flip request loaded and taken
    if (flip_load) begin
      state_d[flip_pick] = TrackFlipSent;
    end
    if (flip_valid_q && home_flip_ready_i) begin
      state_d[flip_tracker_q] = cancel_q[flip_tracker_q] ? TrackIssue : TrackFlipWait;
    end

    // Host operation loaded, and its S3 outcome
    if (pipe_load) begin
      state_d[pipe_pick] = TrackPipeWait;
    end
    if (result_mine) begin
      if (result_i.outcome == OutcomeDone) begin
        state_d[result_tracker] = TrackLineWait;
        holds_line_d[result_tracker] = 1'b1;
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

    // Issue stages
    if (issue_fire) begin
      state_d[issue_pick] = TrackIssued;
    end
    if (second_leave) begin
      if (second_mem) begin
        state_d[second_tracker_q] = TrackMemWait;
      end else begin
        state_d[second_tracker_q] = holds_line_q[second_tracker_q] ? TrackRelease : TrackFree;
      end
    end

    // Memory answers
    if (rd_rsp_fire) begin
      state_d[rd_rsp_tracker] = holds_line_q[rd_rsp_tracker] ? TrackRelease : TrackFree;
    end
    if (wr_rsp_fire) begin
      state_d[wr_rsp_tracker] = holds_line_q[wr_rsp_tracker] ? TrackRelease : TrackFree;
    end

    // Line released
    if (release_any) begin
      state_d[release_pick] = TrackFree;
      holds_line_d[release_pick] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Trackers; index++) begin
        state_q[index] <= TrackFree;
      end
      holds_line_q <= '0;
    end else begin
      state_q <= state_d;
      holds_line_q <= holds_line_d;
    end
  end

  always_ff @(posedge clk_i) begin
    action_q <= action_d;
    poison_q <= poison_d;
    full_q <= full_d;
    cancel_q <= cancel_d;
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

  // Log an access outside the window as it is answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= second_leave && outside_q[second_tracker_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (second_leave) begin
      err_q.cls  <= ErrProtocol;
      err_q.addr <= addr_q[second_tracker_q];
      err_q.info <= tag_q[second_tracker_q];
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Assertions
  `AU_ASSERT_INIT(
      trackers_fit,
      (Trackers >= 2) && (Trackers <= MaxTrackers) && (Trackers <= 2 ** MemClientTagWidth))
  `AU_ASSERT_KNOWN(control_known, {m2s_req_valid_i, m2s_rwd_valid_i, result_valid_i,
                                   host_line_valid_i, home_lookup_valid_i, flip_end_valid_i,
                                   mem_rd_rsp_valid_i, mem_wr_rsp_valid_i, host_op_ready_i,
                                   home_flip_ready_i, mem_req_ready_i})
  `AU_ASSERT(req_buffer_room, m2s_req_valid_i |-> req_push_ready)
  `AU_ASSERT(rwd_buffer_room, m2s_rwd_valid_i |-> rwd_push_ready)
  `AU_ASSERT(no_m2s_before_init, !init_done_i |-> !(m2s_req_valid_i || m2s_rwd_valid_i))
  `AU_ASSERT(lookup_answer_aligned, home_lookup_valid_i == answer_valid)
  `AU_ASSERT(lookup_answer_waiting, answer_valid |-> (state_q[answer_tracker] == TrackLookupWait))
  `AU_ASSERT(lookup_flip_legal, answer_valid |-> (home_lookup_flip_i != 2'd3))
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
  `AU_ASSERT(drs_push_room, drs_push_valid |-> drs_push_ready)
  `AU_ASSERT(ndr_push_room, ndr_push_valid |-> ndr_push_ready)
  `AU_ASSERT_STABLE_VALID(host_op_held, host_op_valid_o, host_op_ready_i, host_op_o)
  `AU_ASSERT_STABLE_VALID(flip_held, home_flip_valid_o, home_flip_ready_i, home_flip_granule_o)
  `AU_ASSERT_STABLE_VALID(mem_req_held, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `AU_ASSERT(issue_stage_tracker, first_valid_q |-> (state_q[first_tracker_q] == TrackIssued))
  `AU_ASSERT(alloc_distinct, (req_pop && rwd_pop) |-> (low_free != high_free))

endmodule
