// Eviction buffer

`include "au_assert.svh"

module au_evict
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_evict_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumEvicts,
    localparam int unsigned RspLanes = Cfg.H2dRspLanes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cfg_clean_evict_i,

    // Line lookup from S1
    input  line_addr_t    lookup_addr_i,
    output evict_lookup_t lookup_o,

    // Allocation from S3, and the claims of walk steps that wait for an entry
    input  logic         alloc_valid_i,
    output evict_ready_t alloc_ready_o,
    output evict_id_t    alloc_id_o,
    input  evict_alloc_t alloc_i,
    input  walk_claims_t claims_i,
    input  logic         claims_device_i,

    // Snoops that hit an entry, from S3
    input  logic                        snoop_valid_i,
    output logic                        snoop_ready_o,
    input  evict_snoop_t                snoop_i,
    output logic                        snoop_answer_valid_o,
    output evict_answer_t               snoop_answer_o,
    output logic                        snoop_answer_data_wait_o,
    output logic          [Entries-1:0] snoop_data_wake_o,

    // Victim data from the data array and fill data from the MSHR file
    input logic         victim_valid_i,
    input victim_data_t victim_i,
    input logic         merge_valid_i,
    input evict_merge_t merge_i,

    // Host agent
    input  logic                     req_ready_i,
    output logic                     req_valid_o,
    output d2h_req_t                 req_o,
    input  logic      [RspLanes-1:0] go_valid_i,
    input  evict_go_t [RspLanes-1:0] go_i,
    output logic      [ Entries-1:0] expect_go_o,
    output logic                     data_valid_o,
    input  logic                     data_ready_i,
    output d2h_data_t                data_o,

    // Device-memory writes through the cache-path memory master
    output logic                    mem_req_valid_o,
    input  logic                    mem_req_ready_i,
    output au_mem_pkg::mem_req_t    mem_req_o,
    input  logic                    mem_rsp_valid_i,
    output logic                    mem_rsp_ready_o,
    input  au_mem_pkg::mem_wr_rsp_t mem_rsp_i,

    // Granule under a bias flip
    input  logic       block_valid_i,
    input  line_addr_t block_base_i,
    input  line_addr_t block_mask_i,
    output logic       in_granule_o,

    // Completions
    output logic        write_done_valid_o,
    output write_done_t write_done_o,
    output logic        release_valid_o,
    output line_addr_t  release_addr_o,
    output logic        err_valid_o,
    output err_event_t  err_o
);

  localparam int unsigned IdWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned OpenWidth = CountWidth + $clog2(WalkSteps + 1);
  localparam int unsigned ErrInputs = RspLanes + 1;

  typedef logic [IdWidth-1:0] index_t;

  // Entry state
  logic [Entries-1:0] valid_d, valid_q;
  evict_entry_t [Entries-1:0] entry_d, entry_q;
  line_addr_t [Entries-1:0] addr_q;
  line_mask_t [Entries-1:0] mask_q;
  logic [CountWidth-1:0] free_count_d, free_count_q;

  // Allocation
  logic alloc_fire;
  logic alloc_writes_data;
  logic [OpenWidth-1:0] claim_count;
  logic [OpenWidth-1:0] open_count;
  logic [OpenWidth-1:0] device_keep;
  logic free_valid;
  index_t free_index;
  evict_kind_e alloc_kind;

  // Victim data
  index_t victim_index;

  // Merge stage
  logic merge_valid_q;
  index_t merge_index_q;
  logic merge_poison_q;
  logic merge_cancel_q;
  line_data_t merge_data_q;
  line_data_t write_mask;

  // Request port
  logic [Entries-1:0] req_candidate;
  logic [Entries-1:0] req_grant;
  index_t req_pick;
  logic req_load;
  logic req_accept;
  logic req_valid_q;
  index_t req_id_q;
  d2h_req_t req_q;

  // GO lanes
  logic [RspLanes-1:0] go_bad;
  logic [RspLanes-1:0] go_lost;
  index_t [RspLanes-1:0] go_index;

  // Data port
  logic [Entries-1:0] send_candidate;
  logic [Entries-1:0] send_grant;
  index_t send_pick;
  logic send_load;
  logic data_accept;
  logic data_valid_q;
  index_t data_id_q;
  logic data_from_victim_q;
  logic data_poison_q;
  logic data_bogus_q;
  uqid_t data_uqid_q;
  line_data_t victim_rdata;
  line_data_t write_rdata;

  // Snoops
  logic snoop_valid_q;
  evict_snoop_t snoop_q;
  index_t snoop_index;
  logic snoop_match;
  logic snoop_takes;
  logic snoop_needs_data;
  logic snoop_port_free;
  logic snoop_read;
  logic snoop_done;
  evict_snoop_outcome_e snoop_outcome;
  logic answer_valid_q;
  tracker_id_t answer_tracker_q;
  evict_snoop_outcome_e answer_outcome_q;
  logic answer_poison_q;
  logic answer_from_victim_q;
  logic answer_data_wait_q;
  logic [Entries-1:0] data_wake_d, data_wake_q;

  // Device-memory writes
  logic [Entries-1:0] memory_due;
  logic [Entries-1:0] entry_from_victim;
  logic [Entries-1:0] entry_poison;
  logic memory_port_free;
  logic memory_read;
  index_t memory_read_index;
  logic memory_taken;
  index_t memory_taken_index;
  logic memory_done;
  index_t memory_done_index;
  logic memory_error;
  logic [Entries-1:0] granule_match;
  logic in_granule_q;

  // Release
  logic [Entries-1:0] done;
  logic done_valid;
  index_t done_index;
  logic release_valid_q;
  line_addr_t release_addr_q;
  logic write_done_valid_q;
  write_done_t write_done_q;

  // Errors
  logic [ErrInputs-1:0] err_event_valid;
  err_event_t [ErrInputs-1:0] err_event;

  // Expand a byte mask to bits
  function automatic line_data_t bit_mask(line_mask_t mask);
    line_data_t bits;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      bits[b*8+:8] = {8{mask[b]}};
    end
    return bits;
  endfunction

  function automatic d2h_req_opcode_e request_opcode(evict_kind_e kind);
    case (kind)
      EvictCleanNoData: return D2hCleanEvictNoData;
      EvictClean: return D2hCleanEvict;
      EvictItoMWr: return D2hItoMWr;
      default: return D2hDirtyEvict;
    endcase
  endfunction

  // Line lookup
  always_comb begin
    logic [Entries-1:0] match;
    index_t id;
    id = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      match[i] = valid_q[i] && (addr_q[i] == lookup_addr_i);
      id = id | (match[i] ? index_t'(i) : '0);
    end
    lookup_o.hit = |match;
    lookup_o.id  = evict_id_t'(id);
  end

  // Free entry and allocation
  au_prio_enc #(
      .Width(Entries)
  ) u_free_enc (
      .request_i(~valid_q),
      .valid_o  (free_valid),
      .index_o  (free_index)
  );

  // A clean victim is sent without data unless CleanEvict is selected
  assign alloc_kind = (alloc_i.kind == EvictClean && !cfg_clean_evict_i) ? EvictCleanNoData :
                                                                           alloc_i.kind;
  assign alloc_writes_data = !alloc_i.data_from_array && (alloc_i.kind != EvictCleanNoData);

  // Answer every kind of allocation from registers, so that S3 picks its
  // answer without a path through this unit. The last entries are kept for
  // device-memory lines, so a flip never waits behind host evictions, and
  // entries are kept from allocations without a claim until every claim of
  // a waiting walk step is served. The write-data RAM takes a pending merge
  // first.
  assign claim_count = OpenWidth'($countones(claims_i));
  assign open_count = (OpenWidth'(free_count_q) > claim_count) ?
      (OpenWidth'(free_count_q) - claim_count) : '0;

  // A command's claims may be for host-memory lines, which need the reserve
  // left, so a device-memory line without a claim leaves it to them. The
  // claims of a flip's walk are all for device-memory lines.
  assign device_keep = ((claim_count != '0) && !claims_device_i) ?
      OpenWidth'(Cfg.EvictDmReserve) : '0;

  always_comb begin
    for (int rank = 0; rank < WalkSteps; rank++) begin
      alloc_ready_o.claimed_host[rank] = OpenWidth'(free_count_q) >
          OpenWidth'(Cfg.EvictDmReserve + rank);
      alloc_ready_o.claimed_device[rank] = OpenWidth'(free_count_q) > OpenWidth'(rank);
    end
    alloc_ready_o.host = open_count > OpenWidth'(Cfg.EvictDmReserve);
    alloc_ready_o.host_data = alloc_ready_o.host && !merge_valid_q;
    alloc_ready_o.device = open_count > device_keep;
    alloc_ready_o.device_data = alloc_ready_o.device && !merge_valid_q;
  end

  assign alloc_id_o = evict_id_t'(free_index);
  assign alloc_fire = alloc_valid_i;

  // Merge stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= merge_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_valid_i) begin
      merge_index_q  <= index_t'(merge_i.id);
      merge_poison_q <= merge_i.poison;
      merge_cancel_q <= merge_i.cancel;
      merge_data_q   <= merge_i.data;
    end
  end


  // Request port
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      req_candidate[i] = valid_q[i] && entry_q[i].req_wait;
    end
  end

  au_rr_arb #(
      .Inputs(Entries)
  ) u_req_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (req_candidate),
      .advance_i    (req_load),
      .grant_o      (req_grant),
      .grant_index_o(req_pick)
  );

  assign req_accept = req_valid_q && req_ready_i;
  assign req_load   = (|req_candidate) && (!req_valid_q || req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_id_q <= '0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
      req_id_q <= req_pick;
    end else if (req_accept) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q.opcode <= request_opcode(entry_q[req_pick].kind);
      req_q.cqid   <= {CqidEvict, CqidIndexWidth'(req_pick)};
      req_q.addr   <= addr_q[req_pick];
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // An entry expects its GO from the send of its request
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      expect_go_o[i] = valid_q[i] && entry_q[i].req_sent;
    end
  end

  // Check each GO against the entry kind
  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      go_index[lane] = index_t'(go_i[lane].id);
      go_bad[lane] = (go_i[lane].kind == GoGrant) ||
          (go_i[lane].kind == GoWritePullDrop && entry_q[go_index[lane]].kind == EvictItoMWr);
      go_lost[lane] = (go_i[lane].kind == GoError) &&
          (entry_q[go_index[lane]].kind == EvictDirty ||
           entry_q[go_index[lane]].kind == EvictWriteOut);
      err_event_valid[lane] = go_valid_i[lane] && (go_bad[lane] || go_lost[lane]);
      err_event[lane].cls = go_bad[lane] ? ErrProtocol : ErrGoError;
      err_event[lane].addr = addr_q[go_index[lane]];
      err_event[lane].info = 16'({CqidEvict, CqidIndexWidth'(go_index[lane])});
    end
  end

  // Poisoned victim data that will be sent
  assign victim_index = index_t'(victim_i.id);
  assign err_event_valid[RspLanes] = victim_valid_i && victim_i.uncorrectable &&
      (entry_q[victim_index].kind != EvictCleanNoData);
  assign err_event[RspLanes].cls = ErrVictimPoisoned;
  assign err_event[RspLanes].addr = addr_q[victim_index];
  assign err_event[RspLanes].info = 16'(victim_i.id);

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

  // Snoop stage: one snoop at a time, decided against the entry as it is now
  assign snoop_ready_o = !snoop_valid_q;
  assign snoop_index   = index_t'(snoop_q.id);
  assign snoop_match   = valid_q[snoop_index] && (addr_q[snoop_index] == snoop_q.addr);
  assign snoop_takes   = (snoop_q.kind != OpSnpCur);

  // An entry that has its GO, was snooped before or is an ItoMWr no longer
  // holds the line. The request may still be unsent; it goes out anyway, and
  // the host answers it as an eviction of a line it already took.
  always_comb begin
    snoop_outcome = EvictSnoopRetry;
    if (!snoop_match) begin
      snoop_outcome = EvictSnoopRetry;
    end else if (entry_q[snoop_index].kind == EvictItoMWr || entry_q[snoop_index].kind == EvictDevice ||
                 entry_q[snoop_index].go || entry_q[snoop_index].snooped ||
                 entry_q[snoop_index].finished) begin
      snoop_outcome = EvictSnoopMiss;
    end else if (entry_q[snoop_index].kind == EvictCleanNoData || entry_q[snoop_index].kind == EvictClean) begin
      snoop_outcome = EvictSnoopClean;
    end else if (entry_q[snoop_index].data_wait) begin
      snoop_outcome = EvictSnoopRetry;
    end else begin
      snoop_outcome = EvictSnoopDirty;
    end
  end

  // Read the data only while the data port holds no line, because the port
  // shows the RAM output directly
  assign snoop_needs_data = (snoop_outcome == EvictSnoopDirty);
  assign snoop_port_free = !data_valid_q || data_accept;
  assign snoop_read = snoop_valid_q && snoop_needs_data && snoop_port_free;
  assign snoop_done = snoop_valid_q && (!snoop_needs_data || snoop_port_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= 1'b0;
      answer_valid_q <= 1'b0;
      answer_data_wait_q <= 1'b0;
      data_wake_q <= '0;
    end else begin
      if (snoop_valid_i && snoop_ready_o) begin
        snoop_valid_q <= 1'b1;
      end else if (snoop_done) begin
        snoop_valid_q <= 1'b0;
      end
      answer_valid_q <= snoop_done;
      answer_data_wait_q <= snoop_done && snoop_match && (snoop_outcome == EvictSnoopRetry);
      data_wake_q <= data_wake_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_valid_i && snoop_ready_o) begin
      snoop_q <= snoop_i;
    end
    if (snoop_done) begin
      answer_tracker_q <= snoop_q.tracker;
      answer_outcome_q <= snoop_outcome;
      answer_poison_q <= entry_q[snoop_index].poison;
      answer_from_victim_q <= entry_q[snoop_index].from_victim;
    end
  end

  assign snoop_answer_valid_o = answer_valid_q;
  assign snoop_answer_o.tracker = answer_tracker_q;
  assign snoop_answer_o.outcome = answer_outcome_q;
  assign snoop_answer_o.poison = answer_poison_q;
  assign snoop_answer_o.data = answer_from_victim_q ? victim_rdata : write_rdata;
  assign snoop_answer_data_wait_o = answer_data_wait_q;

  // Report the entries whose data was written, for snoops sent back before it
  always_comb begin
    data_wake_d = '0;
    if (victim_valid_i) begin
      data_wake_d[victim_index] = 1'b1;
    end
    if (merge_valid_q) begin
      data_wake_d[merge_index_q] = 1'b1;
    end
  end

  assign snoop_data_wake_o = data_wake_q;

  // Data port
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      send_candidate[i] = valid_q[i] && entry_q[i].pulled && !entry_q[i].data_wait;
    end
  end

  au_rr_arb #(
      .Inputs(Entries)
  ) u_send_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (send_candidate),
      .advance_i    (send_load),
      .grant_o      (send_grant),
      .grant_index_o(send_pick)
  );

  assign data_accept = data_valid_q && data_ready_i;
  assign send_load   = (|send_candidate) && (!data_valid_q || data_ready_i) && !snoop_read &&
                       !memory_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_id_q <= '0;
      data_from_victim_q <= 1'b0;
      data_poison_q <= 1'b0;
      data_bogus_q <= 1'b0;
      data_uqid_q <= '0;
    end else if (send_load) begin
      data_valid_q <= 1'b1;
      data_id_q <= send_pick;
      data_from_victim_q <= entry_q[send_pick].from_victim;
      data_poison_q <= entry_q[send_pick].poison;
      data_bogus_q <= entry_q[send_pick].snooped;
      data_uqid_q <= entry_q[send_pick].uqid;
    end else if (data_accept) begin
      data_valid_q <= 1'b0;
    end
  end

  // Victim data RAM, written only by the data array
  au_ram_1r1w #(
      .Depth(Entries),
      .Width(LineBits)
  ) u_victim_ram (
      .clk_i  (clk_i),
      .write_i(victim_valid_i),
      .waddr_i(victim_index),
      .wdata_i(victim_i.data),
      .wmask_i('1),
      .read_i (send_load || snoop_read || memory_read),
      .raddr_i(snoop_read ? snoop_index : (memory_read ? memory_read_index : send_pick)),
      .rdata_o(victim_rdata)
  );

  // Write data RAM: allocation data, then fill bytes around the written ones
  always_comb begin
    if (merge_valid_q) begin
      write_mask = ~bit_mask(mask_q[merge_index_q]);
    end else if (alloc_i.kind == EvictWriteOut) begin
      write_mask = bit_mask(alloc_i.mask);
    end else begin
      write_mask = '1;
    end
  end

  au_ram_1r1w #(
      .Depth(Entries),
      .Width(LineBits)
  ) u_write_ram (
      .clk_i  (clk_i),
      .write_i((merge_valid_q && !merge_cancel_q) || (alloc_fire && alloc_writes_data)),
      .waddr_i(merge_valid_q ? merge_index_q : free_index),
      .wdata_i(merge_valid_q ? merge_data_q : alloc_i.data),
      .wmask_i(write_mask),
      .read_i (send_load || snoop_read || memory_read),
      .raddr_i(snoop_read ? snoop_index : (memory_read ? memory_read_index : send_pick)),
      .rdata_o(write_rdata)
  );

  // Device-memory writes share the RAM read port behind snoops
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      memory_due[i] = valid_q[i] && entry_q[i].memory_due && !entry_q[i].data_wait;
      entry_from_victim[i] = entry_q[i].from_victim;
      entry_poison[i] = entry_q[i].poison;
    end
  end

  assign memory_port_free = snoop_port_free && !snoop_read;

  au_evict_memory #(
      .Cfg(Cfg)
  ) u_memory (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .due_i          (memory_due),
      .from_victim_i  (entry_from_victim),
      .poison_i       (entry_poison),
      .addr_i         (addr_q),
      .mask_i         (mask_q),
      .port_free_i    (memory_port_free),
      .send_waiting_i (|send_candidate),
      .read_o         (memory_read),
      .read_index_o   (memory_read_index),
      .victim_rdata_i (victim_rdata),
      .write_rdata_i  (write_rdata),
      .mem_req_valid_o(mem_req_valid_o),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_req_o      (mem_req_o),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_ready_o(mem_rsp_ready_o),
      .mem_rsp_i      (mem_rsp_i),
      .taken_o        (memory_taken),
      .taken_index_o  (memory_taken_index),
      .done_o         (memory_done),
      .done_index_o   (memory_done_index),
      .done_error_o   (memory_error)
  );

  // Compare with the blocked granule, registered for the flip engine
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      granule_match[i] = valid_q[i] && ((addr_q[i] & block_mask_i) == block_base_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_granule_q <= 1'b0;
    end else begin
      in_granule_q <= block_valid_i && (|granule_match);
    end
  end

  assign in_granule_o  = in_granule_q;

  assign data_valid_o  = data_valid_q;
  assign data_o.uqid   = data_uqid_q;
  assign data_o.bogus  = data_bogus_q;
  assign data_o.poison = data_poison_q;
  assign data_o.data   = data_from_victim_q ? victim_rdata : write_rdata;

  // Release one finished entry per cycle
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      done[i] = valid_q[i] && entry_q[i].finished && !entry_q[i].data_wait;
    end
  end

  au_prio_enc #(
      .Width(Entries)
  ) u_done_enc (
      .request_i(done),
      .valid_o  (done_valid),
      .index_o  (done_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      write_done_valid_q <= 1'b0;
    end else begin
      release_valid_q <= done_valid;
      write_done_valid_q <= done_valid && ((entry_q[done_index].kind == EvictItoMWr) ||
          (entry_q[done_index].kind == EvictDevice && !entry_q[done_index].from_victim));
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid) begin
      release_addr_q <= addr_q[done_index];
      write_done_q.port <= entry_q[done_index].port;
      write_done_q.slot <= entry_q[done_index].slot;
      write_done_q.error <= entry_q[done_index].failed;
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_addr_o = release_addr_q;
  assign write_done_valid_o = write_done_valid_q;
  assign write_done_o = write_done_q;

  // Entry updates
  always_comb begin
    valid_d = valid_q;
    entry_d = entry_q;

    // Allocate
    if (alloc_fire) begin
      valid_d[free_index] = 1'b1;
      entry_d[free_index].kind = alloc_kind;
      entry_d[free_index].req_wait = (alloc_kind != EvictWriteOut) && (alloc_kind != EvictDevice);
      entry_d[free_index].req_sent = 1'b0;
      entry_d[free_index].data_wait = alloc_i.data_from_array || (alloc_kind == EvictWriteOut);
      entry_d[free_index].from_victim = alloc_i.data_from_array;
      entry_d[free_index].pulled = 1'b0;
      entry_d[free_index].finished = 1'b0;
      entry_d[free_index].failed = 1'b0;
      entry_d[free_index].poison = alloc_i.poison;
      entry_d[free_index].go = 1'b0;
      entry_d[free_index].snooped = 1'b0;
      entry_d[free_index].memory_due = (alloc_kind == EvictDevice);
      entry_d[free_index].memory_busy = 1'b0;
      entry_d[free_index].uqid = '0;
      entry_d[free_index].port = alloc_i.port;
      entry_d[free_index].slot = alloc_i.slot;
    end

    // Hand a request to the host agent
    if (req_load) begin
      entry_d[req_pick].req_wait = 1'b0;
    end
    if (req_accept) begin
      if (entry_q[req_id_q].kind == EvictCleanNoData) begin
        entry_d[req_id_q].finished = 1'b1;
      end else begin
        entry_d[req_id_q].req_sent = 1'b1;
      end
    end

    // Take GOs
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      if (go_valid_i[lane] && !go_bad[lane]) begin
        entry_d[go_index[lane]].req_sent = 1'b0;
        entry_d[go_index[lane]].go = 1'b1;
        if (go_i[lane].kind == GoWritePull) begin
          entry_d[go_index[lane]].pulled = 1'b1;
          entry_d[go_index[lane]].uqid   = go_i[lane].uqid;
        end else begin
          entry_d[go_index[lane]].finished = 1'b1;
          entry_d[go_index[lane]].failed   = (go_i[lane].kind == GoError);
        end
      end
    end

    // Take victim data
    if (victim_valid_i) begin
      entry_d[victim_index].data_wait = 1'b0;
      entry_d[victim_index].poison = victim_i.uncorrectable;
    end

    // Finish a write-out merge, which then sends DirtyEvict. A cancel comes
    // instead of the fill when the read for ownership failed, and the entry
    // ends without a request.
    if (merge_valid_q) begin
      entry_d[merge_index_q].data_wait = 1'b0;
      entry_d[merge_index_q].poison = merge_poison_q;
      entry_d[merge_index_q].req_wait = !merge_cancel_q;
      entry_d[merge_index_q].finished = merge_cancel_q;
    end

    // A snoop that takes the line leaves the entry without it
    if (snoop_done && snoop_takes &&
        (snoop_outcome == EvictSnoopClean || snoop_outcome == EvictSnoopDirty)) begin
      entry_d[snoop_index].snooped = 1'b1;
    end

    // Send pulled data
    if (send_load) begin
      entry_d[send_pick].pulled = 1'b0;
    end
    if (data_accept) begin
      entry_d[data_id_q].finished = 1'b1;
    end

    // Write device memory, and end on the write response
    if (memory_taken) begin
      entry_d[memory_taken_index].memory_due  = 1'b0;
      entry_d[memory_taken_index].memory_busy = 1'b1;
    end
    if (memory_done) begin
      entry_d[memory_done_index].memory_busy = 1'b0;
      entry_d[memory_done_index].finished = 1'b1;
      entry_d[memory_done_index].failed = memory_error;
    end

    // Free the released entry
    if (done_valid) begin
      valid_d[done_index] = 1'b0;
    end
  end

  // Count free entries
  always_comb begin
    free_count_d = free_count_q;
    if (alloc_fire && !done_valid) begin
      free_count_d = free_count_q - 1'b1;
    end else if (!alloc_fire && done_valid) begin
      free_count_d = free_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      entry_q <= '0;
      free_count_q <= CountWidth'(Entries);
    end else begin
      valid_q <= valid_d;
      entry_q <= entry_d;
      free_count_q <= free_count_d;
    end
  end

  // Line address and write mask
  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      addr_q[free_index] <= alloc_i.addr;
      mask_q[free_index] <= alloc_i.data_from_array ? '1 : alloc_i.mask;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [Entries-1:0] lookup_match_all;
  logic [Entries-1:0] alloc_match_all;
  logic victim_waiting;
  logic merge_waiting;
  index_t merge_in_index;

  assign victim_waiting = valid_q[victim_index] && entry_q[victim_index].data_wait &&
                          entry_q[victim_index].from_victim;
  assign merge_in_index = index_t'(merge_i.id);
  assign merge_waiting = valid_q[merge_in_index] && entry_q[merge_in_index].data_wait &&
                         (entry_q[merge_in_index].kind == EvictWriteOut);

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      lookup_match_all[i] = valid_q[i] && (addr_q[i] == lookup_addr_i);
      alloc_match_all[i]  = valid_q[i] && (addr_q[i] == alloc_i.addr);
    end
  end
`endif

  `AU_ASSERT_INIT(entries_in_range,
                  (Entries >= 2) && (Entries <= MaxEvicts) && (Cfg.EvictDmReserve < Entries))
  `AU_ASSERT_KNOWN(control_known, {alloc_valid_i, victim_valid_i, merge_valid_i, req_ready_i,
                                   go_valid_i, data_ready_i})
  `AU_ASSERT_ONEHOT0(lookup_one_entry, lookup_match_all)
  `AU_ASSERT(alloc_has_free, alloc_fire |-> free_valid)
  `AU_ASSERT(
      open_host_leaves_claims,
      alloc_ready_o.host |-> (OpenWidth'(free_count_q) > OpenWidth'(Cfg.EvictDmReserve) + claim_count))
  `AU_ASSERT(open_device_leaves_claims,
             alloc_ready_o.device |-> (OpenWidth'(free_count_q) > claim_count + device_keep))

  for (genvar rank = 0; rank < WalkSteps; rank++) begin : g_rank_checks
    `AU_ASSERT(claimed_host_leaves_older,
               alloc_ready_o.claimed_host[rank] |-> (free_count_q > CountWidth'(Cfg.EvictDmReserve + rank)))
    `AU_ASSERT(claimed_device_leaves_older,
               alloc_ready_o.claimed_device[rank] |-> (free_count_q > CountWidth'(rank)))
  end

  `AU_ASSERT(
      alloc_keeps_reserve,
      (alloc_fire && (alloc_i.kind != EvictDevice)) |-> (free_count_q > CountWidth'(Cfg.EvictDmReserve)))
  `AU_ASSERT(alloc_new_line, alloc_fire |-> !(|alloc_match_all))
  `AU_ASSERT(
      device_data_source,
      (alloc_fire && alloc_i.kind == EvictDevice) |-> (alloc_i.data_from_array || alloc_writes_data))
  `AU_ASSERT(device_no_request, req_valid_o |-> (entry_q[req_id_q].kind != EvictDevice))
  `AU_ASSERT(device_no_snoop,
             (snoop_valid_q && snoop_match) |-> (entry_q[snoop_index].kind != EvictDevice))
  `AU_ASSERT(
      device_no_snoop_data,
      (snoop_done && entry_q[snoop_index].kind == EvictDevice) |-> (snoop_outcome != EvictSnoopDirty))
  `AU_ASSERT(memory_write_to_busy_entry,
             memory_done |-> (valid_q[memory_done_index] && entry_q[memory_done_index].memory_busy))
  `AU_ASSERT(memory_write_before_release,
             done_valid |-> !(entry_q[done_index].memory_due || entry_q[done_index].memory_busy))
  `AU_ASSERT(free_count_matches, free_count_q == CountWidth'($countones(~valid_q)))
  `AU_ASSERT(victim_to_waiting_entry, victim_valid_i |-> victim_waiting)
  `AU_ASSERT(merge_to_write_out, merge_valid_i |-> merge_waiting)
  `AU_ASSERT(merge_id_in_range, merge_valid_i |-> (merge_i.id < evict_id_t'(Entries)))
  `AU_ASSERT(victim_id_in_range, victim_valid_i |-> (victim_i.id < evict_id_t'(Entries)))
  `AU_ASSERT(merge_not_before_alloc, merge_valid_q |-> !(alloc_fire && alloc_writes_data))
  `AU_ASSERT_STABLE_VALID(req_stable, req_valid_o, req_ready_i, req_o)
  `AU_ASSERT_STABLE_VALID(data_stable, data_valid_o, data_ready_i, data_o)
  `AU_ASSERT_ONEHOT0(req_grant_one, req_grant)
  `AU_ASSERT(snoop_read_port_free, snoop_read |-> !send_load)
  `AU_ASSERT(snoop_kind_legal,
             snoop_valid_i |-> (snoop_i.kind inside {OpSnpData, OpSnpInv, OpSnpCur}))
  `AU_ASSERT(snoop_only_when_ready, snoop_valid_i |-> snoop_ready_o)
  `AU_ASSERT(snoop_data_held, (snoop_valid_q && !snoop_done) |-> (data_valid_q && !data_ready_i))
  `AU_ASSERT_ONEHOT0(send_grant_one, send_grant)

  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_go_check
    `AU_ASSERT(go_to_waiting_entry,
               go_valid_i[lane] |-> (valid_q[go_index[lane]] && entry_q[go_index[lane]].req_sent))
    if (lane > 0) begin : g_pair
      `AU_ASSERT(go_lanes_distinct,
                 (go_valid_i[lane] && go_valid_i[0]) |-> (go_index[lane] != go_index[0]))
    end
  end

endmodule
