// Host request agent

`include "au_assert.svh"

module au_host_agent
  import au_pkg::*;
  import au_cxl_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned ReqLanes = Cfg.D2hReqLanes,
    localparam int unsigned RspLanes = Cfg.H2dRspLanes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // D2H channels
    output logic      [ReqLanes-1:0] d2h_req_valid_o,
    output d2h_req_t  [ReqLanes-1:0] d2h_req_o,
    input  logic      [ReqLanes-1:0] d2h_req_credit_i,
    output logic                     d2h_rsp_valid_o,
    output d2h_rsp_t                 d2h_rsp_o,
    input  logic                     d2h_rsp_credit_i,
    output logic                     d2h_data_valid_o,
    output d2h_data_t                d2h_data_o,
    input  logic                     d2h_data_credit_i,

    // H2D channels
    input  logic                     h2d_req_valid_i,
    input  h2d_req_t                 h2d_req_i,
    output logic                     h2d_req_credit_o,
    input  logic      [RspLanes-1:0] h2d_rsp_valid_i,
    input  h2d_rsp_t  [RspLanes-1:0] h2d_rsp_i,
    output logic      [RspLanes-1:0] h2d_rsp_credit_o,
    input  logic                     h2d_data_valid_i,
    input  h2d_data_t                h2d_data_i,
    output logic                     h2d_data_credit_o,

    // Requests from the MSHR file and the eviction buffer
    input  logic     mshr_req_valid_i,
    output logic     mshr_req_ready_o,
    input  d2h_req_t mshr_req_i,
    input  logic     evict_req_valid_i,
    output logic     evict_req_ready_o,
    input  d2h_req_t evict_req_i,

    // Recalls of a flip to device bias, and their GOs
    input  logic                    recall_valid_i,
    output logic                    recall_ready_o,
    input  d2h_req_t                recall_i,
    output logic     [RspLanes-1:0] recall_go_valid_o,
    output h2d_rsp_t [RspLanes-1:0] recall_go_o,

    // Responses and data toward the MSHR file
    output logic       [    RspLanes-1:0] mshr_go_valid_o,
    output mshr_go_t   [    RspLanes-1:0] mshr_go_o,
    output logic                          mshr_data_valid_o,
    input  logic                          mshr_data_ready_i,
    output mshr_data_t                    mshr_data_o,
    input  logic       [Cfg.NumMshrs-1:0] mshr_expect_go_i,
    input  logic       [Cfg.NumMshrs-1:0] mshr_expect_data_i,

    // Responses toward the eviction buffer and its pulled data
    output logic      [     RspLanes-1:0] evict_go_valid_o,
    output evict_go_t [     RspLanes-1:0] evict_go_o,
    input  logic      [Cfg.NumEvicts-1:0] evict_expect_go_i,
    input  logic                          evict_data_valid_i,
    output logic                          evict_data_ready_o,
    input  d2h_data_t                     evict_data_i,

    // Snoop engine
    output logic      snoop_req_valid_o,
    input  logic      snoop_req_ready_i,
    output h2d_req_t  snoop_req_o,
    input  logic      snoop_done_i,
    input  logic      snoop_rsp_valid_i,
    output logic      snoop_rsp_ready_o,
    input  d2h_rsp_t  snoop_rsp_i,
    input  logic      snoop_data_valid_i,
    output logic      snoop_data_ready_o,
    input  d2h_data_t snoop_data_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned TxCountWidth = $clog2(Cfg.TxMaxCredits + 1);
  localparam int unsigned ReqLaneCountWidth = $clog2(ReqLanes + 1);
  localparam int unsigned RspLaneCountWidth = $clog2(RspLanes + 1);
  localparam int unsigned CleanTags = 2 ** CqidIndexWidth;
  localparam int unsigned ErrInputs = RspLanes + 2;
  localparam int unsigned ReqCountWidth = $clog2(Cfg.H2dReqCredits + 1);
  localparam int unsigned DataCountWidth = $clog2(Cfg.H2dDataCredits + 1);
  localparam int unsigned MshrSelWidth = (Cfg.NumMshrs > 1) ? $clog2(Cfg.NumMshrs) : 1;
  localparam int unsigned EvictSelWidth = (Cfg.NumEvicts > 1) ? $clog2(Cfg.NumEvicts) : 1;

  typedef logic [CqidIndexWidth-1:0] cqid_index_t;

  function automatic go_kind_e go_kind(h2d_rsp_opcode_e opcode);
    case (opcode)
      H2dGoWritePull: return GoWritePull;
      H2dGoWritePullDrop: return GoWritePullDrop;
      H2dGoErr: return GoError;
      default: return GoGrant;
    endcase
  endfunction

  // D2H request lanes
  logic [TxCountWidth-1:0] req_credits;
  logic [ReqLaneCountWidth-1:0] req_consume;
  logic evict_clean;
  logic evict_send;
  logic mshr_send;
  logic recall_send;
  logic recall_first_q;
  logic first_valid;
  logic second_valid;
  logic first_send;
  logic second_send;
  d2h_req_t first_message;
  d2h_req_t second_message;
  d2h_req_t evict_message;

  // CleanEvictNoData tags and outstanding count
  cqid_index_t clean_index_d, clean_index_q;
  logic [CleanTags-1:0] clean_busy_d, clean_busy_q;
  logic clean_next_busy_q;
  logic [RspLanes-1:0] clean_taken;
  cqid_index_t [RspLanes-1:0] clean_taken_index;

  // D2H response and data
  logic [TxCountWidth-1:0] rsp_credits;
  logic [TxCountWidth-1:0] data_credits;
  logic rsp_send;
  logic snoop_data_send;
  logic evict_data_send;

  // H2D response lanes, one register stage
  logic [RspLanes-1:0] rsp_valid_q;
  h2d_rsp_t [RspLanes-1:0] rsp_q;
  logic [RspLaneCountWidth-1:0] rsp_release;
  logic [RspLanes-1:0] rsp_to_mshr;
  logic [RspLanes-1:0] rsp_to_evict;
  logic [RspLanes-1:0] rsp_to_clean;
  logic [RspLanes-1:0] rsp_to_recall;

  // H2D data buffer
  logic data_push_ready;
  logic data_head_valid;
  h2d_data_t data_head;
  logic data_head_ok;
  logic data_pop;
  logic [DataCountWidth-1:0] data_count;

  // H2D request buffer
  logic snoop_push_ready;
  logic snoop_head_valid;
  h2d_req_t snoop_head;
  logic snoop_head_ok;
  logic snoop_pop;
  logic [ReqCountWidth-1:0] snoop_count;
  logic snoop_drop;
  logic snoop_release;
  logic [ReqCountWidth-1:0] snoop_owed_d, snoop_owed_q;

  // Errors
  logic [ErrInputs-1:0] err_event_valid;
  err_event_t [ErrInputs-1:0] err_event;

  // D2H request: the eviction goes first and takes lane 0
  au_credit_tx #(
      .MaxCredits(Cfg.TxMaxCredits),
      .Lanes     (ReqLanes)
  ) u_req_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(d2h_req_credit_i),
      .consume_i      (req_consume),
      .available_o    (req_credits)
  );

  assign evict_clean = (evict_req_i.opcode == D2hCleanEvictNoData);
  assign evict_send = evict_req_valid_i && (req_credits != '0) &&
                      !(evict_clean && clean_next_busy_q);

  // MSHR requests and recalls take turns behind the eviction
  assign first_valid = recall_first_q ? recall_valid_i : mshr_req_valid_i;
  assign second_valid = recall_first_q ? mshr_req_valid_i : recall_valid_i;
  assign first_message = recall_first_q ? recall_i : mshr_req_i;
  assign second_message = recall_first_q ? mshr_req_i : recall_i;

  // The second of the pair goes in the first one's place when that one is idle
  if (ReqLanes > 1) begin : g_two_lanes
    logic room_one;
    logic room_two;
    assign room_one = evict_send ? (req_credits > TxCountWidth'(1)) : (req_credits != '0);
    assign room_two = !evict_send && (req_credits > TxCountWidth'(1));
    assign first_send = first_valid && room_one;
    assign second_send = second_valid && (first_valid ? room_two : room_one);
  end else begin : g_one_lane
    assign first_send  = first_valid && !evict_send && (req_credits != '0);
    assign second_send = second_valid && !first_valid && !evict_send && (req_credits != '0);
  end

  assign mshr_send = recall_first_q ? second_send : first_send;
  assign recall_send = recall_first_q ? first_send : second_send;
  assign evict_req_ready_o = evict_send;
  assign mshr_req_ready_o = mshr_send;
  assign recall_ready_o = recall_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recall_first_q <= 1'b0;
    end else if (recall_send) begin
      recall_first_q <= 1'b0;
    end else if (mshr_send) begin
      recall_first_q <= 1'b1;
    end
  end

  always_comb begin
    req_consume = '0;
    if (evict_send) begin
      req_consume = req_consume + 1'b1;
    end
    if (first_send) begin
      req_consume = req_consume + 1'b1;
    end
    if (second_send) begin
      req_consume = req_consume + 1'b1;
    end
  end

  // The agent numbers CleanEvictNoData requests itself
  always_comb begin
    evict_message = evict_req_i;
    if (evict_clean) begin
      evict_message.cqid = {CqidCleanNoData, clean_index_q};
    end
  end

  always_comb begin
    d2h_req_valid_o = '0;
    d2h_req_o = '0;
    d2h_req_valid_o[0] = evict_send || first_send || second_send;
    if (evict_send) begin
      d2h_req_o[0] = evict_message;
    end else if (first_send) begin
      d2h_req_o[0] = first_message;
    end else begin
      d2h_req_o[0] = second_message;
    end
    if (ReqLanes > 1) begin
      d2h_req_valid_o[ReqLanes-1] = (evict_send && (first_send || second_send)) ||
                                    (first_send && second_send);
      d2h_req_o[ReqLanes-1] = (evict_send && !first_send) ? second_message :
                              (evict_send ? first_message : second_message);
    end
  end

  // Track the CleanEvictNoData tags that wait for their GO-I. A tag is not
  // reused while its GO-I is outstanding, so CQIDs stay unique even when
  // GO-Is return out of order.
  always_comb begin
    clean_index_d = clean_index_q;
    clean_busy_d  = clean_busy_q;
    if (evict_send && evict_clean) begin
      clean_index_d = clean_index_q + 1'b1;
      clean_busy_d[clean_index_q] = 1'b1;
    end
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      if (clean_taken[lane]) begin
        clean_busy_d[clean_taken_index[lane]] = 1'b0;
      end
    end
  end

  // Look up the next tag one cycle ahead to keep the lookup off the send path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_index_q <= '0;
      clean_busy_q <= '0;
      clean_next_busy_q <= 1'b0;
    end else begin
      clean_index_q <= clean_index_d;
      clean_busy_q <= clean_busy_d;
      clean_next_busy_q <= clean_busy_d[clean_index_d];
    end
  end

  // D2H response: snoop responses only
  au_credit_tx #(
      .MaxCredits(Cfg.TxMaxCredits),
      .Lanes     (1)
  ) u_rsp_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(d2h_rsp_credit_i),
      .consume_i      (rsp_send),
      .available_o    (rsp_credits)
  );

  assign rsp_send = snoop_rsp_valid_i && (rsp_credits != '0);
  assign snoop_rsp_ready_o = rsp_send;
  assign d2h_rsp_valid_o = rsp_send;
  assign d2h_rsp_o = snoop_rsp_i;

  // D2H data: snoop data goes before eviction data
  au_credit_tx #(
      .MaxCredits(Cfg.TxMaxCredits),
      .Lanes     (1)
  ) u_data_credits (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_return_i(d2h_data_credit_i),
      .consume_i      (snoop_data_send || evict_data_send),
      .available_o    (data_credits)
  );

  assign snoop_data_send = snoop_data_valid_i && (data_credits != '0);
  assign evict_data_send = evict_data_valid_i && !snoop_data_valid_i && (data_credits != '0);
  assign snoop_data_ready_o = snoop_data_send;
  assign evict_data_ready_o = evict_data_send;
  assign d2h_data_valid_o = snoop_data_send || evict_data_send;
  assign d2h_data_o = snoop_data_valid_i ? snoop_data_i : evict_data_i;

  // H2D response: register each lane, then route by CQID class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= h2d_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      if (h2d_rsp_valid_i[lane]) begin
        rsp_q[lane] <= h2d_rsp_i[lane];
      end
    end
  end

  // A second GO to the same owner in one cycle is dropped, and lane 0 wins
  always_comb begin
    logic [RspLanes-1:0] mshr_match;
    logic [RspLanes-1:0] evict_match;
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      cqid_class_e cls;
      cqid_index_t index;
      logic duplicate;
      cls = cqid_class_e'(rsp_q[lane].cqid[CqidWidth-1-:2]);
      index = rsp_q[lane].cqid[CqidIndexWidth-1:0];
      duplicate = 1'b0;
      for (int unsigned other = 0; other < lane; other++) begin
        if (rsp_valid_q[other] && (rsp_q[other].cqid == rsp_q[lane].cqid)) begin
          duplicate = 1'b1;
        end
      end

      mshr_match[lane] = (cls == CqidMshr) && (index < cqid_index_t'(Cfg.NumMshrs)) &&
          mshr_expect_go_i[index[MshrSelWidth-1:0]] &&
          (rsp_q[lane].opcode == H2dGo || rsp_q[lane].opcode == H2dGoErr);
      evict_match[lane] = (cls == CqidEvict) && (index < cqid_index_t'(Cfg.NumEvicts)) &&
          evict_expect_go_i[index[EvictSelWidth-1:0]] && (rsp_q[lane].opcode != H2dGo);
      rsp_to_mshr[lane] = rsp_valid_q[lane] && mshr_match[lane] && !duplicate;
      rsp_to_evict[lane] = rsp_valid_q[lane] && evict_match[lane] && !duplicate;

      // GO-I or GO-Err for an outstanding CleanEvictNoData
      rsp_to_clean[lane] = rsp_valid_q[lane] && (cls == CqidCleanNoData) &&
          clean_busy_q[index] && !duplicate &&
          ((rsp_q[lane].opcode == H2dGo && rsp_q[lane].state == StateI) ||
           rsp_q[lane].opcode == H2dGoErr);
      clean_taken[lane] = rsp_to_clean[lane];

      // Every recall response goes to the flip engine, which checks its slot
      rsp_to_recall[lane] = rsp_valid_q[lane] && (cls == CqidRecall) && !duplicate;
      recall_go_valid_o[lane] = rsp_to_recall[lane];
      recall_go_o[lane] = rsp_q[lane];
      clean_taken_index[lane] = index;

      mshr_go_valid_o[lane] = rsp_to_mshr[lane];
      mshr_go_o[lane].id = mshr_id_t'(index);
      mshr_go_o[lane].kind = go_kind(rsp_q[lane].opcode);
      mshr_go_o[lane].state = rsp_q[lane].state;
      evict_go_valid_o[lane] = rsp_to_evict[lane];
      evict_go_o[lane].id = evict_id_t'(index);
      evict_go_o[lane].kind = go_kind(rsp_q[lane].opcode);
      evict_go_o[lane].uqid = rsp_q[lane].uqid;

      err_event_valid[lane] = rsp_valid_q[lane] &&
          !(rsp_to_mshr[lane] || rsp_to_evict[lane] || rsp_to_clean[lane] || rsp_to_recall[lane]);
      err_event[lane].cls = ErrProtocol;
      err_event[lane].addr = '0;
      err_event[lane].info = 16'(rsp_q[lane].cqid);
    end
  end

  // Every response leaves the agent in the cycle after it arrives
  always_comb begin
    rsp_release = '0;
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      if (rsp_valid_q[lane]) begin
        rsp_release = rsp_release + 1'b1;
      end
    end
  end

  au_credit_rx #(
      .Credits(Cfg.H2dRspCredits),
      .Lanes  (RspLanes)
  ) u_rsp_return (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (rsp_release),
      .credit_return_o(h2d_rsp_credit_o)
  );

  // H2D data: buffer, then deliver or drop at the head
  au_fifo #(
      .T    (h2d_data_t),
      .Depth(Cfg.H2dDataCredits)
  ) u_data_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(h2d_data_valid_i),
      .push_ready_o(data_push_ready),
      .push_data_i (h2d_data_i),
      .pop_valid_o (data_head_valid),
      .pop_ready_i (data_pop),
      .pop_data_o  (data_head),
      .count_o     (data_count)
  );

  always_comb begin
    cqid_index_t index;
    index = data_head.cqid[CqidIndexWidth-1:0];
    data_head_ok = (data_head.cqid[CqidWidth-1-:2] == CqidMshr) &&
                   (index < cqid_index_t'(Cfg.NumMshrs)) &&
                   mshr_expect_data_i[index[MshrSelWidth-1:0]];
    mshr_data_o.id = mshr_id_t'(index);
    mshr_data_o.poison = data_head.poison;
    mshr_data_o.data = data_head.data;
  end

  assign mshr_data_valid_o = data_head_valid && data_head_ok;
  assign data_pop = data_head_valid && (!data_head_ok || mshr_data_ready_i);

  assign err_event_valid[RspLanes] = data_head_valid && !data_head_ok;
  assign err_event[RspLanes].cls = ErrProtocol;
  assign err_event[RspLanes].addr = '0;
  assign err_event[RspLanes].info = 16'(data_head.cqid);

  au_credit_rx #(
      .Credits(Cfg.H2dDataCredits),
      .Lanes  (1)
  ) u_data_return (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (data_pop),
      .credit_return_o(h2d_data_credit_o)
  );

  // H2D request: buffer snoops for the snoop engine
  au_fifo #(
      .T    (h2d_req_t),
      .Depth(Cfg.H2dReqCredits)
  ) u_snoop_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(h2d_req_valid_i),
      .push_ready_o(snoop_push_ready),
      .push_data_i (h2d_req_i),
      .pop_valid_o (snoop_head_valid),
      .pop_ready_i (snoop_pop),
      .pop_data_o  (snoop_head),
      .count_o     (snoop_count)
  );

  assign snoop_head_ok = (snoop_head.opcode == SnpData) || (snoop_head.opcode == SnpInv) ||
                         (snoop_head.opcode == SnpCur);
  assign snoop_req_valid_o = snoop_head_valid && snoop_head_ok;
  assign snoop_req_o = snoop_head;
  assign snoop_pop = snoop_head_valid && (!snoop_head_ok || snoop_req_ready_i);

  // A snoop's credit returns when the snoop engine frees its tracker, so
  // buffered and tracked snoops together never outnumber the trackers. A
  // malformed snoop returns its credit when it is dropped; when both happen in
  // one cycle, the second credit follows in the next.
  assign snoop_drop = snoop_head_valid && !snoop_head_ok;
  assign snoop_release = snoop_drop || snoop_done_i || (snoop_owed_q != '0);

  always_comb begin
    snoop_owed_d = snoop_owed_q + ReqCountWidth'(snoop_drop) + ReqCountWidth'(snoop_done_i);
    if (snoop_release) begin
      snoop_owed_d = snoop_owed_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_owed_q <= '0;
    end else begin
      snoop_owed_q <= snoop_owed_d;
    end
  end

  assign err_event_valid[RspLanes+1] = snoop_head_valid && !snoop_head_ok;
  assign err_event[RspLanes+1].cls   = ErrProtocol;
  assign err_event[RspLanes+1].addr  = snoop_head.addr;
  assign err_event[RspLanes+1].info  = 16'(snoop_head.uqid);

  au_credit_rx #(
      .Credits(Cfg.H2dReqCredits),
      .Lanes  (1)
  ) u_snoop_return (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .release_i      (snoop_release),
      .credit_return_o(h2d_req_credit_o)
  );

  // Errors
  au_host_err_queue #(
      .Inputs(ErrInputs),
      .Depth (4)
  ) u_err_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_valid_i(err_event_valid),
      .event_i      (err_event),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o)
  );

  // Assertions
  `AU_ASSERT_INIT(lanes_supported,
                  (ReqLanes >= 1) && (ReqLanes <= 2) && (RspLanes >= 1) && (RspLanes <= 2))
  `AU_ASSERT_INIT(owners_fit_cqid,
                  (Cfg.NumMshrs <= 2 ** CqidIndexWidth) && (Cfg.NumEvicts <= 2 ** CqidIndexWidth))
  `AU_ASSERT_KNOWN(inputs_known, {mshr_req_valid_i, evict_req_valid_i, h2d_rsp_valid_i,
                                  h2d_data_valid_i, h2d_req_valid_i, snoop_rsp_valid_i,
                                  snoop_data_valid_i})
  `AU_ASSERT(data_buffer_room, h2d_data_valid_i |-> data_push_ready)
  `AU_ASSERT(snoop_buffer_room, h2d_req_valid_i |-> snoop_push_ready)
  `AU_ASSERT(clean_next_busy_matches, clean_next_busy_q == clean_busy_q[clean_index_q])
  `AU_ASSERT(data_count_bounded, data_count <= DataCountWidth'(Cfg.H2dDataCredits))
  `AU_ASSERT(snoop_count_bounded, snoop_count <= ReqCountWidth'(Cfg.H2dReqCredits))
  `AU_ASSERT(snoop_owed_bounded, snoop_owed_q <= ReqCountWidth'(Cfg.H2dReqCredits))
  `AU_ASSERT(evict_req_owner,
             evict_req_valid_i |-> (evict_req_i.cqid[CqidWidth-1-:2] == CqidEvict || evict_clean))
  `AU_ASSERT(mshr_req_owner, mshr_req_valid_i |-> (mshr_req_i.cqid[CqidWidth-1-:2] == CqidMshr))
  `AU_ASSERT(
      recall_req_owner,
      recall_valid_i |-> ((recall_i.cqid[CqidWidth-1-:2] == CqidRecall) && (recall_i.opcode == D2hRdOwnNoData)))
  `AU_ASSERT(request_lanes_fit, (32'(evict_send) + 32'(first_send) + 32'(second_send)) <= ReqLanes)
  `AU_ASSERT(recall_go_alone, (rsp_to_recall & (rsp_to_mshr | rsp_to_evict | rsp_to_clean)) == '0)
  `AU_ASSERT_STABLE_VALID(mshr_req_stable, mshr_req_valid_i, mshr_req_ready_o, mshr_req_i)
  `AU_ASSERT_STABLE_VALID(evict_req_stable, evict_req_valid_i, evict_req_ready_o, evict_req_i)
  `AU_ASSERT_STABLE_VALID(mshr_data_stable, mshr_data_valid_o, mshr_data_ready_i, mshr_data_o)
  `AU_ASSERT_STABLE_VALID(snoop_req_stable, snoop_req_valid_o, snoop_req_ready_i, snoop_req_o)
  `AU_ASSERT(lane_one_beside_zero, d2h_req_valid_o[ReqLanes-1] |-> d2h_req_valid_o[0])
  `AU_ASSERT(h2d_lane_one_beside_zero, h2d_rsp_valid_i[RspLanes-1] |-> h2d_rsp_valid_i[0])

endmodule
