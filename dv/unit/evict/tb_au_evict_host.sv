// Eviction buffer and host agent unit test

module tb_au_evict_host;

  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::mem_req_t;
  import au_mem_pkg::mem_wr_rsp_t;
  import au_mem_pkg::mem_client_tag_t;

  // Take the build configuration, with the grid overrides of the runner
  function automatic au_cfg_t bench_cfg();
    au_cfg_t cfg;
    cfg = AuCfgDefault;
`ifdef AU_TB_EVICTS
    cfg.NumEvicts = `AU_TB_EVICTS;
`endif
`ifdef AU_TB_MSHRS
    cfg.NumMshrs = `AU_TB_MSHRS;
`endif
`ifdef AU_TB_REQ_LANES
    cfg.D2hReqLanes = `AU_TB_REQ_LANES;
`endif
`ifdef AU_TB_RSP_LANES
    cfg.H2dRspLanes = `AU_TB_RSP_LANES;
`endif
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = bench_cfg();
  localparam int unsigned ReqLanes = Cfg.D2hReqLanes;
  localparam int unsigned RspLanes = Cfg.H2dRspLanes;
  localparam int unsigned Evicts = Cfg.NumEvicts;
  localparam int unsigned Mshrs = Cfg.NumMshrs;
  localparam int unsigned Timeout = 2000;

  // Bookkeeping
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  function automatic void progress(string what);
    $display("[cycle %0d] %s", cycle, what);
  endfunction

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Snoop stage of the eviction buffer
  logic                         entry_snoop_valid = 1'b0;
  logic                         entry_snoop_ready;
  evict_snoop_t                 entry_snoop = '0;
  logic                         entry_answer_valid;
  evict_answer_t                entry_answer;

  // Eviction buffer ports
  logic                         cfg_clean_evict = 1'b0;
  line_addr_t                   lookup_addr = '0;
  evict_lookup_t                lookup;
  logic                         alloc_valid = 1'b0;
  evict_ready_t                 alloc_ready;
  evict_id_t                    alloc_id;
  evict_alloc_t                 alloc = '0;
  walk_claims_t                 claims = '0;
  logic                         claims_device = 1'b0;
  logic                         victim_valid = 1'b0;
  victim_data_t                 victim = '0;
  logic                         merge_valid = 1'b0;
  evict_merge_t                 merge = '0;
  logic                         evict_req_valid;
  logic                         evict_req_ready;
  d2h_req_t                     evict_req;
  logic          [RspLanes-1:0] evict_go_valid;
  evict_go_t     [RspLanes-1:0] evict_go;
  logic          [  Evicts-1:0] evict_expect_go;
  logic                         evict_data_valid;
  logic                         evict_data_ready;
  d2h_data_t                    evict_data;
  logic                         write_done_valid;
  write_done_t                  write_done;
  logic                         release_valid;
  line_addr_t                   release_addr;
  logic                         evict_err_valid;
  err_event_t                   evict_err;

  // Device-memory writes and the granule check
  logic                         mem_req_valid;
  logic                         mem_req_ready = 1'b0;
  mem_req_t                     mem_req;
  logic                         mem_rsp_valid = 1'b0;
  logic                         mem_rsp_ready;
  mem_wr_rsp_t                  mem_rsp = '0;
  logic                         block_valid = 1'b0;
  line_addr_t                   block_base = '0;
  line_addr_t                   block_mask = '0;
  logic                         in_granule;

  // Recalls of the flip engine
  logic                         recall_valid = 1'b0;
  logic                         recall_ready;
  d2h_req_t                     recall = '0;
  logic          [RspLanes-1:0] recall_go_valid;
  h2d_rsp_t      [RspLanes-1:0] recall_go;

  // Channels
  logic          [ReqLanes-1:0] d2h_req_valid;
  d2h_req_t      [ReqLanes-1:0] d2h_req;
  logic          [ReqLanes-1:0] d2h_req_credit = '0;
  logic                         d2h_rsp_valid;
  d2h_rsp_t                     d2h_rsp;
  logic                         d2h_rsp_credit = 1'b0;
  logic                         d2h_data_valid;
  d2h_data_t                    d2h_data;
  logic                         d2h_data_credit = 1'b0;
  logic                         h2d_req_valid = 1'b0;
  h2d_req_t                     h2d_req = '0;
  logic                         h2d_req_credit;
  logic          [RspLanes-1:0] h2d_rsp_valid = '0;
  h2d_rsp_t      [RspLanes-1:0] h2d_rsp = '0;
  logic          [RspLanes-1:0] h2d_rsp_credit;
  logic                         h2d_data_valid = 1'b0;
  h2d_data_t                    h2d_data = '0;
  logic                         h2d_data_credit;

  // MSHR file side
  logic                         mshr_req_valid = 1'b0;
  logic                         mshr_req_ready;
  d2h_req_t                     mshr_req = '0;
  logic          [RspLanes-1:0] mshr_go_valid;
  mshr_go_t      [RspLanes-1:0] mshr_go;
  logic                         mshr_data_valid;
  logic                         mshr_data_ready = 1'b1;
  mshr_data_t                   mshr_data;
  logic          [   Mshrs-1:0] mshr_expect_go = '0;
  logic          [   Mshrs-1:0] mshr_expect_data = '0;

  // Snoop engine side
  logic                         snoop_req_valid;
  logic                         snoop_req_ready = 1'b1;
  h2d_req_t                     snoop_req;
  logic                         snoop_rsp_valid = 1'b0;
  logic                         snoop_rsp_ready;
  d2h_rsp_t                     snoop_rsp = '0;
  logic                         snoop_data_valid = 1'b0;
  logic                         snoop_data_ready;
  d2h_data_t                    snoop_data = '0;
  logic                         host_err_valid;
  err_event_t                   host_err;

  // Devices under test
  au_evict #(
      .Cfg(Cfg)
  ) u_evict (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_clean_evict_i   (cfg_clean_evict),
      .lookup_addr_i       (lookup_addr),
      .lookup_o            (lookup),
      .snoop_valid_i       (entry_snoop_valid),
      .snoop_ready_o       (entry_snoop_ready),
      .snoop_i             (entry_snoop),
      .snoop_answer_valid_o(entry_answer_valid),
      .snoop_answer_o      (entry_answer),
      .alloc_valid_i       (alloc_valid),
      .alloc_ready_o       (alloc_ready),
      .alloc_id_o          (alloc_id),
      .alloc_i             (alloc),
      .claims_i            (claims),
      .claims_device_i     (claims_device),
      .victim_valid_i      (victim_valid),
      .victim_i            (victim),
      .merge_valid_i       (merge_valid),
      .merge_i             (merge),
      .req_valid_o         (evict_req_valid),
      .req_ready_i         (evict_req_ready),
      .req_o               (evict_req),
      .go_valid_i          (evict_go_valid),
      .go_i                (evict_go),
      .expect_go_o         (evict_expect_go),
      .data_valid_o        (evict_data_valid),
      .data_ready_i        (evict_data_ready),
      .data_o              (evict_data),
      .mem_req_valid_o     (mem_req_valid),
      .mem_req_ready_i     (mem_req_ready),
      .mem_req_o           (mem_req),
      .mem_rsp_valid_i     (mem_rsp_valid),
      .mem_rsp_ready_o     (mem_rsp_ready),
      .mem_rsp_i           (mem_rsp),
      .block_valid_i       (block_valid),
      .block_base_i        (block_base),
      .block_mask_i        (block_mask),
      .in_granule_o        (in_granule),
      .write_done_valid_o  (write_done_valid),
      .write_done_o        (write_done),
      .release_valid_o     (release_valid),
      .release_addr_o      (release_addr),
      .err_valid_o         (evict_err_valid),
      .err_o               (evict_err)
  );

  au_host_agent #(
      .Cfg(Cfg)
  ) u_host_agent (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_i       (init_done),
      .d2h_req_valid_o   (d2h_req_valid),
      .d2h_req_o         (d2h_req),
      .d2h_req_credit_i  (d2h_req_credit),
      .d2h_rsp_valid_o   (d2h_rsp_valid),
      .d2h_rsp_o         (d2h_rsp),
      .d2h_rsp_credit_i  (d2h_rsp_credit),
      .d2h_data_valid_o  (d2h_data_valid),
      .d2h_data_o        (d2h_data),
      .d2h_data_credit_i (d2h_data_credit),
      .h2d_req_valid_i   (h2d_req_valid),
      .h2d_req_i         (h2d_req),
      .h2d_req_credit_o  (h2d_req_credit),
      .h2d_rsp_valid_i   (h2d_rsp_valid),
      .h2d_rsp_i         (h2d_rsp),
      .h2d_rsp_credit_o  (h2d_rsp_credit),
      .h2d_data_valid_i  (h2d_data_valid),
      .h2d_data_i        (h2d_data),
      .h2d_data_credit_o (h2d_data_credit),
      .mshr_req_valid_i  (mshr_req_valid),
      .mshr_req_ready_o  (mshr_req_ready),
      .mshr_req_i        (mshr_req),
      .evict_req_valid_i (evict_req_valid),
      .evict_req_ready_o (evict_req_ready),
      .evict_req_i       (evict_req),
      .recall_valid_i    (recall_valid),
      .recall_ready_o    (recall_ready),
      .recall_i          (recall),
      .recall_go_valid_o (recall_go_valid),
      .recall_go_o       (recall_go),
      .mshr_go_valid_o   (mshr_go_valid),
      .mshr_go_o         (mshr_go),
      .mshr_data_valid_o (mshr_data_valid),
      .mshr_data_ready_i (mshr_data_ready),
      .mshr_data_o       (mshr_data),
      .mshr_expect_go_i  (mshr_expect_go),
      .mshr_expect_data_i(mshr_expect_data),
      .evict_go_valid_o  (evict_go_valid),
      .evict_go_o        (evict_go),
      .evict_expect_go_i (evict_expect_go),
      .evict_data_valid_i(evict_data_valid),
      .evict_data_ready_o(evict_data_ready),
      .evict_data_i      (evict_data),
      .snoop_req_valid_o (snoop_req_valid),
      .snoop_req_ready_i (snoop_req_ready),
      .snoop_req_o       (snoop_req),
      .snoop_done_i      (snoop_req_valid && snoop_req_ready),
      .snoop_rsp_valid_i (snoop_rsp_valid),
      .snoop_rsp_ready_o (snoop_rsp_ready),
      .snoop_rsp_i       (snoop_rsp),
      .snoop_data_valid_i(snoop_data_valid),
      .snoop_data_ready_o(snoop_data_ready),
      .snoop_data_i      (snoop_data),
      .err_valid_o       (host_err_valid),
      .err_o             (host_err)
  );

  // Host side of the channels
  // Credits the host has granted on each D2H channel and not yet seen used
  int req_credits_held = 0;
  int rsp_credits_held = 0;
  int data_credits_held = 0;
  // Credits still to be returned to the block by the feeder
  int req_credit_budget = 0;
  int rsp_credit_budget = 0;
  int data_credit_budget = 0;
  // Return a credit for every message taken, like a receiver with a buffer
  bit auto_credit = 1'b0;
  // Withhold credits on one channel to starve it
  bit hold_req = 1'b0;
  bit hold_rsp = 1'b0;
  bit hold_data = 1'b0;

  // Credits the block has returned on each H2D channel and not yet used
  int h2d_req_credits = 0;
  int h2d_rsp_credits = 0;
  int h2d_data_credits = 0;
  int h2d_req_credit_total = 0;
  int h2d_rsp_credit_total = 0;
  int h2d_data_credit_total = 0;

  // What the block sent
  typedef struct {
    d2h_req_t req;
    int lane;
    longint unsigned cycle;
  } req_seen_t;
  req_seen_t req_log[$];
  d2h_rsp_t rsp_log[$];
  d2h_data_t data_log[$];
  longint unsigned data_cycle_log[$];
  h2d_req_t snoop_log[$];
  mshr_go_t mshr_go_log[$];
  int mshr_go_lane_log[$];
  mshr_data_t mshr_data_log[$];
  line_addr_t release_log[$];
  write_done_t done_log[$];
  err_event_t err_log[$];
  int unsigned evict_go_count = 0;
  mem_req_t mem_log[$];
  h2d_rsp_t recall_go_log[$];
  int recall_go_lane_log[$];

  // Feed credits to the block, one per lane per cycle
  always @(posedge clk) begin
    #1;
    for (int lane = 0; lane < ReqLanes; lane++) begin
      d2h_req_credit[lane] = 1'b0;
      if (req_credit_budget > 0 && !hold_req) begin
        d2h_req_credit[lane] = 1'b1;
        req_credit_budget--;
      end
    end
    d2h_rsp_credit = 1'b0;
    if (rsp_credit_budget > 0 && !hold_rsp) begin
      d2h_rsp_credit = 1'b1;
      rsp_credit_budget--;
    end
    d2h_data_credit = 1'b0;
    if (data_credit_budget > 0 && !hold_data) begin
      d2h_data_credit = 1'b1;
      data_credit_budget--;
    end
  end

  // Sample every output in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n) begin
      // D2H request: credit held, lane 1 only beside lane 0
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid[lane]) begin
          check(req_credits_held > 0, $sformatf("D2H request on lane %0d without a credit", lane));
          req_credits_held--;
          req_log.push_back('{req: d2h_req[lane], lane: lane, cycle: cycle});
          if (auto_credit) req_credit_budget++;
        end
      end
      if (ReqLanes > 1 && d2h_req_valid[ReqLanes-1]) begin
        check(d2h_req_valid[0], "D2H request lane 1 used without lane 0");
      end
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_credit[lane]) req_credits_held++;
      end

      if (d2h_rsp_valid) begin
        check(rsp_credits_held > 0, "D2H response without a credit");
        rsp_credits_held--;
        rsp_log.push_back(d2h_rsp);
        if (auto_credit) rsp_credit_budget++;
      end
      if (d2h_rsp_credit) rsp_credits_held++;

      if (d2h_data_valid) begin
        check(data_credits_held > 0, "D2H data without a credit");
        data_credits_held--;
        data_log.push_back(d2h_data);
        data_cycle_log.push_back(cycle);
        if (auto_credit) data_credit_budget++;
      end
      if (d2h_data_credit) data_credits_held++;

      // H2D credits returned by the block
      if (h2d_req_credit) begin
        h2d_req_credits++;
        h2d_req_credit_total++;
      end
      for (int lane = 0; lane < RspLanes; lane++) begin
        if (h2d_rsp_credit[lane]) begin
          h2d_rsp_credits++;
          h2d_rsp_credit_total++;
        end
      end
      if (h2d_data_credit) begin
        h2d_data_credits++;
        h2d_data_credit_total++;
      end

      // Inner ports
      for (int lane = 0; lane < RspLanes; lane++) begin
        if (mshr_go_valid[lane]) begin
          mshr_go_log.push_back(mshr_go[lane]);
          mshr_go_lane_log.push_back(lane);
        end
        if (evict_go_valid[lane]) evict_go_count++;
      end
      if (mshr_data_valid && mshr_data_ready) mshr_data_log.push_back(mshr_data);
      for (int lane = 0; lane < RspLanes; lane++) begin
        if (recall_go_valid[lane]) begin
          recall_go_log.push_back(recall_go[lane]);
          recall_go_lane_log.push_back(lane);
        end
      end
      if (mem_req_valid && mem_req_ready) mem_log.push_back(mem_req);
      check(mem_rsp_ready, "memory write response refused");
      if (snoop_req_valid && snoop_req_ready) snoop_log.push_back(snoop_req);
      if (write_done_valid) done_log.push_back(write_done);
      if (evict_err_valid) err_log.push_back(evict_err);
      if (host_err_valid) err_log.push_back(host_err);
    end
  end

  // Count the overlaps the random traffic reaches
  int unsigned both_request_lanes = 0;
  int unsigned evict_req_offered = 0;
  int unsigned both_response_lanes = 0;
  int unsigned victim_beside_merge = 0;
  int unsigned alloc_refused = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (ReqLanes > 1 && &d2h_req_valid) both_request_lanes++;
      if (evict_req_valid) evict_req_offered++;
      if (RspLanes > 1 && &h2d_rsp_valid) both_response_lanes++;
      if (victim_valid && merge_valid) victim_beside_merge++;
    end
  end

  // Pick the answer bit that allows an allocation. A claimed walk step
  // never carries write data, so it does not wait for the merge stage, and
  // a claim of rank k (k older claims) takes bit k of its claimed field.
  // Only a flip's walk, whose claims are all for device-memory lines, uses
  // the claimed device field.
  bit alloc_claimed = 1'b0;
  int alloc_rank = 0;
  int alloc_rank_sent = 0;

  function automatic bit alloc_allowed(evict_ready_t ready, evict_alloc_t request, bit claimed,
                                       int rank);
    if (claimed) begin
      return (request.kind == EvictDevice && claims_device) ? ready.claimed_device[rank] :
          ready.claimed_host[rank];
    end
    return evict_open(ready, request.kind, request.data_from_array);
  endfunction

  // Set rank bit k while more than k entries are left
  function automatic walk_claims_t rank_mask(int left);
    walk_claims_t mask = '0;
    for (int rank = 0; rank < WalkSteps; rank++) mask[rank] = left > rank;
    return mask;
  endfunction

  // Model of the allocation answer, from the free entries, the claims and
  // the merge stage as the bench sees them at the ports. While a command's
  // walk claims, a device-memory allocation without a claim also leaves the
  // reserve to the claims. An allocation takes its entry
  // at the edge that ends its cycle, a release output shows an entry freed at
  // the edge that began it, and a merge input fills the merge stage for the
  // next cycle.
  localparam int unsigned AnswerBits = $bits(evict_ready_t);
  int unsigned model_free = Evicts;
  bit model_merge_stage = 1'b0;
  bit alloc_sent_before = 1'b0;
  bit merge_sent_before = 1'b0;
  int unsigned answer_seen_high[AnswerBits];
  int unsigned answer_seen_low[AnswerBits];
  int unsigned claims_held_host_off = 0;
  int unsigned claims_held_device_off = 0;
  int unsigned flip_claims_held = 0;

  // Name an answer bit, and tell whether this size can raise it at all
  function automatic string answer_name(int bit_index);
    evict_ready_t probe = '0;
    probe[bit_index] = 1'b1;
    for (int rank = 0; rank < WalkSteps; rank++) begin
      if (probe.claimed_host[rank]) return $sformatf("claimed host [%0d]", rank);
      if (probe.claimed_device[rank]) return $sformatf("claimed device [%0d]", rank);
    end
    if (probe.host) return "host";
    if (probe.host_data) return "host data";
    if (probe.device) return "device";
    return "device data";
  endfunction

  function automatic bit answer_can_rise(int bit_index);
    evict_ready_t probe = '0;
    probe[bit_index] = 1'b1;
    for (int rank = 0; rank < WalkSteps; rank++) begin
      if (probe.claimed_host[rank]) return Evicts > Cfg.EvictDmReserve + rank;
      if (probe.claimed_device[rank]) return Evicts > rank;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      model_free = Evicts;
      model_merge_stage = 1'b0;
      alloc_sent_before = 1'b0;
      merge_sent_before = 1'b0;
    end else begin
      int unsigned  open;
      int unsigned  device_keep;
      evict_ready_t expected;
      if (alloc_sent_before) model_free--;
      if (release_valid) model_free++;
      model_merge_stage = merge_sent_before;
      open = (model_free > $countones(claims)) ? model_free - $countones(claims) : 0;
      device_keep = (claims != '0 && !claims_device) ? Cfg.EvictDmReserve : 0;
      expected.claimed_host = rank_mask(int'(model_free) - int'(Cfg.EvictDmReserve));
      expected.claimed_device = rank_mask(model_free);
      expected.host = open > Cfg.EvictDmReserve;
      expected.host_data = expected.host && !model_merge_stage;
      expected.device = open > device_keep;
      expected.device_data = expected.device && !model_merge_stage;
      check(alloc_ready == expected, $sformatf(
            {
              "allocation answer: claimed host %b, claimed device %b, host %b, host data %b,",
              " device %b, device data %b; expected %b, %b, %b, %b, %b, %b with %0d free,",
              " claims %b, flip claims %0b, merge stage %0b"
            },
            alloc_ready.claimed_host,
            alloc_ready.claimed_device,
            alloc_ready.host,
            alloc_ready.host_data,
            alloc_ready.device,
            alloc_ready.device_data,
            expected.claimed_host,
            expected.claimed_device,
            expected.host,
            expected.host_data,
            expected.device,
            expected.device_data,
            model_free,
            claims,
            claims_device,
            model_merge_stage
            ));
      for (int b = 0; b < AnswerBits; b++) begin
        if (alloc_ready[b]) answer_seen_high[b]++;
        else answer_seen_low[b]++;
      end
      if (alloc_ready.claimed_host[0] && !alloc_ready.host) claims_held_host_off++;
      if (open != 0 && !alloc_ready.device) claims_held_device_off++;
      if (claims != '0 && claims_device) flip_claims_held++;
      if (alloc_valid) begin
        check(alloc_allowed(alloc_ready, alloc, alloc_claimed, alloc_rank), $sformatf(
              "bench sent an allocation that the answer does not allow (claimed %0b, rank %0d)",
              alloc_claimed,
              alloc_rank
              ));
      end
      alloc_sent_before = alloc_valid;
      merge_sent_before = merge_valid;
    end
  end

  // Line lookup against a shadow of the lines held
  evict_id_t shadow_id[line_addr_t];
  bit lookup_random = 1'b1;

  always @(negedge clk) begin
    if (rst_n) begin
      if (release_valid) begin
        check(shadow_id.exists(release_addr), $sformatf(
              "release of line %0h that is not held", release_addr));
        release_log.push_back(release_addr);
        if (shadow_id.exists(release_addr)) shadow_id.delete(release_addr);
      end
      check(lookup.hit == shadow_id.exists(lookup_addr), $sformatf(
            "lookup of line %0h: hit %0b", lookup_addr, lookup.hit));
      if (lookup.hit && shadow_id.exists(lookup_addr)) begin
        check(lookup.id == shadow_id[lookup_addr], "lookup returns the wrong entry");
      end
      if (alloc_valid) begin
        check(!shadow_id.exists(alloc.addr), $sformatf("line %0h allocated twice", alloc.addr));
        foreach (shadow_id[line]) begin
          check(shadow_id[line] != alloc_id, "entry id allocated twice");
        end
        shadow_id[alloc.addr] = alloc_id;
      end
    end
  end

  // Look up held and random lines
  always @(posedge clk) begin
    #1;
    if (lookup_random && shadow_id.num() > 0 && $urandom_range(1) == 0) begin
      int pick = $urandom_range(shadow_id.num() - 1);
      foreach (shadow_id[line]) begin
        if (pick == 0) lookup_addr = line;
        pick--;
      end
    end else begin
      lookup_addr = line_addr_t'({$urandom, $urandom});
    end
  end

  // Stimulus helpers
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) next_cycle();
  endtask

  task automatic send_rsp(h2d_rsp_t message);
    int waited = 0;
    while (h2d_rsp_credits < 1 && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(h2d_rsp_credits >= 1, "no H2D response credit to send with");
    h2d_rsp_credits--;
    h2d_rsp_valid[0] = 1'b1;
    h2d_rsp[0] = message;
    next_cycle();
    h2d_rsp_valid = '0;
  endtask

  // Send two responses in one cycle (lane 0 first)
  task automatic send_rsp_pair(h2d_rsp_t first, h2d_rsp_t second);
    int waited = 0;
    while (h2d_rsp_credits < 2 && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(h2d_rsp_credits >= 2, "no H2D response credits to send with");
    h2d_rsp_credits -= 2;
    h2d_rsp_valid[0] = 1'b1;
    h2d_rsp[0] = first;
    h2d_rsp_valid[RspLanes-1] = 1'b1;
    h2d_rsp[RspLanes-1] = second;
    next_cycle();
    h2d_rsp_valid = '0;
  endtask

  task automatic send_data(h2d_data_t message);
    int waited = 0;
    while (h2d_data_credits < 1 && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(h2d_data_credits >= 1, "no H2D data credit to send with");
    h2d_data_credits--;
    h2d_data_valid = 1'b1;
    h2d_data = message;
    next_cycle();
    h2d_data_valid = 1'b0;
  endtask

  task automatic send_snoop(h2d_req_t message);
    int waited = 0;
    while (h2d_req_credits < 1 && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(h2d_req_credits >= 1, "no H2D request credit to send with");
    h2d_req_credits--;
    h2d_req_valid = 1'b1;
    h2d_req = message;
    next_cycle();
    h2d_req_valid = 1'b0;
  endtask

  function automatic h2d_rsp_t go_message(h2d_rsp_opcode_e opcode, cqid_t cqid, uqid_t uqid,
                                          mesi_e state);
    h2d_rsp_t message;
    message.opcode = opcode;
    message.state  = state;
    message.cqid   = cqid;
    message.uqid   = uqid;
    return message;
  endfunction

  function automatic cqid_t evict_cqid(evict_id_t id);
    return {CqidEvict, CqidIndexWidth'(id)};
  endfunction

  function automatic cqid_t mshr_cqid(int id);
    return {CqidMshr, CqidIndexWidth'(id)};
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineBits / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic line_mask_t random_mask();
    return line_mask_t'({$urandom, $urandom});
  endfunction

  function automatic line_addr_t random_addr();
    line_addr_t value;
    do begin
      value = line_addr_t'({$urandom, $urandom});
    end while (shadow_id.exists(
        value
    ));
    return value;
  endfunction

  // Allocate an entry as the tag pipeline does: send it only in a cycle
  // whose answer allows its kind, marked as a claimed walk step of a given
  // rank or not. With random_rank, a claimed step takes a new rank below
  // the count of claims in every cycle it waits, as the walker's ranks move
  // while older claims are served and dropped.
  task automatic do_alloc(evict_alloc_t request, output evict_id_t id, input bit claimed = 1'b0,
                          input int rank = 0, input bit random_rank = 1'b0);
    int waited = 0;
    bit allowed;
    alloc = request;
    alloc_claimed = claimed;
    forever begin
      if (claimed && random_rank) begin
        rank = $urandom_range((claims == '0) ? 0 : $countones(claims) - 1);
      end
      alloc_rank = rank;
      allowed = alloc_allowed(alloc_ready, request, claimed, rank);
      if (allowed || waited >= Timeout) break;
      alloc_refused++;
      next_cycle();
      waited++;
    end
    check(allowed, "allocation never allowed");
    alloc_valid = allowed;
    alloc_rank_sent = rank;
    @(negedge clk);
    id = alloc_id;
    next_cycle();
    alloc_valid   = 1'b0;
    alloc_claimed = 1'b0;
    alloc_rank    = 0;
  endtask

  function automatic evict_alloc_t make_alloc(evict_kind_e kind, line_addr_t addr,
                                              bit data_from_array);
    evict_alloc_t request;
    request = '0;
    request.addr = addr;
    request.kind = kind;
    request.data_from_array = data_from_array;
    request.port = port_id_t'($urandom_range(Cfg.NumPorts - 1));
    request.slot = slot_t'($urandom);
    request.mask = random_mask();
    request.data = random_line();
    if (kind == EvictItoMWr) request.mask = '1;
    return request;
  endfunction

  task automatic send_victim(evict_id_t id, bit uncorrectable, line_data_t data);
    victim_valid = 1'b1;
    victim.id = id;
    victim.uncorrectable = uncorrectable;
    victim.data = data;
    next_cycle();
    victim_valid = 1'b0;
  endtask

  task automatic send_merge(evict_id_t id, bit poison, line_data_t data, bit cancel = 1'b0);
    merge_valid = 1'b1;
    merge.id = id;
    merge.poison = poison;
    merge.data = data;
    merge.cancel = cancel;
    next_cycle();
    merge_valid = 1'b0;
  endtask

  task automatic send_mshr_req(d2h_req_opcode_e opcode, int id, line_addr_t addr);
    int waited = 0;
    mshr_req_valid  = 1'b1;
    mshr_req.opcode = opcode;
    mshr_req.cqid   = mshr_cqid(id);
    mshr_req.addr   = addr;
    @(negedge clk);
    while (!mshr_req_ready && waited < Timeout) begin
      @(negedge clk);
      waited++;
    end
    check(mshr_req_ready, "MSHR request never sent");
    next_cycle();
    mshr_req_valid = 1'b0;
  endtask

  // Wait until a log holds at least n entries
  task automatic wait_req(int n, string what);
    int waited = 0;
    while (req_log.size() < n && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(req_log.size() >= n, {"D2H request never sent: ", what});
  endtask

  task automatic wait_data(int n, string what);
    int waited = 0;
    while (data_log.size() < n && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(data_log.size() >= n, {"D2H data never sent: ", what});
  endtask

  task automatic wait_release(int n, string what);
    int waited = 0;
    while (release_log.size() < n && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(release_log.size() >= n, {"entry never released: ", what});
  endtask

  task automatic wait_done(int n, string what);
    int waited = 0;
    while (done_log.size() < n && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(done_log.size() >= n, {"write completion never sent: ", what});
  endtask

  task automatic wait_err(int n, string what);
    int waited = 0;
    while (err_log.size() < n && waited < Timeout) begin
      next_cycle();
      waited++;
    end
    check(err_log.size() >= n, {"error never reported: ", what});
  endtask

  // Every log empty, no entry held, nothing left over
  task automatic expect_quiet(string what);
    wait_cycles(20);
    check(req_log.size() == 0, $sformatf("%s: %0d stray D2H requests", what, req_log.size()));
    check(data_log.size() == 0, $sformatf("%s: %0d stray D2H data", what, data_log.size()));
    check(rsp_log.size() == 0, $sformatf("%s: %0d stray D2H responses", what, rsp_log.size()));
    check(release_log.size() == 0, $sformatf("%s: %0d stray releases", what, release_log.size()));
    check(done_log.size() == 0, $sformatf("%s: %0d stray completions", what, done_log.size()));
    check(err_log.size() == 0, $sformatf("%s: %0d stray errors", what, err_log.size()));
    check(mshr_go_log.size() == 0, $sformatf("%s: %0d stray MSHR GOs", what, mshr_go_log.size()));
    check(mshr_data_log.size() == 0, $sformatf("%s: stray MSHR data", what));
    check(shadow_id.num() == 0, $sformatf("%s: %0d entries still held", what, shadow_id.num()));
    check(evict_expect_go == '0, $sformatf("%s: entries still expect a GO", what));
    check(mem_log.size() == 0, $sformatf("%s: %0d stray memory writes", what, mem_log.size()));
    check(recall_go_log.size() == 0, $sformatf("%s: stray recall GOs", what));
    check(!mem_req_valid, $sformatf("%s: a memory write is still offered", what));
  endtask

  function automatic void expect_err(err_class_e cls, string what);
    check(err_log.size() > 0, {"missing error: ", what});
    if (err_log.size() > 0) begin
      err_event_t event_seen = err_log.pop_front();
      check(event_seen.cls == cls, $sformatf(
            "%s: error class %0d, expected %0d", what, event_seen.cls, cls));
    end
  endfunction

  // Check a protocol error's address and info (CQID or UQID) as well
  function automatic void expect_err_detail(err_class_e cls, line_addr_t addr, logic [15:0] info,
                                            string what);
    check(err_log.size() > 0, {"missing error: ", what});
    if (err_log.size() > 0) begin
      err_event_t event_seen = err_log.pop_front();
      check(event_seen.cls == cls, $sformatf(
            "%s: error class %0d, expected %0d", what, event_seen.cls, cls));
      check(event_seen.addr == addr, $sformatf(
            "%s: error address %h, expected %h", what, event_seen.addr, addr));
      check(event_seen.info == info, $sformatf(
            "%s: error info %h, expected %h", what, event_seen.info, info));
    end
  endfunction

  `include "tb_au_evict_host_tests.svh"

  // Test sequence
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    progress($sformatf(
             "evict and host agent: %0d entries, %0d MSHRs, %0d request lanes, %0d response lanes",
             Evicts,
             Mshrs,
             ReqLanes,
             RspLanes
             ));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_initial_credits();
    test_clean_no_data();
    test_clean_tag_reuse();
    test_clean_downgrade();
    test_clean_pull();
    test_dirty_pull_before_data();
    test_dirty_drop_and_errors();
    test_itomwr();
    test_write_out();
    test_write_out_cancel();
    test_bad_go_kind();
    test_mshr_path();
    test_two_lanes();
    test_unexpected();
    test_starved_requests();
    test_starved_data();
    test_snoop_path();
    test_reserve();
    test_entry_snoops();
    test_random(400);
    test_reset_mid_traffic();
    test_device_victim();
    test_device_direct_write();
    test_device_reserve();
    test_device_granule();
    test_recalls();
    test_claims();
    test_claims_device();

    // Every answer bit must have been seen both ways, or its check proved
    // little. A claimed host bit of a rank above the entries left over the
    // reserve can never rise on this size and must stay low.
    for (int b = 0; b < AnswerBits; b++) begin
      string name = answer_name(b);
      if (answer_can_rise(b)) begin
        check(answer_seen_high[b] > 0 && answer_seen_low[b] > 0, $sformatf(
              "answer bit %s seen high in %0d cycles and low in %0d",
              name,
              answer_seen_high[b],
              answer_seen_low[b]
              ));
      end else begin
        check(answer_seen_high[b] == 0, $sformatf(
              "answer bit %s seen high in %0d cycles with only %0d entries",
              name,
              answer_seen_high[b],
              Evicts
              ));
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 200_000;
  initial begin
    #(64'd10 * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
