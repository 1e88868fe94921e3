// CXL controller channel model

`include "au_assert.svh"

module au_tb_cxl
  import au_pkg::*;
  import au_cxl_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    parameter int unsigned RttDefault = 180,

    // credits this model grants the block
    parameter int unsigned D2hReqCredits  = 32,
    parameter int unsigned D2hRspCredits  = 16,
    parameter int unsigned D2hDataCredits = 16,
    parameter int unsigned S2mNdrCredits  = 16,
    parameter int unsigned S2mDrsCredits  = 16,

    localparam int unsigned ReqLanes = Cfg.D2hReqLanes,
    localparam int unsigned RspLanes = Cfg.H2dRspLanes
) (
    input logic clk_i,
    input logic rst_ni,

    // D2H request
    input  logic     [ReqLanes-1:0] d2h_req_valid_i,
    input  d2h_req_t [ReqLanes-1:0] d2h_req_i,
    output logic     [ReqLanes-1:0] d2h_req_credit_o,

    // D2H response
    input  logic     d2h_rsp_valid_i,
    input  d2h_rsp_t d2h_rsp_i,
    output logic     d2h_rsp_credit_o,

    // D2H data
    input  logic      d2h_data_valid_i,
    input  d2h_data_t d2h_data_i,
    output logic      d2h_data_credit_o,

    // H2D request
    output logic     h2d_req_valid_o,
    output h2d_req_t h2d_req_o,
    input  logic     h2d_req_credit_i,

    // H2D response
    output logic     [RspLanes-1:0] h2d_rsp_valid_o,
    output h2d_rsp_t [RspLanes-1:0] h2d_rsp_o,
    input  logic     [RspLanes-1:0] h2d_rsp_credit_i,

    // H2D data
    output logic      h2d_data_valid_o,
    output h2d_data_t h2d_data_o,
    input  logic      h2d_data_credit_i,

    // M2S request
    output logic     m2s_req_valid_o,
    output m2s_req_t m2s_req_o,
    input  logic     m2s_req_credit_i,

    // M2S request with data
    output logic     m2s_rwd_valid_o,
    output m2s_rwd_t m2s_rwd_o,
    input  logic     m2s_rwd_credit_i,

    // S2M no-data response
    input  logic     s2m_ndr_valid_i,
    input  s2m_ndr_t s2m_ndr_i,
    output logic     s2m_ndr_credit_o,

    // S2M data response
    input  logic     s2m_drs_valid_i,
    input  s2m_drs_t s2m_drs_i,
    output logic     s2m_drs_credit_o
);

  // Host model
  import "DPI-C" function void au_host_init(
    input int unsigned seed,
    input int unsigned rtt_mean
  );
  import "DPI-C" function int au_host_knob(
    input string  name,
    input longint value
  );
  import "DPI-C" function void au_host_reset();
  import "DPI-C" function void au_host_peer_range(
    input longint unsigned base_line,
    input longint unsigned lines
  );
  import "DPI-C" function void au_host_error(input string message);
  import "DPI-C" function void au_host_d2h_req(
    input int lane,
    input int opcode,
    input int cqid,
    input longint unsigned line_addr
  );
  import "DPI-C" function void au_host_d2h_req_sent(
    input int opcode,
    input longint unsigned line_addr
  );
  import "DPI-C" function void au_host_d2h_rsp(
    input int opcode,
    input int uqid
  );
  import "DPI-C" function void au_host_d2h_data(
    input int uqid,
    input int bogus,
    input int poison,
    input bit [LineBits-1:0] data
  );
  import "DPI-C" function void au_host_tick();
  import "DPI-C" function int au_host_h2d_rsp_pop(
    output int opcode,
    output int state,
    output int cqid,
    output int uqid
  );
  import "DPI-C" function int au_host_h2d_data_pop(
    output int cqid,
    output int poison,
    output bit [LineBits-1:0] data
  );
  import "DPI-C" function int au_host_h2d_req_pop(
    output int opcode,
    output int uqid,
    output longint unsigned line_addr
  );

  // Channel indices for the starvation and delay knobs
  typedef enum int {
    ChanD2hReq  = 0,
    ChanD2hRsp  = 1,
    ChanD2hData = 2,
    ChanH2dReq  = 3,
    ChanH2dRsp  = 4,
    ChanH2dData = 5,
    ChanS2mNdr  = 6,
    ChanS2mDrs  = 7
  } chan_e;

  localparam int NumChans = 8;

  // Credits the block grants, from the interface specification
  localparam int unsigned H2dReqCredits = Cfg.H2dReqCredits;
  localparam int unsigned H2dRspCredits = Cfg.H2dRspCredits;
  localparam int unsigned H2dDataCredits = Cfg.H2dDataCredits;
  localparam int unsigned M2sReqCredits = Cfg.M2sReqCredits;
  localparam int unsigned M2sRwdCredits = Cfg.M2sRwdCredits;

  `AU_ASSERT_INIT(
      GrantWithinMax_A,
      D2hReqCredits <= Cfg.TxMaxCredits && D2hRspCredits <= Cfg.TxMaxCredits && D2hDataCredits <= Cfg.TxMaxCredits && S2mNdrCredits <= Cfg.TxMaxCredits && S2mDrsCredits <= Cfg.TxMaxCredits)
  localparam int unsigned CreditStartDelay = 4;

  string chan_names[NumChans] = '{
      "d2h_req",
      "d2h_rsp",
      "d2h_data",
      "h2d_req",
      "h2d_rsp",
      "h2d_data",
      "s2m_ndr",
      "s2m_drs"
  };

  longint unsigned starve_start[NumChans];
  longint unsigned starve_cycles[NumChans];
  int unsigned delay_pct[NumChans];
  int unsigned credit_cap[NumChans];
  longint unsigned cycle;
  int unsigned rng_state;
  int unsigned m2s_enable;

  // Receive buffers and credit state
  d2h_req_t req_buffer[$];
  d2h_rsp_t rsp_buffer[$];
  d2h_data_t data_buffer[$];
  int unsigned req_credits_out;
  int unsigned rsp_credits_out;
  int unsigned data_credits_out;
  int unsigned ndr_credits_out;
  int unsigned drs_credits_out;
  int unsigned req_credits_due;
  int unsigned rsp_credits_due;
  int unsigned data_credits_due;
  int unsigned ndr_credits_due;
  int unsigned drs_credits_due;
  int unsigned ready_wait;

  // Credits held for the block's receivers
  int unsigned h2d_req_credits;
  int unsigned h2d_rsp_credits;
  int unsigned h2d_data_credits;
  int unsigned m2s_req_credits;
  int unsigned m2s_rwd_credits;

  // Set up the host model from plusargs
  initial begin
    int unsigned seed;
    int unsigned rtt;
    longint value;
    longint unsigned peer_base;
    longint unsigned peer_lines;
    string text;

    seed = 1;
    rtt  = RttDefault;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rtt=%d", rtt));
    au_host_init(seed, rtt);
    rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;

    if ($value$plusargs("jitter=%d", value)) void'(au_host_knob("jitter", value));
    if ($value$plusargs("go_order=%d", value)) void'(au_host_knob("go_order", value));
    if ($value$plusargs("grant_s_pct=%d", value)) void'(au_host_knob("grant_s_pct", value));
    if ($value$plusargs("go_m_pct=%d", value)) void'(au_host_knob("go_m_pct", value));
    if ($value$plusargs("peer=%d", value)) void'(au_host_knob("peer", value));
    if ($value$plusargs("peer_rate=%d", value)) void'(au_host_knob("peer_rate", value));
    if ($value$plusargs("peer_write_pct=%d", value)) void'(au_host_knob("peer_write_pct", value));
    if ($value$plusargs("peer_cur_pct=%d", value)) void'(au_host_knob("peer_cur_pct", value));
    if ($value$plusargs("snoop_delay=%d", value)) void'(au_host_knob("snoop_delay", value));
    if ($value$plusargs("snoop_any_pct=%d", value)) void'(au_host_knob("snoop_any_pct", value));
    if ($value$plusargs("go_release_pct=%d", value)) void'(au_host_knob("go_release_pct", value));
    if ($value$plusargs("host_verbose=%d", value)) void'(au_host_knob("verbose", value));
    peer_base  = 0;
    peer_lines = 0;
    void'($value$plusargs("peer_base=%d", peer_base));
    void'($value$plusargs("peer_lines=%d", peer_lines));
    au_host_peer_range(peer_base, peer_lines);

    m2s_enable = 0;
    void'($value$plusargs("m2s=%d", m2s_enable));
    if (m2s_enable != 0) begin
      au_host_error("+m2s=1: the M2S and S2M side of the channel model is not built");
    end

    // Read the channel knobs: +starve_<channel>=<start>:<cycles>, +delay_<channel>=<pct>
    for (int c = 0; c < NumChans; c++) begin
      starve_start[c] = 0;
      starve_cycles[c] = 0;
      delay_pct[c] = 0;
      credit_cap[c] = 0;
      if ($value$plusargs({"starve_", chan_names[c], "=%s"}, text)) begin
        if ($sscanf(text, "%d:%d", starve_start[c], starve_cycles[c]) != 2) begin
          au_host_error({"bad +starve_", chan_names[c], ", expected <start>:<cycles>"});
        end
      end
      void'($value$plusargs({"delay_", chan_names[c], "=%d"}, delay_pct[c]));
      void'($value$plusargs({"credit_cap_", chan_names[c], "=%d"}, credit_cap[c]));
    end
  end

  // Knob access for tests
  function automatic int chan_index(string name);
    for (int c = 0; c < NumChans; c++) begin
      if (chan_names[c] == name) return c;
    end
    au_host_error({"unknown channel ", name});
    return -1;
  endfunction

  function automatic void set_starve(string name, longint unsigned start_cycle,
                                     longint unsigned cycles);
    int c = chan_index(name);
    if (c >= 0) begin
      starve_start[c]  = start_cycle;
      starve_cycles[c] = cycles;
    end
  endfunction

  function automatic void set_delay(string name, int unsigned pct);
    int c = chan_index(name);
    if (c >= 0) delay_pct[c] = pct;
  endfunction

  // Limit the credits the block may hold on a receive channel, zero for no limit. Credits
  // above the limit are kept back and returned once the block holds fewer.
  function automatic void set_credit_cap(string name, int unsigned credits);
    int c = chan_index(name);
    if (c >= 0) credit_cap[c] = credits;
  endfunction

  function automatic bit below_cap(chan_e c, int unsigned held);
    return credit_cap[c] == 0 || held < credit_cap[c];
  endfunction

  function automatic longint unsigned cycles();
    return cycle;
  endfunction

  // Draw a percentage from the seeded generator
  function automatic bit roll(int unsigned pct);
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return ((rng_state >> 8) % 100) < pct;
  endfunction

  // A channel may move this cycle unless starved or delayed
  function automatic bit chan_open(chan_e c);
    if (starve_cycles[c] != 0 && cycle >= starve_start[c] &&
        cycle - starve_start[c] < starve_cycles[c]) begin
      return 1'b0;
    end
    if (delay_pct[c] != 0 && roll(delay_pct[c])) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned min_u(int unsigned a, int unsigned b);
    return a < b ? a : b;
  endfunction

  // Take a message on a credited receive channel
  function automatic void take_credit(ref int unsigned credits_out, input string channel);
    if (credits_out == 0) begin
      au_host_error({channel, " message sent without a credit"});
    end else begin
      credits_out--;
    end
  endfunction

  // Cycle counter for the knob windows, never reset
  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // Reset
  // Model process; a plain always because the knob functions share its generator
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2h_req_credit_o <= '0;
      d2h_rsp_credit_o <= 1'b0;
      d2h_data_credit_o <= 1'b0;
      s2m_ndr_credit_o <= 1'b0;
      s2m_drs_credit_o <= 1'b0;
      h2d_req_valid_o <= 1'b0;
      h2d_req_o <= '0;
      h2d_rsp_valid_o <= '0;
      h2d_rsp_o <= '0;
      h2d_data_valid_o <= 1'b0;
      h2d_data_o <= '0;
      m2s_req_valid_o <= 1'b0;
      m2s_req_o <= '0;
      m2s_rwd_valid_o <= 1'b0;
      m2s_rwd_o <= '0;
      req_buffer.delete();
      rsp_buffer.delete();
      data_buffer.delete();
      req_credits_out <= 0;
      rsp_credits_out <= 0;
      data_credits_out <= 0;
      ndr_credits_out <= 0;
      drs_credits_out <= 0;
      req_credits_due <= D2hReqCredits;
      rsp_credits_due <= D2hRspCredits;
      data_credits_due <= D2hDataCredits;
      ndr_credits_due <= S2mNdrCredits;
      drs_credits_due <= S2mDrsCredits;
      ready_wait <= CreditStartDelay;
      h2d_req_credits <= 0;
      h2d_rsp_credits <= 0;
      h2d_data_credits <= 0;
      m2s_req_credits <= 0;
      m2s_rwd_credits <= 0;
      au_host_reset();
    end else begin
      int unsigned req_out;
      int unsigned rsp_out;
      int unsigned data_out;
      int unsigned ndr_out;
      int unsigned drs_out;
      int unsigned req_due;
      int unsigned rsp_due;
      int unsigned data_due;
      int unsigned ndr_due;
      int unsigned drs_due;
      int unsigned h2d_req_held;
      int unsigned h2d_rsp_held;
      int unsigned h2d_data_held;
      logic [ReqLanes-1:0] req_credit;
      logic [RspLanes-1:0] rsp_valid;
      h2d_rsp_t [RspLanes-1:0] rsp_msg;
      int opcode;
      int state;
      int cqid;
      int uqid;
      int poison;
      longint unsigned line_addr;
      bit [LineBits-1:0] data;
      d2h_req_t req_msg;
      d2h_rsp_t rsp_in;
      d2h_data_t data_in;

      req_out = req_credits_out;
      rsp_out = rsp_credits_out;
      data_out = data_credits_out;
      ndr_out = ndr_credits_out;
      drs_out = drs_credits_out;
      req_due = req_credits_due;
      rsp_due = rsp_credits_due;
      data_due = data_credits_due;
      ndr_due = ndr_credits_due;
      drs_due = drs_credits_due;

      // Count the credits the block returns
      h2d_req_held = h2d_req_credits + 32'(h2d_req_credit_i);
      h2d_rsp_held = h2d_rsp_credits + 32'($countones(h2d_rsp_credit_i));
      h2d_data_held = h2d_data_credits + 32'(h2d_data_credit_i);
      if (h2d_req_held > H2dReqCredits)
        au_host_error("block returned too many H2D request credits");
      if (h2d_rsp_held > H2dRspCredits)
        au_host_error("block returned too many H2D response credits");
      if (h2d_data_held > H2dDataCredits) au_host_error("block returned too many H2D data credits");
      if (m2s_req_credits + 32'(m2s_req_credit_i) > M2sReqCredits) begin
        au_host_error("block returned too many M2S request credits");
      end
      if (m2s_rwd_credits + 32'(m2s_rwd_credit_i) > M2sRwdCredits) begin
        au_host_error("block returned too many M2S request-with-data credits");
      end
      m2s_req_credits <= m2s_req_credits + 32'(m2s_req_credit_i);
      m2s_rwd_credits <= m2s_rwd_credits + 32'(m2s_rwd_credit_i);

      // Take the block's messages into the receive buffers
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid_i[lane]) begin
          if (lane > 0 && !d2h_req_valid_i[0]) begin
            au_host_error("D2H request on lane 1 without lane 0");
          end
          take_credit(req_out, "D2H request");
          req_buffer.push_back(d2h_req_i[lane]);
          au_host_d2h_req_sent(int'(d2h_req_i[lane].opcode), longint'(d2h_req_i[lane].addr));
        end
      end
      if (d2h_rsp_valid_i) begin
        take_credit(rsp_out, "D2H response");
        rsp_buffer.push_back(d2h_rsp_i);
      end
      if (d2h_data_valid_i) begin
        take_credit(data_out, "D2H data");
        data_buffer.push_back(d2h_data_i);
      end
      if (s2m_ndr_valid_i) begin
        take_credit(ndr_out, "S2M NDR");
        au_host_error("S2M NDR response, but no M2S request was sent");
        ndr_due++;
      end
      if (s2m_drs_valid_i) begin
        take_credit(drs_out, "S2M DRS");
        au_host_error("S2M DRS response, but no M2S request was sent");
        drs_due++;
      end

      // Drain the buffers into the host, in arrival order
      if (chan_open(ChanD2hReq)) begin
        for (int lane = 0; lane < ReqLanes && req_buffer.size() != 0; lane++) begin
          req_msg = req_buffer.pop_front();
          au_host_d2h_req(lane, int'(req_msg.opcode), int'(req_msg.cqid), longint'(req_msg.addr));
          req_due++;
        end
      end
      if (chan_open(ChanD2hRsp) && rsp_buffer.size() != 0) begin
        rsp_in = rsp_buffer.pop_front();
        au_host_d2h_rsp(int'(rsp_in.opcode), int'(rsp_in.uqid));
        rsp_due++;
      end
      if (chan_open(ChanD2hData) && data_buffer.size() != 0) begin
        data_in = data_buffer.pop_front();
        au_host_d2h_data(int'(data_in.uqid), int'(data_in.bogus), int'(data_in.poison),
                         data_in.data);
        data_due++;
      end

      // Return credits, one per lane per cycle, once the receiver is ready
      req_credit = '0;
      d2h_rsp_credit_o  <= 1'b0;
      d2h_data_credit_o <= 1'b0;
      s2m_ndr_credit_o  <= 1'b0;
      s2m_drs_credit_o  <= 1'b0;
      if (ready_wait != 0) begin
        ready_wait <= ready_wait - 1;
      end else begin
        if (chan_open(ChanD2hReq)) begin
          for (
              int lane = 0;
              lane < ReqLanes && req_due != 0 && below_cap(ChanD2hReq, req_out);
              lane++
          ) begin
            req_credit[lane] = 1'b1;
            req_due--;
            req_out++;
          end
        end
        if (chan_open(ChanD2hRsp) && rsp_due != 0 && below_cap(ChanD2hRsp, rsp_out)) begin
          d2h_rsp_credit_o <= 1'b1;
          rsp_due--;
          rsp_out++;
        end
        if (chan_open(ChanD2hData) && data_due != 0 && below_cap(ChanD2hData, data_out)) begin
          d2h_data_credit_o <= 1'b1;
          data_due--;
          data_out++;
        end
        if (chan_open(ChanS2mNdr) && ndr_due != 0 && below_cap(ChanS2mNdr, ndr_out)) begin
          s2m_ndr_credit_o <= 1'b1;
          ndr_due--;
          ndr_out++;
        end
        if (chan_open(ChanS2mDrs) && drs_due != 0 && below_cap(ChanS2mDrs, drs_out)) begin
          s2m_drs_credit_o <= 1'b1;
          drs_due--;
          drs_out++;
        end
      end
      d2h_req_credit_o <= req_credit;

      // Advance the host
      au_host_tick();

      // Send GO-type responses first, then data, then snoops
      rsp_valid = '0;
      rsp_msg   = '0;
      if (chan_open(ChanH2dRsp)) begin
        for (int lane = 0; lane < RspLanes && h2d_rsp_held != 0; lane++) begin
          if (au_host_h2d_rsp_pop(opcode, state, cqid, uqid) != 0) begin
            rsp_valid[lane] = 1'b1;
            rsp_msg[lane].opcode = h2d_rsp_opcode_e'(opcode);
            rsp_msg[lane].state = mesi_e'(state);
            rsp_msg[lane].cqid = cqid_t'(cqid);
            rsp_msg[lane].uqid = uqid_t'(uqid);
            h2d_rsp_held--;
          end else begin
            break;
          end
        end
      end
      h2d_rsp_valid_o <= rsp_valid;
      h2d_rsp_o <= rsp_msg;

      h2d_data_valid_o <= 1'b0;
      if (chan_open(
              ChanH2dData
          ) && h2d_data_held != 0 && au_host_h2d_data_pop(
              cqid, poison, data
          ) != 0) begin
        h2d_data_valid_o  <= 1'b1;
        h2d_data_o.cqid   <= cqid_t'(cqid);
        h2d_data_o.poison <= poison[0];
        h2d_data_o.data   <= data;
        h2d_data_held--;
      end

      h2d_req_valid_o <= 1'b0;
      if (chan_open(
              ChanH2dReq
          ) && h2d_req_held != 0 && au_host_h2d_req_pop(
              opcode, uqid, line_addr
          ) != 0) begin
        h2d_req_valid_o  <= 1'b1;
        h2d_req_o.opcode <= h2d_req_opcode_e'(opcode);
        h2d_req_o.uqid   <= uqid_t'(uqid);
        h2d_req_o.addr   <= line_addr_t'(line_addr);
        h2d_req_held--;
      end

      h2d_req_credits  <= h2d_req_held;
      h2d_rsp_credits  <= h2d_rsp_held;
      h2d_data_credits <= h2d_data_held;
      req_credits_out  <= req_out;
      rsp_credits_out  <= rsp_out;
      data_credits_out <= data_out;
      ndr_credits_out  <= ndr_out;
      drs_credits_out  <= drs_out;
      req_credits_due  <= req_due;
      rsp_credits_due  <= rsp_due;
      data_credits_due <= data_due;
      ndr_credits_due  <= ndr_due;
      drs_credits_due  <= drs_due;
    end
  end

  // Channel rules
  `AU_ASSERT_KNOWN(D2hReqValidKnown_A, d2h_req_valid_i)
  `AU_ASSERT_KNOWN(D2hRspValidKnown_A, d2h_rsp_valid_i)
  `AU_ASSERT_KNOWN(D2hDataValidKnown_A, d2h_data_valid_i)
  `AU_ASSERT_KNOWN(S2mValidKnown_A, {s2m_ndr_valid_i, s2m_drs_valid_i})
  `AU_ASSERT_KNOWN(CreditsKnown_A, {h2d_req_credit_i, h2d_rsp_credit_i, h2d_data_credit_i,
                                    m2s_req_credit_i, m2s_rwd_credit_i})
  `AU_ASSERT(D2hReqPayloadKnown_A, !$isunknown(d2h_req_i[0]) || !d2h_req_valid_i[0])
  `AU_ASSERT(D2hRspPayloadKnown_A, !d2h_rsp_valid_i || !$isunknown(d2h_rsp_i))
  `AU_ASSERT(D2hDataTagKnown_A, !d2h_data_valid_i || !$isunknown
             ({d2h_data_i.uqid, d2h_data_i.bogus, d2h_data_i.poison}))
  if (ReqLanes > 1) begin : gen_lane_order
    `AU_ASSERT(D2hReqLaneOrder_A, d2h_req_valid_i[1] |-> d2h_req_valid_i[0])
  end
  if (RspLanes > 1) begin : gen_rsp_lane_order
    `AU_ASSERT(H2dRspLaneOrder_A, h2d_rsp_valid_o[1] |-> h2d_rsp_valid_o[0])
  end
  `AU_ASSERT(M2sIdle_A, !m2s_req_valid_o && !m2s_rwd_valid_o)

endmodule
