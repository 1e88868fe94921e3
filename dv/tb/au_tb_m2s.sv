// CXL.mem channel model: M2S requests out, S2M responses in

`include "au_assert.svh"

module au_tb_m2s
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_tb_dm_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,

    // credits this model grants the block
    parameter int unsigned S2mNdrCredits = 16,
    parameter int unsigned S2mDrsCredits = 16,
    parameter int unsigned S2mBisnpCredits = 16,

    // BIRsp credits the block grants, from the interface specification
    parameter int unsigned M2sBirspCredits = 8
) (
    input logic clk_i,
    input logic rst_ni,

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
    output logic     s2m_drs_credit_o,

    // S2M back-invalidate snoop
    input  logic       s2m_bisnp_valid_i,
    input  s2m_bisnp_t s2m_bisnp_i,
    output logic       s2m_bisnp_credit_o,

    // M2S back-invalidate response
    output logic       m2s_birsp_valid_o,
    output m2s_birsp_t m2s_birsp_o,
    input  logic       m2s_birsp_credit_i
);


  // Channel indices for the starvation and delay knobs
  localparam int NumChans = 6;
  localparam int ChanReq = 0;
  localparam int ChanRwd = 1;
  localparam int ChanNdr = 2;
  localparam int ChanDrs = 3;
  localparam int ChanBisnp = 4;
  localparam int ChanBirsp = 5;
  localparam int unsigned CreditStartDelay = 4;

  `AU_ASSERT_INIT(GrantWithinMax_A,
                  S2mNdrCredits <= Cfg.TxMaxCredits && S2mDrsCredits <= Cfg.TxMaxCredits &&
                  S2mBisnpCredits >= 1 && S2mBisnpCredits <= Cfg.TxMaxCredits)

  string chan_names[NumChans] = '{
      "m2s_req", "m2s_rwd", "s2m_ndr", "s2m_drs", "s2m_bisnp", "m2s_birsp"
  };
  string knob_names[18] = '{
      "cpu_rate",
      "cpu_base",
      "cpu_lines",
      "cpu_max",
      "cpu_rd_data",
      "cpu_rd_inv",
      "cpu_rd_cur",
      "cpu_mem_inv",
      "cpu_wr_full",
      "cpu_wr_partial",
      "cpu_store",
      "cpu_evict",
      "home_delay",
      "mem_err_pm",
      "dm_verbose",
      "bi_enable",
      "bi_rtt",
      "bi_jitter"
  };

  longint unsigned starve_start[NumChans];
  longint unsigned starve_cycles[NumChans];
  int unsigned delay_pct[NumChans];
  int unsigned credit_cap[NumChans];
  int unsigned grant[NumChans];
  int unsigned rng_state;

  // Credits held for the block's receivers, and the S2M receive side
  int unsigned req_credits;
  int unsigned rwd_credits;
  int unsigned birsp_credits;
  s2m_ndr_t ndr_buffer[$];
  s2m_drs_t drs_buffer[$];
  s2m_bisnp_t bisnp_buffer[$];
  int unsigned ndr_out;
  int unsigned drs_out;
  int unsigned bisnp_out;
  int unsigned ndr_due;
  int unsigned drs_due;
  int unsigned bisnp_due;
  int unsigned ready_wait;
  int unsigned errors;

  initial begin
    int unsigned seed;
    longint value;
    string text;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    au_dm_init(seed);
    rng_state = seed * 32'h85EB_CA6B + 32'h2545_F491;
    foreach (knob_names[k]) begin
      if ($value$plusargs({knob_names[k], "=%d"}, value)) void'(au_dm_knob(knob_names[k], value));
    end
    for (int c = 0; c < NumChans; c++) begin
      starve_start[c] = 0;
      starve_cycles[c] = 0;
      delay_pct[c] = 0;
      credit_cap[c] = 0;
      grant[c] = 0;
      if ($value$plusargs({"starve_", chan_names[c], "=%s"}, text)) begin
        if ($sscanf(text, "%d:%d", starve_start[c], starve_cycles[c]) != 2) begin
          channel_error({"bad +starve_", chan_names[c], ", expected <start>:<cycles>"});
        end
      end
      void'($value$plusargs({"delay_", chan_names[c], "=%d"}, delay_pct[c]));
      void'($value$plusargs({"credit_cap_", chan_names[c], "=%d"}, credit_cap[c]));
    end

    // Take the initial S2M grants from the parameters unless a plusarg names them
    grant[ChanNdr]   = S2mNdrCredits;
    grant[ChanDrs]   = S2mDrsCredits;
    grant[ChanBisnp] = S2mBisnpCredits;
    for (int c = ChanNdr; c <= ChanBisnp; c++) begin
      if ($value$plusargs({"grant_", chan_names[c], "=%d"}, value)) begin
        check_grant(c, longint'(value));
        grant[c] = 32'(value);
      end
    end
  end

  function automatic void channel_error(string what);
    errors++;
    au_tb_axi_pkg::au_ref_fail({"M2S channel model: ", what});
  endfunction

  // Knob access for tests
  function automatic void set_starve(string name, longint unsigned start_cycle,
                                     longint unsigned cycles);
    for (int c = 0; c < NumChans; c++) begin
      if (chan_names[c] == name) begin
        starve_start[c]  = start_cycle;
        starve_cycles[c] = cycles;
        return;
      end
    end
    channel_error({"unknown channel ", name});
  endfunction

  function automatic void set_delay(string name, int unsigned pct);
    for (int c = 0; c < NumChans; c++) begin
      if (chan_names[c] == name) begin
        delay_pct[c] = pct;
        return;
      end
    end
    channel_error({"unknown channel ", name});
  endfunction

  // Limit the credits the block may hold on an S2M channel, zero for no limit. Credits above the
  // limit are kept back and returned once the block holds fewer.
  function automatic void set_credit_cap(string name, int unsigned credits);
    for (int c = 0; c < NumChans; c++) begin
      if (chan_names[c] == name) begin
        credit_cap[c] = credits;
        return;
      end
    end
    channel_error({"unknown channel ", name});
  endfunction

  // A grant must fit the block's credit counters, and BISnp needs one credit at least
  function automatic void check_grant(int c, longint credits);
    longint least = c == ChanBisnp ? 1 : 0;
    if (c < ChanNdr || c > ChanBisnp) begin
      channel_error({"no initial grant on channel ", chan_names[c]});
    end else if (credits < least || credits > longint'(Cfg.TxMaxCredits)) begin
      channel_error($sformatf("grant of %0d %s credits outside %0d to %0d", credits,
                              chan_names[c], least, Cfg.TxMaxCredits));
    end
  endfunction

  // Set the credits granted at the start on an S2M channel. The grant is taken when the core
  // leaves reset and may still be changed until the first credit is returned, so a test calls
  // this before its first clock edge.
  function automatic void set_grant(string name, int unsigned credits);
    for (int c = 0; c < NumChans; c++) begin
      if (chan_names[c] == name) begin
        check_grant(c, longint'(credits));
        if (rst_ni === 1'b1 && ready_wait == 0) begin
          channel_error({"grant of ", name, " set after the initial credits were returned"});
        end
        grant[c] = credits;
        return;
      end
    end
    channel_error({"unknown channel ", name});
  endfunction

  function automatic bit below_cap(int c, int unsigned held);
    return credit_cap[c] == 0 || held < credit_cap[c];
  endfunction

  function automatic bit roll(int unsigned pct);
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return ((rng_state >> 8) % 100) < pct;
  endfunction

  function automatic bit starved(int c);
    longint unsigned now = au_tb_axi_pkg::cycle_count;
    return starve_cycles[c] != 0 && now >= starve_start[c] && now - starve_start[c] < starve_cycles[c];
  endfunction

  // A channel may move this cycle unless starved or delayed
  function automatic bit chan_open(int c);
    if (starved(c)) return 1'b0;
    if (delay_pct[c] != 0 && roll(delay_pct[c])) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2s_req_valid_o <= 1'b0;
      m2s_req_o <= '0;
      m2s_rwd_valid_o <= 1'b0;
      m2s_rwd_o <= '0;
      s2m_ndr_credit_o <= 1'b0;
      s2m_drs_credit_o <= 1'b0;
      s2m_bisnp_credit_o <= 1'b0;
      m2s_birsp_valid_o <= 1'b0;
      m2s_birsp_o <= '0;
      req_credits <= 0;
      rwd_credits <= 0;
      birsp_credits <= 0;
      ndr_buffer.delete();
      drs_buffer.delete();
      bisnp_buffer.delete();
      ndr_out <= 0;
      drs_out <= 0;
      bisnp_out <= 0;
      ndr_due <= grant[ChanNdr];
      drs_due <= grant[ChanDrs];
      bisnp_due <= grant[ChanBisnp];
      ready_wait <= CreditStartDelay;
      au_dm_reset();
    end else begin
      automatic int unsigned req_held = req_credits + 32'(m2s_req_credit_i);
      automatic int unsigned rwd_held = rwd_credits + 32'(m2s_rwd_credit_i);
      automatic int unsigned birsp_held = birsp_credits + 32'(m2s_birsp_credit_i);
      automatic int unsigned ndr_o = ndr_out;
      automatic int unsigned drs_o = drs_out;
      automatic int unsigned bisnp_o = bisnp_out;
      automatic int unsigned ndr_d = ndr_due;
      automatic int unsigned drs_d = drs_due;
      automatic int unsigned bisnp_d = bisnp_due;
      int opcode;
      int snp;
      int tag;
      int poison;
      longint line_addr;
      longint mask;
      bit [LineBits-1:0] data;

      // Count the credits the block returns
      if (req_held > Cfg.M2sReqCredits)
        channel_error("block returned too many M2S request credits");
      if (rwd_held > Cfg.M2sRwdCredits) begin
        channel_error("block returned too many M2S request-with-data credits");
      end
      if (birsp_held > M2sBirspCredits) channel_error("block returned too many M2S BIRsp credits");

      // Take the block's responses, which count as progress for the watchdog
      if (s2m_ndr_valid_i || s2m_drs_valid_i || s2m_bisnp_valid_i)
        au_tb_axi_pkg::last_progress = au_tb_axi_pkg::cycle_count;
      if (s2m_ndr_valid_i) begin
        if (ndr_o == 0) channel_error("S2M NDR sent without a credit");
        else ndr_o--;
        ndr_buffer.push_back(s2m_ndr_i);
      end
      if (s2m_drs_valid_i) begin
        if (drs_o == 0) channel_error("S2M DRS sent without a credit");
        else drs_o--;
        drs_buffer.push_back(s2m_drs_i);
      end
      if (chan_open(ChanNdr) && ndr_buffer.size() != 0) begin
        automatic s2m_ndr_t msg = ndr_buffer.pop_front();
        au_dm_s2m_ndr(int'(msg.opcode), int'(msg.tag));
        ndr_d++;
      end
      if (chan_open(ChanDrs) && drs_buffer.size() != 0) begin
        automatic s2m_drs_t msg = drs_buffer.pop_front();
        au_dm_s2m_drs(int'(msg.tag), int'(msg.poison), msg.data);
        drs_d++;
      end

      // Take BISnps; the host gives each credit back as soon as it has the snoop
      if (s2m_bisnp_valid_i) begin
        if (bisnp_o == 0) channel_error("S2M BISnp sent without a credit");
        else bisnp_o--;
        bisnp_buffer.push_back(s2m_bisnp_i);
      end
      if (chan_open(ChanBisnp) && bisnp_buffer.size() != 0) begin
        automatic s2m_bisnp_t msg = bisnp_buffer.pop_front();
        au_dm_s2m_bisnp(int'(msg.opcode), int'(msg.tag), longint'(msg.addr));
        bisnp_d++;
      end

      // Return S2M credits once ready. Credits kept back by a cap are not returned while the
      // channel is starved, so the block keeps only what it held when the starvation began.
      s2m_ndr_credit_o <= 1'b0;
      s2m_drs_credit_o <= 1'b0;
      s2m_bisnp_credit_o <= 1'b0;
      if (ready_wait != 0) begin
        ready_wait <= ready_wait - 1;
        ndr_d = grant[ChanNdr];
        drs_d = grant[ChanDrs];
        bisnp_d = grant[ChanBisnp];
      end else begin
        if (bisnp_d != 0 && below_cap(ChanBisnp, bisnp_o) && !starved(ChanBisnp)) begin
          s2m_bisnp_credit_o <= 1'b1;
          bisnp_d--;
          bisnp_o++;
        end
        if (ndr_d != 0 && below_cap(ChanNdr, ndr_o) && !starved(ChanNdr)) begin
          s2m_ndr_credit_o <= 1'b1;
          ndr_d--;
          ndr_o++;
        end
        if (drs_d != 0 && below_cap(ChanDrs, drs_o) && !starved(ChanDrs)) begin
          s2m_drs_credit_o <= 1'b1;
          drs_d--;
          drs_o++;
        end
      end

      // Advance the host side, telling it how many messages the block may hold
      au_dm_m2s_held(int'(Cfg.M2sReqCredits) - int'(req_held),
                     int'(Cfg.M2sRwdCredits) - int'(rwd_held));
      au_dm_tick(longint'(au_tb_axi_pkg::cycle_count));

      // Send at most one message per channel
      m2s_req_valid_o <= 1'b0;
      if (req_held != 0 && chan_open(
              ChanReq
          ) && au_dm_m2s_req_pop(
              opcode, snp, tag, line_addr
          ) != 0) begin
        m2s_req_valid_o <= 1'b1;
        m2s_req_o.opcode <= m2s_req_opcode_e'(opcode);
        m2s_req_o.snp_type <= m2s_snp_type_e'(snp);
        m2s_req_o.tag <= mem_tag_t'(tag);
        m2s_req_o.addr <= line_addr_t'(line_addr);
        req_held--;
      end
      m2s_rwd_valid_o <= 1'b0;
      if (rwd_held != 0 && chan_open(
              ChanRwd
          ) && au_dm_m2s_rwd_pop(
              opcode, snp, tag, line_addr, poison, mask, data
          ) != 0) begin
        m2s_rwd_valid_o <= 1'b1;
        m2s_rwd_o.opcode <= m2s_rwd_opcode_e'(opcode);
        m2s_rwd_o.snp_type <= m2s_snp_type_e'(snp);
        m2s_rwd_o.tag <= mem_tag_t'(tag);
        m2s_rwd_o.addr <= line_addr_t'(line_addr);
        m2s_rwd_o.poison <= poison[0];
        m2s_rwd_o.mask <= line_mask_t'(mask);
        m2s_rwd_o.data <= data;
        rwd_held--;
      end

      m2s_birsp_valid_o <= 1'b0;
      if (birsp_held != 0 && chan_open(ChanBirsp) && au_dm_m2s_birsp_pop(opcode, tag) != 0) begin
        m2s_birsp_valid_o <= 1'b1;
        m2s_birsp_o.opcode <= m2s_birsp_opcode_e'(opcode);
        m2s_birsp_o.tag <= bi_tag_t'(tag);
        birsp_held--;
      end

      req_credits <= req_held;
      rwd_credits <= rwd_held;
      birsp_credits <= birsp_held;
      ndr_out <= ndr_o;
      drs_out <= drs_o;
      bisnp_out <= bisnp_o;
      ndr_due <= ndr_d;
      drs_due <= drs_d;
      bisnp_due <= bisnp_d;
    end
  end

  // Channel rules
  `AU_ASSERT_KNOWN(S2mValidKnown_A, {s2m_ndr_valid_i, s2m_drs_valid_i, s2m_bisnp_valid_i})
  `AU_ASSERT_KNOWN(M2sCreditsKnown_A, {m2s_req_credit_i, m2s_rwd_credit_i, m2s_birsp_credit_i})
  `AU_ASSERT(BisnpPayloadKnown_A, !s2m_bisnp_valid_i || !$isunknown(s2m_bisnp_i))
  `AU_ASSERT(NdrPayloadKnown_A, !s2m_ndr_valid_i || !$isunknown(s2m_ndr_i))
  `AU_ASSERT(DrsTagKnown_A, !s2m_drs_valid_i || !$isunknown({s2m_drs_i.tag, s2m_drs_i.poison}))

endmodule
