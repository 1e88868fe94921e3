// Tag pipeline and request arbiter unit test

module tb_au_tag_pipe;

  import au_pkg::*;

`ifdef TB_CFG_TINY
  localparam au_cfg_t Cfg = '{
      NumWays: 4,
      NumSets: 16,
      NumPorts: 2,
      PortDataWidth: 256,
      NumMshrs: 4,
      MshrMerges: 2,
      NumEvicts: 4,
      EvictDmReserve: 0,
      NumBanks: 2,
      RobSlots: 16,
      WbufSlots: 8,
      ReplaySlots: 4,
      D2hReqLanes: 1,
      H2dRspLanes: 1,
      MemDataWidth: 256,
      H2dReqCredits: 8,
      H2dRspCredits: 16,
      H2dDataCredits: 16,
      M2sReqCredits: 16,
      M2sRwdCredits: 8,
      HomeTrackers: 32,
      TxMaxCredits: 64,
      BiasGranules: 1024,
      MemWriteSlots: 8,
      MemCacheReadSlots: 64,
      MemHostReadSlots: 32
  };
`else
  localparam au_cfg_t Cfg = AuCfgDefault;
`endif

  localparam int unsigned Ports = Cfg.NumPorts;
  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned Sets = Cfg.NumSets;
  localparam int unsigned Banks = Cfg.NumBanks;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned TagBits = LineAddrWidth - SetBits;
  localparam int unsigned EntryBits = TagBits + 3;
  localparam int unsigned CheckBits = au_secded_pkg::au_secded_check_width(EntryBits);
  localparam int unsigned TagWordBits = EntryBits + CheckBits;
  localparam int unsigned HotSets = 2;
  localparam int unsigned TagsPerSet = Ways + 3;
  localparam int unsigned ReadSlots = (Cfg.RobSlots < 16) ? Cfg.RobSlots : 16;
  localparam int unsigned WriteSlots = (Cfg.WbufSlots < 12) ? Cfg.WbufSlots : 12;
  localparam int unsigned RandomCycles = 12000;
  localparam int unsigned DrainCycles = 4000;

  // Scarce-resource phase. The four replay slots of the tiny build fill with
  // misses refused at random, which then wait for the 64-cycle backstop
  // because no release follows such a refusal. At the refusal rate of the
  // larger builds it accepts one operation in about 38 cycles on average,
  // so close to the phase's figure of one in 40 that about a third of the
  // seeds fall short at any length. It refuses MSHRs and eviction entries
  // half of the time instead, and runs twice as long, because a few waits of
  // over a thousand cycles sway a short phase.
`ifdef TB_CFG_TINY
  localparam int unsigned ScarceCycles = RandomCycles;
  localparam int unsigned ScarcePercent = 50;
`else
  localparam int unsigned ScarceCycles = RandomCycles / 2;
  localparam int unsigned ScarcePercent = 40;
`endif
  localparam time ClockPeriod = 10;

  typedef struct {
    bit         valid;
    bit         write;
    bit         full;
    policy_e    policy;
    line_addr_t addr;
    line_data_t data;
    line_mask_t mask;
    bit         error;
  } op_record_t;

  typedef struct {
    bit          valid;
    mshr_alloc_t alloc;
    mshr_op_t    ops[$];
    int          timer;
    bit          final_write;
    bit          poison;
    mesi_e       grant;
  } mshr_entry_t;

  typedef struct {
    bit           valid;
    evict_alloc_t alloc;
    int           timer;
    bit           has_data;
    line_data_t   data;
    bit           poison;
  } evict_entry_t;

  typedef struct {
    int         due;
    bit         victim;
    evict_id_t  evict;
    port_id_t   port;
    slot_t      slot;
    line_data_t data;
    bit         error;
  } array_return_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClockPeriod / 2) clk = !clk;

  // Units under test
  logic init_done;
  logic [Ports-1:0] port_op_valid;
  logic [Ports-1:0] port_op_ready;
  line_op_t [Ports-1:0] port_op;
  logic snoop_op_valid;
  logic snoop_op_ready;
  pipe_op_t snoop_op;
  logic scrub_valid;
  logic scrub_ready;
  scrub_t scrub;
  logic issue_valid;
  pipe_op_t issue_op;
  logic [3:0] stage_valid;
  line_addr_t [3:0] stage_addr;
  logic [2:0] stage_accel;
  logic fill_pending;
  line_addr_t fill_pending_addr;
  logic fill_next_valid;
  line_addr_t fill_next_addr;
  logic result_valid;
  pipe_result_t result;
  line_addr_t replay_lookup_addr;
  logic replay_lookup_hit;
  logic mshr_release_valid;
  line_addr_t mshr_release_addr;
  logic evict_release_valid;
  line_addr_t evict_release_addr;
  line_addr_t mshr_lookup_addr;
  mshr_lookup_t mshr_lookup;
  line_addr_t evict_lookup_addr;
  evict_lookup_t evict_lookup;
  logic wbuf_read_valid;
  port_id_t wbuf_read_port;
  slot_t wbuf_read_slot;
  line_data_t [Ports-1:0] wbuf_data;
  line_mask_t [Ports-1:0] wbuf_mask;
  logic mshr_alloc_valid;
  logic mshr_alloc_ready;
  mshr_alloc_t mshr_alloc;
  logic mshr_merge_valid;
  mshr_id_t mshr_merge_id;
  mshr_op_t mshr_merge;
  logic mshr_merge_accept;
  logic evict_alloc_valid;
  evict_ready_t evict_alloc_ready;
  evict_id_t evict_alloc_id;
  evict_alloc_t evict_alloc;
  logic array_req_valid;
  array_req_t array_req;
  logic [Cfg.NumBanks-1:0] array_bank_ready;
  logic write_done_valid;
  write_done_t write_done;
  logic tag_write_valid;
  logic tag_write_ready;
  tag_write_t tag_write;
  logic err_valid;
  err_event_t err;

  // Device memory: configuration, bias stand-in, home and walk sources
  csr_cfg_t cfg;
  logic bias_read;
  granule_id_t bias_granule;
  logic bias_device;
  logic bias_blocked;
  logic flip_end_valid;
  line_addr_t home_lookup_addr;
  tracker_id_t home_lookup_id;
  logic home_lookup_hit;
  logic home_lookup_wr_hit;
  logic home_release_valid;
  line_addr_t home_release_addr;
  logic host_op_valid;
  logic host_op_ready;
  pipe_op_t host_op;
  logic walk_op_valid;
  logic walk_op_ready;
  pipe_op_t walk_op;
  walk_range_t walk_range;
  walk_claims_t walk_claims;
  walk_ranks_t walk_ranks;
  logic walk_wb_valid;
  line_addr_t walk_wb_addr;
  logic array_snoop_valid;
  array_snoop_t array_snoop;
  logic home_slot_valid;
  logic home_slot_ready;
  snoop_return_t home_slot;
  logic host_line_valid;
  au_dm_pkg::host_line_t host_line;

  au_req_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .init_done_i          (init_done),
      .port_op_valid_i      (port_op_valid),
      .port_op_ready_o      (port_op_ready),
      .port_op_i            (port_op),
      .snoop_op_valid_i     (snoop_op_valid),
      .snoop_op_ready_o     (snoop_op_ready),
      .snoop_op_i           (snoop_op),
      .host_op_valid_i      (host_op_valid),
      .host_op_ready_o      (host_op_ready),
      .host_op_i            (host_op),
      .walk_op_valid_i      (walk_op_valid),
      .walk_op_ready_o      (walk_op_ready),
      .walk_op_i            (walk_op),
      .scrub_valid_i        (scrub_valid),
      .scrub_ready_o        (scrub_ready),
      .scrub_i              (scrub),
      .stage_valid_i        (stage_valid),
      .stage_addr_i         (stage_addr),
      .stage_accel_i        (stage_accel),
      .fill_pending_i       (fill_pending),
      .fill_pending_addr_i  (fill_pending_addr),
      .fill_next_valid_i    (fill_next_valid),
      .fill_next_addr_i     (fill_next_addr),
      .issue_valid_o        (issue_valid),
      .issue_o              (issue_op),
      .result_valid_i       (result_valid),
      .result_i             (result),
      .replay_lookup_addr_i (replay_lookup_addr),
      .replay_lookup_hit_o  (replay_lookup_hit),
      .mshr_release_valid_i (mshr_release_valid),
      .mshr_release_addr_i  (mshr_release_addr),
      .evict_release_valid_i(evict_release_valid),
      .evict_release_addr_i (evict_release_addr),
      .home_release_valid_i (home_release_valid),
      .home_release_addr_i  (home_release_addr),
      .flip_end_valid_i     (flip_end_valid)
  );

  au_tag_pipe #(
      .Cfg(Cfg)
  ) u_tag_pipe (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_o         (init_done),
      .cfg_i               (cfg),
      .issue_valid_i       (issue_valid),
      .issue_i             (issue_op),
      .stage_valid_o       (stage_valid),
      .stage_addr_o        (stage_addr),
      .stage_accel_o       (stage_accel),
      .fill_pending_o      (fill_pending),
      .fill_pending_addr_o (fill_pending_addr),
      .mshr_lookup_addr_o  (mshr_lookup_addr),
      .mshr_lookup_i       (mshr_lookup),
      .evict_lookup_addr_o (evict_lookup_addr),
      .evict_lookup_i      (evict_lookup),
      .replay_lookup_addr_o(replay_lookup_addr),
      .replay_lookup_hit_i (replay_lookup_hit),
      .home_lookup_addr_o  (home_lookup_addr),
      .home_lookup_id_o    (home_lookup_id),
      .home_lookup_hit_i   (home_lookup_hit),
      .home_lookup_wr_hit_i(home_lookup_wr_hit),
      .bias_read_o         (bias_read),
      .bias_granule_o      (bias_granule),
      .bias_device_i       (bias_device),
      .bias_blocked_i      (bias_blocked),
      .wbuf_read_valid_o   (wbuf_read_valid),
      .wbuf_read_port_o    (wbuf_read_port),
      .wbuf_read_slot_o    (wbuf_read_slot),
      .wbuf_data_i         (wbuf_data),
      .wbuf_mask_i         (wbuf_mask),
      .result_valid_o      (result_valid),
      .result_o            (result),
      .mshr_alloc_valid_o  (mshr_alloc_valid),
      .mshr_alloc_ready_i  (mshr_alloc_ready),
      .mshr_alloc_o        (mshr_alloc),
      .mshr_merge_valid_o  (mshr_merge_valid),
      .mshr_merge_id_o     (mshr_merge_id),
      .mshr_merge_o        (mshr_merge),
      .mshr_merge_accept_i (mshr_merge_accept),
      .evict_alloc_valid_o (evict_alloc_valid),
      .evict_alloc_ready_i (evict_alloc_ready),
      .evict_alloc_id_i    (evict_alloc_id),
      .evict_alloc_o       (evict_alloc),
      .array_req_valid_o   (array_req_valid),
      .array_req_o         (array_req),
      .array_bank_ready_i  (array_bank_ready),
      .snoop_result_valid_o(),
      .snoop_result_o      (),
      .array_snoop_valid_o (array_snoop_valid),
      .array_snoop_o       (array_snoop),
      .array_snoop_ready_i (slot_ready),
      .evict_snoop_valid_o (),
      .evict_snoop_o       (),
      .evict_snoop_ready_i (1'b1),
      .mshr_snoop_valid_o  (),
      .mshr_snoop_id_o     (),
      .mshr_snoop_addr_o   (),
      .home_slot_valid_i   (home_slot_valid),
      .home_slot_ready_o   (home_slot_ready),
      .home_slot_i         (home_slot),
      .host_line_valid_o   (host_line_valid),
      .host_line_o         (host_line),
      .walk_range_i        (walk_range),
      .walk_hold_i         (1'b0),
      .walk_hold_addr_i    ('0),
      .walk_claims_i       (walk_claims),
      .walk_ranks_i        (walk_ranks),
      .walk_wb_valid_o     (walk_wb_valid),
      .walk_wb_addr_o      (walk_wb_addr),
      .write_done_valid_o  (write_done_valid),
      .write_done_o        (write_done),
      .tag_write_valid_i   (tag_write_valid),
      .tag_write_ready_o   (tag_write_ready),
      .tag_write_i         (tag_write),
      .err_valid_o         (err_valid),
      .err_o               (err)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  // Seeded generator, independent of the simulator's own
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (range == 0) ? 0 : int'(rng_state[47:16] % range);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int part = 0; part < LineBits / 32; part++) line[part*32+:32] = rnd(32'hffff_ffff);
    return line;
  endfunction

  function automatic int set_of(line_addr_t addr);
    return int'(addr[SetBits-1:0]);
  endfunction

  function automatic line_addr_t make_addr(int tag, int set);
    return (line_addr_t'(tag) << SetBits) | line_addr_t'(set);
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old, line_data_t data, line_mask_t mask);
    line_data_t merged;
    merged = old;
    for (int index = 0; index < LineBytes; index++) begin
      if (mask[index]) merged[index*8+:8] = data[index*8+:8];
    end
    return merged;
  endfunction

  // Host memory and the reference cache contents in operation order
  line_data_t host_data[line_addr_t];
  bit host_poison[line_addr_t];
  line_data_t golden_data[line_addr_t];
  bit golden_poison[line_addr_t];
  line_addr_t pool[$];

  function automatic void touch_line(line_addr_t addr);
    if (!host_data.exists(addr)) begin
      host_data[addr] = random_line();
      host_poison[addr] = (rnd(9) == 0);
      golden_data[addr] = host_data[addr];
      golden_poison[addr] = host_poison[addr];
    end
  endfunction

  // Data array contents by set and way
  line_data_t array_data[int];

  // Device-memory window of the bench: one 2 MiB unit far above the host lines,
  // with 64 KiB granules. Its own decode, apart from the RTL's.
  localparam line_addr_t WindowBase = line_addr_t'(1) << 30;
  localparam int unsigned WindowLines = 32768;
  localparam int unsigned GranuleLines = 1024;
  bit window_on = 1'b0;
  bit granule_device[int];
  int blocked_granule = -1;

  function automatic bit in_window(line_addr_t addr);
    return window_on && (addr >= WindowBase) && (addr - WindowBase < WindowLines);
  endfunction

  function automatic int granule_of(line_addr_t addr);
    return int'((addr - WindowBase) / GranuleLines);
  endfunction

  function automatic bit device_line(line_addr_t addr);
    return in_window(addr) && granule_device.exists(granule_of(addr)) &&
        granule_device[granule_of(addr)];
  endfunction

  function automatic bit host_bias_line(line_addr_t addr);
    return in_window(addr) && !device_line(addr);
  endfunction

  function automatic bit in_blocked_granule(line_addr_t addr);
    return in_window(addr) && granule_of(addr) == blocked_granule;
  endfunction

  // Walk ranges: a command over every line, and a flip's blocked granule
  localparam walk_range_t CommandRange = '{base: '0, last: '1, by_set: 1'b0, blocked: 1'b0};

  function automatic walk_range_t granule_range(int granule);
    walk_range_t range;
    range.base = WindowBase + line_addr_t'(granule) * line_addr_t'(GranuleLines);
    range.last = range.base + line_addr_t'(GranuleLines - 1);
    range.by_set = 1'b0;
    range.blocked = 1'b1;
    return range;
  endfunction

  // Lines held by the stand-in of the device-memory home, with their timers,
  // and those of them held by host writes of another tracker
  int home_held[line_addr_t];
  bit home_write_held[line_addr_t];
  line_addr_t home_release_pending[$];
  bit home_on = 1'b0;

  // Bias and home answers of the operation in S2, checked at its S3 result
  typedef struct {
    bit           valid;
    line_addr_t   addr;
    bit           blocked;
    bit           held;
    bit           write_held;
    pipe_op_t     op;
    mshr_lookup_t mshr;
    bit           injected;
    walk_range_t  range;
    bit           claimed;
    int           rank;
  } lookup_record_t;

  function automatic lookup_record_t empty_record();
    lookup_record_t record;
    record.valid = 1'b0;
    record.addr = '0;
    record.blocked = 1'b0;
    record.held = 1'b0;
    record.write_held = 1'b0;
    record.op = '0;
    record.mshr = '0;
    record.injected = 1'b0;
    record.range = '0;
    record.claimed = 1'b0;
    record.rank = 0;
    return record;
  endfunction

  lookup_record_t s1_record;
  lookup_record_t s2_record;
  lookup_record_t s3_record;
  int granule_replays = 0;
  int home_replays = 0;
  int host_write_held_retries = 0;
  int device_fills = 0;
  int device_writes = 0;
  int device_victims = 0;
  int host_bias_misses = 0;
  int block_timer = 0;

  // Snoop slot stand-in and the lines returned to the home
  typedef struct {
    int            due;
    snoop_return_t line;
  } slot_read_t;
  slot_read_t slot_reads[$];
  logic [Banks-1:0] slot_ready;
  au_dm_pkg::host_line_t host_lines[$];
  int host_line_cycles[$];
  pipe_result_t home_results[$];
  int home_result_cycles[$];
  bit s_slot_fire;
  bit s_walk_fire;
  bit s_host_fire;
  bit s_walk_wb;
  line_addr_t s_walk_wb_addr;
  int blocks_ended = 0;
  int bias_flips = 0;

  function automatic int array_index(line_addr_t addr, way_t way);
    return set_of(addr) * Ways + int'(way);
  endfunction

  // Outstanding accelerator operations by port and slot
  op_record_t reads[Ports][ReadSlots];
  op_record_t writes[Ports][WriteSlots];
  int outstanding = 0;
  int accepted = 0;
  int completed = 0;
  int reads_done = 0;
  int writes_done = 0;

  function automatic void complete_read(port_id_t port, slot_t slot, line_data_t data, bit error,
                                        string source);
    if (int'(port) >= Ports || int'(slot) >= ReadSlots || !reads[port][slot].valid) begin
      check(1'b0, $sformatf("%s: read completion for idle port %0d slot %0d", source, port, slot));
      return;
    end
    check(error == reads[port][slot].error, $sformatf(
          "%s: read error flag for line %h: got %0b", source, reads[port][slot].addr, error));
    if (!reads[port][slot].error) begin
      check(data == reads[port][slot].data, $sformatf(
            "%s: read data for line %h (port %0d slot %0d)",
            source,
            reads[port][slot].addr,
            port,
            slot
            ));
    end
    reads[port][slot].valid = 1'b0;
    outstanding--;
    completed++;
    reads_done++;
  endfunction

  function automatic void complete_write(port_id_t port, slot_t slot, bit error, string source);
    if (int'(port) >= Ports || int'(slot) >= WriteSlots || !writes[port][slot].valid) begin
      check(1'b0, $sformatf("%s: write completion for idle port %0d slot %0d", source, port, slot));
      return;
    end
    check(!error, $sformatf(
          "%s: write to line %h answered with an error", source, writes[port][slot].addr));
    writes[port][slot].valid = 1'b0;
    outstanding--;
    completed++;
    writes_done++;
  endfunction

  // Behavioural MSHR file
  mshr_entry_t mshrs[Cfg.NumMshrs];
  // Releases carry the line address, because a freed entry can be reused before its release goes out
  line_addr_t mshr_release_pending[$];
  bit mshr_tag_pending;
  int mshr_tag_id;
  int mshr_tag_next_id = -1;
  logic mshr_tag_next_valid = 1'b0;
  line_addr_t mshr_tag_next_addr = '0;
  int mshrs_allocated = 0;
  int merges_accepted = 0;
  int upgrades = 0;

  function automatic way_mask_t reserved_in_set(int set, int skip);
    way_mask_t reserved;
    reserved = '0;
    for (int id = 0; id < Cfg.NumMshrs; id++) begin
      if (mshrs[id].valid && id != skip && mshrs[id].alloc.has_way && set_of(
              mshrs[id].alloc.addr
          ) == set) begin
        reserved[mshrs[id].alloc.way] = 1'b1;
      end
    end
    return reserved;
  endfunction

  // Ways of a set reserved by misses to lines of a range. A flip walks its
  // blocked granule, so the range of a blocked walk stands for the granule.
  function automatic way_mask_t reserved_in_range(int set, line_addr_t base, line_addr_t last);
    way_mask_t reserved;
    reserved = '0;
    for (int id = 0; id < Cfg.NumMshrs; id++) begin
      if (mshrs[id].valid && mshrs[id].alloc.has_way && set_of(mshrs[id].alloc.addr) == set &&
          mshrs[id].alloc.addr >= base && mshrs[id].alloc.addr <= last) begin
        reserved[mshrs[id].alloc.way] = 1'b1;
      end
    end
    return reserved;
  endfunction

  function automatic int mshr_find(line_addr_t addr);
    for (int id = 0; id < Cfg.NumMshrs; id++) begin
      if (mshrs[id].valid && mshrs[id].alloc.addr == addr) return id;
    end
    return -1;
  endfunction

  // Behavioural eviction buffer
  evict_entry_t evicts[Cfg.NumEvicts];
  line_addr_t evict_release_pending[$];
  int evicts_allocated = 0;
  evict_alloc_t last_evict;
  int dirty_evicts = 0;

  function automatic int evict_find(line_addr_t addr);
    for (int id = 0; id < Cfg.NumEvicts; id++) begin
      if (evicts[id].valid && evicts[id].alloc.addr == addr) return id;
    end
    return -1;
  endfunction

  function automatic int evict_free_count();
    int free;
    free = 0;
    for (int id = 0; id < Cfg.NumEvicts; id++) if (!evicts[id].valid) free++;
    return free;
  endfunction

  // Answer that an allocation without a claim must use: one that writes
  // data needs a data answer, a device-memory line a device answer
  function automatic bit open_for(evict_ready_t ready, evict_kind_e kind, bit data_from_array);
    bit writes_data;
    writes_data = !data_from_array && (kind != EvictCleanNoData);
    if (kind == EvictDevice) return writes_data ? ready.device_data : ready.device;
    return writes_data ? ready.host_data : ready.host;
  endfunction

  // Answer that a walk step must use, by the claim and rank its slot held
  // in S2 and the blocked bit of its range. A command's claimed step uses
  // claimed_host even for a device-memory line, because an older claim may
  // be for a host-memory line. Only a flip's walk uses claimed_device.
  function automatic bit open_for_walk(evict_ready_t ready, bit claimed, int rank, bit device,
                                       bit blocked);
    if (claimed) return (device && blocked) ? ready.claimed_device[rank] : ready.claimed_host[rank];
    return device ? ready.device : ready.host;
  endfunction

  // Claimed answer of the oldest claim for a step of this line and walk
  function automatic bit oldest_claim_open(evict_ready_t ready, bit device, bit blocked);
    return (device && blocked) ? ready.claimed_device[0] : ready.claimed_host[0];
  endfunction

  // Entries held as if they waited long for the host, so that a directed
  // test sets the number of free entries. Their lines lie outside the pool.
  localparam line_addr_t HeldBase = line_addr_t'(1) << 41;
  int held_evicts[$];

  task automatic hold_evicts(int keep_free);
    int free;
    free = evict_free_count();
    for (int id = 0; id < Cfg.NumEvicts; id++) begin
      if (!evicts[id].valid && free > keep_free) begin
        evicts[id].valid = 1'b1;
        evicts[id].alloc = '0;
        evicts[id].alloc.kind = EvictCleanNoData;
        evicts[id].alloc.addr = HeldBase + line_addr_t'(id);
        evicts[id].timer = 1 << 30;
        evicts[id].has_data = 1'b0;
        evicts[id].poison = 1'b0;
        held_evicts.push_back(id);
        free--;
      end
    end
  endtask

  task automatic release_held_evicts();
    foreach (held_evicts[index]) evicts[held_evicts[index]].timer = 0;
    held_evicts = {};
  endtask

  // Peek at the tag array through its RAM model
  function automatic logic [TagWordBits-1:0] tag_word(int set, int way);
    return u_tag_pipe.u_state.u_tag_ram.memory_q[set][way*TagWordBits+:TagWordBits];
  endfunction

  function automatic mesi_e peek_state(int set, int way);
    logic [TagWordBits-1:0] word;
    word = tag_word(set, way);
    return mesi_e'(word[2:1]);
  endfunction

  function automatic bit peek_poison(int set, int way);
    logic [TagWordBits-1:0] word;
    word = tag_word(set, way);
    return word[0];
  endfunction

  function automatic line_addr_t peek_addr(int set, int way);
    logic [TagWordBits-1:0] word;
    word = tag_word(set, way);
    return (line_addr_t'(word[EntryBits-1:3]) << SetBits) | line_addr_t'(set);
  endfunction

  // Tag error injection
  bit inject_pending[int];
  int inject_set_cycle[int];
  int injected_single = 0;
  int injected_double = 0;
  int events_corrected = 0;
  int events_fatal = 0;

  // Array return queue
  array_return_t returns[$];

  // Sampled handshakes of the current cycle
  bit s_port_fire[Ports];
  line_op_t s_port_op[Ports];
  bit s_alloc_fire;
  mshr_alloc_t s_alloc;
  bit s_merge_fire;
  mshr_id_t s_merge_id;
  mshr_op_t s_merge;
  bit s_evict_fire;
  evict_ready_t s_evict_ready;
  evict_alloc_t s_evict;
  evict_id_t s_evict_id;
  bit s_array_fire;
  array_req_t s_array;
  bit s_write_done;
  write_done_t s_done;
  bit s_tag_fire;
  bit s_wbuf_read;
  port_id_t s_wbuf_port;
  slot_t s_wbuf_slot;
  bit s_scrub_fire;
  bit s_snoop_fire;
  bit s_result_valid;
  pipe_result_t s_result;
  bit s_err_valid;
  err_event_t s_err;
  bit s_issue_valid;
  pipe_op_t s_issue;

  // Traffic controls
  bit traffic_on = 1'b0;
  int issue_percent = 60;
  int bank_percent = 85;
  int mshr_percent = 90;
  int evict_percent = 90;
  int merge_percent = 90;
  int mshr_latency = 30;
  bit inject_on = 1'b0;
  int issued_total = 0;
  int issued_before_init = 0;
  int replays_seen = 0;
  int replay_reason_count[8];

  // Walk steps of the maintenance stand-in, the claims of their slots with
  // the claimed slots oldest first, the flip that walks its blocked granule,
  // the merge flag of the eviction buffer and the answer bits that a
  // directed case refuses
  bit walk_traffic = 1'b0;
  bit flip_walk = 1'b0;
  int flip_walks = 0;
  int flip_steps = 0;
  int walk_percent = 4;
  int claim_redraw_percent = 3;
  int claim_percent = 30;
  int part_percent = 90;
  walk_claims_t claims_directed = '0;
  int claim_order[$];
  bit walk_slot_busy[WalkSteps];
  bit evict_merge_next = 1'b0;
  bit evict_merge_pending = 1'b0;
  evict_ready_t evict_refused = '0;
  evict_ready_t last_walk_ready;
  int walk_steps_issued = 0;
  int walk_steps_done = 0;
  int walk_evict_waits = 0;
  int walk_claimed_takes = 0;
  int walk_younger_takes = 0;
  int walk_claimed_only_waits = 0;
  int walk_younger_waits = 0;
  int walk_command_reserve_waits = 0;
  int walk_flip_reserve_takes = 0;
  int accel_claimed_only_waits = 0;

  // Optional trace of one set
  int trace_set = -1;

  task automatic trace(string what);
    if (trace_set >= 0) $display("[%0d] %s", cycle, what);
  endtask

  // Reference of a walk step's decision in S3, from the set as the bench
  // holds it, the lookups it answered in S1, and the answers it drives now.
  // No operation writes the set while the step is in S1 to S3.
  task automatic check_walk_decision(lookup_record_t record);
    int set;
    way_mask_t reserved;
    bit flush;
    bit wait_mshr;
    bit found;
    bit others;
    int way;
    mesi_e state;
    bit device;
    bit leaves;
    bit reads;
    bit answer;
    bit oldest_open;
    bit bank_ok;
    bit act;
    outcome_e outcome;
    wait_reason_e reason;
    evict_kind_e kind;
    set = set_of(record.op.addr);
    reserved = record.mshr.reserved_ways;
    flush = (record.op.kind == OpWalkFlush);
    found = 1'b0;
    others = 1'b0;
    way = 0;

    // Find the way: the line's own for a line step, the first one of the
    // range that needs work for a set step
    if (record.range.by_set) begin
      wait_mshr = record.range.blocked ? (record.mshr.granule_ways[Ways-1:0] != '0) :
          (reserved[Ways-1:0] != '0);
      for (int index = 0; index < Ways; index++) begin
        if (!reserved[index] && peek_state(
                set, index
            ) != StateI && (flush || peek_state(
                set, index
            ) == StateM) && peek_addr(
                set, index
            ) >= record.range.base && peek_addr(
                set, index
            ) <= record.range.last) begin
          if (found) others = 1'b1;
          else begin
            found = 1'b1;
            way   = index;
          end
        end
      end
    end else begin
      wait_mshr = record.mshr.hit;
      for (int index = 0; index < Ways; index++) begin
        if (!reserved[index] && peek_state(
                set, index
            ) != StateI && peek_addr(
                set, index
            ) == record.op.addr) begin
          found = flush || peek_state(set, index) == StateM;
          way   = index;
        end
      end
    end

    // Dirty lines and host lines leave, dirty and E host lines with their data
    state = peek_state(set, way);
    device = in_window(peek_addr(set, way));
    leaves = !device || (state == StateM);
    reads = (state == StateM) || ((state == StateE) && !device);
    answer =
        open_for_walk(evict_alloc_ready, record.claimed, record.rank, device, record.range.blocked);
    bank_ok = array_bank_ready[int'(record.op.addr)%Banks];
    act = 1'b0;
    outcome = OutcomeRetry;
    reason = WaitNone;
    if (wait_mshr) begin
      reason = WaitMshr;
    end else if (found && leaves && !answer) begin
      reason = WaitEvict;
    end else if (found && reads && !bank_ok) begin
      reason = WaitBank;
    end else begin
      act = found;
      if (!(record.range.by_set && others)) outcome = OutcomeDone;
    end
    kind = device ? EvictDevice : (state == StateM) ? EvictDirty :
        (state == StateE) ? EvictClean : EvictCleanNoData;

    check(result.outcome == outcome && result.reason == reason, $sformatf(
          "walk step %0d of line %h slot %0d claimed %0b rank %0d blocked %0b answer %b: outcome %0d why %0d, expected %0d why %0d",
          record.op.kind,
          record.op.addr,
          record.op.slot,
          record.claimed,
          record.rank,
          record.range.blocked,
          evict_alloc_ready,
          result.outcome,
          result.reason,
          outcome,
          reason
          ));
    check(evict_alloc_valid == (act && leaves) && walk_wb_valid == (act && leaves), $sformatf(
          "walk step of line %h hands over its line exactly when it acts", record.op.addr));
    check(array_req_valid == (act && reads), $sformatf(
          "walk step of line %h reads its data exactly when it acts", record.op.addr));
    if (evict_alloc_valid && act && leaves) begin
      check(evict_alloc.addr == peek_addr(set, way
            ) && evict_alloc.kind == kind && evict_alloc.data_from_array == reads, $sformatf(
            "walk step hands over line %h as kind %0d", evict_alloc.addr, evict_alloc.kind));
    end
    if (reason == WaitEvict) walk_evict_waits++;
    if (record.claimed && device && !record.range.blocked && reason == WaitEvict &&
        evict_alloc_ready.claimed_device[record.rank]) begin
      walk_command_reserve_waits++;
    end
    if (record.claimed && device && record.range.blocked && act && leaves &&
        !evict_alloc_ready.claimed_host[record.rank]) begin
      walk_flip_reserve_takes++;
    end
    oldest_open = oldest_claim_open(evict_alloc_ready, device, record.range.blocked);
    if (reason == WaitEvict && oldest_open) begin
      walk_claimed_only_waits++;
      if (record.claimed && record.rank > 0) walk_younger_waits++;
    end
    if (outcome == OutcomeDone) walk_steps_done++;
  endtask

  task automatic sample ();
    bit issue_prev_valid;
    pipe_op_t issue_prev;
    issue_prev_valid = s_issue_valid;
    issue_prev = s_issue;
    for (int p = 0; p < Ports; p++) begin
      s_port_fire[p] = port_op_valid[p] && port_op_ready[p];
      s_port_op[p]   = port_op[p];
    end
    s_alloc_fire = mshr_alloc_valid && mshr_alloc_ready;
    s_alloc = mshr_alloc;
    s_merge_fire = mshr_merge_valid && mshr_merge_accept;
    s_merge_id = mshr_merge_id;
    s_merge = mshr_merge;
    s_evict_fire = evict_alloc_valid;
    s_evict_ready = evict_alloc_ready;
    s_evict = evict_alloc;
    s_evict_id = evict_alloc_id;
    s_array_fire = array_req_valid;
    s_array = array_req;
    s_write_done = write_done_valid;
    s_done = write_done;
    s_tag_fire = tag_write_valid && tag_write_ready;
    s_wbuf_read = wbuf_read_valid;
    s_wbuf_port = wbuf_read_port;
    s_wbuf_slot = wbuf_read_slot;
    s_scrub_fire = scrub_valid && scrub_ready;
    s_snoop_fire = snoop_op_valid && snoop_op_ready;
    s_result_valid = result_valid;
    s_result = result;
    s_err_valid = err_valid;
    s_err = err;
    s_issue_valid = issue_valid;
    s_issue = issue_op;
    if (trace_set >= 0) begin
      if (result_valid && set_of(result.op.addr) == trace_set)
        trace($sformatf(
              "S3 %h src %0d kind %0d pol %0d full %0b out %0d why %0d hitway %0d",
              result.op.addr,
              result.op.source,
              result.op.kind,
              result.op.policy,
              result.op.full,
              result.outcome,
              result.reason,
              result.op.way
              ));
      if (mshr_alloc_valid && mshr_alloc_ready && set_of(mshr_alloc.addr) == trace_set)
        trace($sformatf(
              "  mshr alloc %h kind %0d way %0d up %0b",
              mshr_alloc.addr,
              mshr_alloc.kind,
              mshr_alloc.way,
              mshr_alloc.upgrade
              ));
      if (evict_alloc_valid && set_of(evict_alloc.addr) == trace_set)
        trace($sformatf("  evict alloc %h kind %0d", evict_alloc.addr, evict_alloc.kind));
      if (array_req_valid && set_of(array_req.addr) == trace_set)
        trace($sformatf("  array %0d %h way %0d", array_req.kind, array_req.addr, array_req.way));
      if (tag_write_valid && tag_write_ready && set_of(tag_write.addr) == trace_set)
        trace($sformatf(
              "  fill tag %h way %0d state %0d", tag_write.addr, tag_write.way, tag_write.state));
      if (err_valid && set_of(err.addr) == trace_set)
        trace($sformatf("  tag error cls %0d info %h", err.cls, err.info));
    end
    if (array_req_valid) begin
      check(array_bank_ready[int'(array_req.addr)%Banks] == 1'b1,
            "array request sent to a bank that was not ready");
    end

    // Bias read of the operation in S1, answered by drive()
    s3_record = s2_record;
    s2_record = s1_record;
    s1_record.valid = 1'b0;
    if (s2_record.valid) begin
      s2_record.range = walk_range;
      s2_record.claimed = (int'(s2_record.op.slot) < WalkSteps) && walk_claims[s2_record.op.slot];
      s2_record.rank = s2_record.claimed ? int'(walk_ranks[s2_record.op.slot]) : 0;
    end
    check(bias_read == (stage_valid[0] && in_window(stage_addr[0])),
          "bias read for every operation in S1 inside the window");
    if (stage_valid[0]) begin
      s1_record.valid = 1'b1;
      s1_record.addr = stage_addr[0];
      s1_record.held = home_held.exists(stage_addr[0]);
      s1_record.write_held = home_write_held.exists(stage_addr[0]);
      s1_record.blocked = 1'b0;
      s1_record.op = issue_prev;
      s1_record.mshr = mshr_lookup;
      s1_record.injected = inject_pending.exists(set_of(stage_addr[0]));
      check(issue_prev_valid && issue_prev.addr == stage_addr[0],
            "S1 holds the operation issued last");
      check(home_lookup_addr == stage_addr[0], "home lookup with the line in S1");
      if (in_window(stage_addr[0])) begin
        check(int'(bias_granule) == granule_of(stage_addr[0]), $sformatf(
              "bias read of granule %0d for line %h", bias_granule, stage_addr[0]));
        s1_record.blocked = (granule_of(stage_addr[0]) == blocked_granule);
      end
    end

    // Blocked granules and held lines replay, before any request is sent
    if (result_valid && (result.op.source inside {SrcPort, SrcReplay}) && s3_record.valid) begin
      check(s3_record.addr == result.op.addr, "bias answer belongs to the operation in S3");
      if (s3_record.blocked) begin
        check(
            result.outcome == OutcomeReplay &&
              (result.reason == WaitGranule || result.reason == WaitRetry),
            $sformatf(
            "operation on line %h of a blocked granule replays (outcome %0d why %0d)",
            result.op.addr,
            result.outcome,
            result.reason
            ));
        check(
            !mshr_alloc_valid && !evict_alloc_valid && !array_req_valid && !write_done_valid &&
                !mshr_merge_valid,
            "no request for an operation of a blocked granule");
      end else if (s3_record.held) begin
        check(
            result.outcome == OutcomeReplay &&
                (result.reason == WaitLine || result.reason == WaitRetry),
            $sformatf("operation on line %h held by the home replays", result.op.addr));
        check(
            !mshr_alloc_valid && !evict_alloc_valid && !array_req_valid && !write_done_valid &&
                !mshr_merge_valid,
            "no request for an operation on a held line");
      end
    end

    // Check each eviction allocation against the answer it must use: the
    // claimed or plain one of a walk step, by its claim in S2, and the answer
    // for the kind and data source of any other allocation
    if (result_valid && s3_record.valid) begin
      check(s3_record.op.addr == result.op.addr && s3_record.op.source == result.op.source,
            "result belongs to the operation in S3");
    end
    if (evict_alloc_valid) begin
      bit allowed;
      check(result_valid, "eviction allocation without an operation in S3");
      if (result.op.source == SrcWalk) begin
        allowed = open_for_walk(
            evict_alloc_ready,
            s3_record.claimed,
            s3_record.rank,
            evict_alloc.kind == EvictDevice,
            s3_record.range.blocked
        );
        check(evict_alloc.data_from_array || evict_alloc.kind == EvictCleanNoData,
              "walk step allocates without write data");
        if (s3_record.claimed) walk_claimed_takes++;
        if (s3_record.claimed && s3_record.rank > 0) walk_younger_takes++;
      end else begin
        allowed = open_for(evict_alloc_ready, evict_alloc.kind, evict_alloc.data_from_array);
      end
      check(allowed, $sformatf(
            "allocation of line %h (source %0d kind %0d data from array %0b) refused by answer %b",
            evict_alloc.addr,
            result.op.source,
            evict_alloc.kind,
            evict_alloc.data_from_array,
            evict_alloc_ready
            ));
    end
    if (result_valid && result.op.source != SrcWalk && result.reason == WaitEvict) begin
      check(!open_for(evict_alloc_ready, evict_alloc.kind, evict_alloc.data_from_array), $sformatf(
            "line %h waits for an entry that answer %b offers to kind %0d",
            result.op.addr,
            evict_alloc_ready,
            evict_alloc.kind
            ));
      if ((evict_alloc.kind == EvictDevice) ? evict_alloc_ready.claimed_device[0] :
          evict_alloc_ready.claimed_host[0]) begin
        accel_claimed_only_waits++;
      end
    end
    if (result_valid && result.op.source == SrcWalk) begin
      check(int'(result.op.slot) < WalkSteps, $sformatf("walk step in slot %0d", result.op.slot));
      last_walk_ready = evict_alloc_ready;
      if (s3_record.valid && !s3_record.injected) check_walk_decision(s3_record);
    end

    // Host accesses, their snoop slot reads and their lines. A line held by
    // another host write makes the access retry without reading or changing it.
    if (result_valid && result.op.source == SrcHost) begin
      home_results.push_back(result);
      home_result_cycles.push_back(cycle);
      check(s3_record.valid && s3_record.addr == result.op.addr,
            "home answers belong to the host access in S3");
      if (s3_record.write_held) begin
        check(result.outcome == OutcomeRetry && result.reason == WaitLine, $sformatf(
              "host access to line %h held by a host write retries (outcome %0d why %0d)",
              result.op.addr, result.outcome, result.reason));
        check(!array_snoop_valid, "no snoop slot read for a host access behind a host write");
        host_write_held_retries++;
      end else begin
        check(!(result.outcome == OutcomeRetry && result.reason == WaitLine), $sformatf(
              "host access to line %h waits for a line no host write holds", result.op.addr));
      end
    end
    if (array_snoop_valid) begin
      slot_read_t read;
      int index;
      index = array_index(array_snoop.addr, array_snoop.way);
      check(array_snoop.tracker[SlotHomeBit], "home read through the snoop slot is tagged");
      check(slot_ready[int'(array_snoop.addr)%Banks], "home read to a busy snoop slot");
      check(array_data.exists(index), "home read of a way that was never written");
      read.due = cycle + 3;
      read.line = '0;
      read.line.tracker = array_snoop.tracker;
      read.line.poisoned = array_snoop.poisoned;
      read.line.data = array_data.exists(index) ? array_data[index] : '0;
      slot_reads.push_back(read);
    end
    s_slot_fire = home_slot_valid && home_slot_ready;
    if (host_line_valid) begin
      host_lines.push_back(host_line);
      host_line_cycles.push_back(cycle);
    end
    s_walk_fire = walk_op_valid && walk_op_ready;
    s_host_fire = host_op_valid && host_op_ready;
    s_walk_wb = walk_wb_valid;
    s_walk_wb_addr = walk_wb_addr;
    if (mshr_merge_valid && !mshr_merge_accept) begin
      check(!mshr_alloc_valid && !evict_alloc_valid && !array_req_valid,
            "a refused merge comes with another request");
    end
  endtask

  // Apply the handshakes of the cycle that just ended
  task automatic apply();
    cycle++;

    if (s_issue_valid) begin
      issued_total++;
      if (!init_done) issued_before_init++;
    end

    // Accepted port operations take effect on the reference in arbiter order
    for (int p = 0; p < Ports; p++) begin
      if (s_port_fire[p]) begin
        line_op_t op;
        op = s_port_op[p];
        touch_line(op.addr);
        accepted++;
        outstanding++;
        if (op.write) begin
          writes[p][op.slot].valid = 1'b1;
          golden_data[op.addr] =
              merge_bytes(golden_data[op.addr], writes[p][op.slot].data, writes[p][op.slot].mask);
          if (op.full) golden_poison[op.addr] = 1'b0;
        end else begin
          reads[p][op.slot].valid = 1'b1;
          reads[p][op.slot].data  = golden_data[op.addr];
          reads[p][op.slot].error = golden_poison[op.addr];
        end
        port_op_valid[p] = 1'b0;
      end
    end

    // Pipeline results
    if (s_result_valid && s_result.outcome == OutcomeReplay) begin
      replays_seen++;
      replay_reason_count[int'(s_result.reason)]++;
    end

    // Write buffer read answers one cycle later
    if (s_wbuf_read) begin
      check(
          int'(s_wbuf_port) < Ports && int'(s_wbuf_slot) < WriteSlots &&
            writes[s_wbuf_port][s_wbuf_slot].valid,
          "write buffer read of an idle slot");
      if (int'(s_wbuf_port) < Ports && int'(s_wbuf_slot) < WriteSlots) begin
        wbuf_data[s_wbuf_port] = writes[s_wbuf_port][s_wbuf_slot].data;
        wbuf_mask[s_wbuf_port] = writes[s_wbuf_port][s_wbuf_slot].mask;
      end
    end else begin
      for (int p = 0; p < Ports; p++) begin
        wbuf_data[p] = random_line();
        wbuf_mask[p] = {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
      end
    end

    // Write hits complete at S3
    if (s_write_done) complete_write(s_done.port, s_done.slot, s_done.error, "write hit");

    // Data array requests take effect in arrival order
    if (s_array_fire) begin
      array_return_t ret;
      int index;
      index = array_index(s_array.addr, s_array.way);
      case (s_array.kind)
        ArrayRead: begin
          check(array_data.exists(index), "array read of a way that was never written");
          ret.due = cycle + 3;
          ret.victim = 1'b0;
          ret.port = s_array.port;
          ret.slot = s_array.slot;
          ret.data = array_data.exists(index) ? array_data[index] : '0;
          ret.error = s_array.poisoned;
          ret.evict = '0;
          returns.push_back(ret);
        end
        ArrayWrite: begin
          check(array_data.exists(index), "array write to a way that was never written");
          array_data[index] = merge_bytes(array_data[index], s_array.data, s_array.mask);
        end
        ArrayVictim: begin
          check(array_data.exists(index), "victim read of a way that was never written");
          ret.due = cycle + 2;
          ret.victim = 1'b1;
          ret.evict = s_array.evict;
          ret.data = array_data.exists(index) ? array_data[index] : '0;
          ret.error = s_array.poisoned;
          ret.port = '0;
          ret.slot = '0;
          returns.push_back(ret);
        end
        default: check(1'b0, "unknown array request kind");
      endcase
    end

    // Deliver array results
    while (returns.size() > 0 && returns[0].due <= cycle) begin
      array_return_t ret;
      ret = returns.pop_front();
      if (ret.victim) begin
        int id;
        id = int'(ret.evict);
        check(
            evicts[id].valid && !evicts[id].has_data &&
              (evicts[id].alloc.kind inside {EvictDirty, EvictClean} ||
              (evicts[id].alloc.kind == EvictDevice && evicts[id].alloc.data_from_array)),
            "victim data for an entry that expects none");
        evicts[id].has_data = 1'b1;
        evicts[id].data = ret.data;
        evicts[id].poison = ret.error;
      end else begin
        complete_read(ret.port, ret.slot, ret.data, ret.error, "read hit");
      end
    end

    // MSHR allocation
    if (s_alloc_fire) begin
      int id;
      int set;
      id = -1;
      for (int index = 0; index < Cfg.NumMshrs; index++) begin
        if (id < 0 && !mshrs[index].valid) id = index;
      end
      set = set_of(s_alloc.addr);
      check(id >= 0, "MSHR allocated while the file is full");
      if (host_bias_line(s_alloc.addr)) begin
        check(!s_alloc.has_way && !s_alloc.device, $sformatf(
              "host-bias line %h allocated (way %0b device %0b)",
              s_alloc.addr,
              s_alloc.has_way,
              s_alloc.device
              ));
        host_bias_misses++;
      end else begin
        check(s_alloc.device == device_line(s_alloc.addr), $sformatf(
              "device flag %0b of the miss of line %h", s_alloc.device, s_alloc.addr));
      end
      if (s_alloc.device) begin
        check(!s_alloc.upgrade && !s_alloc.to_evict, "device miss is no upgrade or write-out");
        device_fills++;
      end
      check(mshr_find(s_alloc.addr) < 0, $sformatf("second MSHR for line %h", s_alloc.addr));
      if (s_alloc.has_way) begin
        check(!reserved_in_set(set, -1) [s_alloc.way], $sformatf(
              "reserved way %0d of set %0d chosen again", s_alloc.way, set));
        if (s_alloc.upgrade) begin
          check(peek_state(set, int'(s_alloc.way)) == StateS && peek_addr(set, int'(s_alloc.way)
                ) == s_alloc.addr, "upgrade of a way that does not hold the line in S");
          upgrades++;
        end
        for (int way = 0; way < Ways; way++) begin
          if (!s_alloc.upgrade && peek_state(
                  set, way
              ) != StateI && !reserved_in_set(
                  set, -1
              ) [way]) begin
            check(peek_addr(set, way) != s_alloc.addr, "miss allocated for a line the tags hold");
          end
        end
      end
      if (id >= 0) begin
        mshrs[id].valid = 1'b1;
        mshrs[id].alloc = s_alloc;
        mshrs[id].ops   = {};
        mshrs[id].ops.push_back(s_alloc.op);
        mshrs[id].timer = 4 + rnd(mshr_latency);
        mshrs[id].final_write = 1'b0;
        mshrs[id].poison = s_alloc.upgrade ? peek_poison(set, int'(s_alloc.way)) : 1'b0;
        mshrs_allocated++;
      end
    end

    // Merges
    if (s_merge_fire) begin
      check(mshrs[s_merge_id].valid, "merge into a free MSHR");
      mshrs[s_merge_id].ops.push_back(s_merge);
      merges_accepted++;
    end

    // Eviction allocation
    if (s_evict_fire) begin
      int id;
      id = int'(s_evict_id);
      check(!evicts[id].valid, "eviction entry allocated twice");
      check(evict_find(s_evict.addr) < 0, $sformatf(
            "second eviction entry for line %h", s_evict.addr));
      if (s_evict.kind == EvictDevice) begin
        check(device_line(s_evict.addr), $sformatf(
              "device write of line %h outside the device-bias granules", s_evict.addr));
        if (s_evict.data_from_array) device_victims++;
        else device_writes++;
      end else begin
        check(!device_line(s_evict.addr), $sformatf(
              "host message kind %0d for device-bias line %h", s_evict.kind, s_evict.addr));
        check(!host_bias_line(s_evict.addr) || (s_evict.kind inside {EvictItoMWr, EvictWriteOut}),
              $sformatf("host-bias line %h leaves as kind %0d", s_evict.addr, s_evict.kind));
      end
      evicts[id].valid = 1'b1;
      evicts[id].alloc = s_evict;
      evicts[id].timer = 2 + rnd(12);
      evicts[id].has_data = 1'b0;
      evicts[id].poison = s_evict.poison;
      evicts_allocated++;
      last_evict = s_evict;
      if (s_evict.kind == EvictDirty) dirty_evicts++;
    end

    // Tag write accepted: free the entry, release in the next cycle
    if (s_tag_fire) begin
      mshrs[mshr_tag_id].valid = 1'b0;
      mshr_release_pending.push_back(mshrs[mshr_tag_id].alloc.addr);
      mshr_tag_pending = 1'b0;
    end

    // Run the MSHRs whose GO and data have arrived
    for (int id = 0; id < Cfg.NumMshrs; id++) begin
      if (mshrs[id].valid && !mshrs[id].final_write) begin
        if (mshrs[id].timer > 0) begin
          mshrs[id].timer--;
        end else begin
          mshr_run(id);
        end
      end
    end

    // Ask for one tag write at a time, the one announced to the arbiter
    if (!mshr_tag_pending && mshr_tag_next_id >= 0) begin
      check(mshrs[mshr_tag_next_id].valid && mshrs[mshr_tag_next_id].final_write,
            "announced tag write not ready");
      mshr_tag_pending = 1'b1;
      mshr_tag_id = mshr_tag_next_id;
    end

    // Eviction entries
    for (int id = 0; id < Cfg.NumEvicts; id++) begin
      if (evicts[id].valid && evicts[id].timer > 0) evicts[id].timer--;
    end
    for (int id = 0; id < Cfg.NumEvicts; id++) begin
      if (evicts[id].valid && evicts[id].timer == 0) evict_run(id);
    end

    // Releases, one of each per cycle
    mshr_release_valid = 1'b0;
    if (mshr_release_pending.size() > 0) begin
      mshr_release_valid = 1'b1;
      mshr_release_addr  = mshr_release_pending.pop_front();
    end
    evict_release_valid = 1'b0;
    if (evict_release_pending.size() > 0) begin
      evict_release_valid = 1'b1;
      evict_release_addr  = evict_release_pending.pop_front();
    end

    // Error events from the tag array
    if (s_err_valid) begin
      int set;
      set = int'(s_err.addr[SetBits-1:0]);
      if (s_err.cls == ErrTagCorrected) events_corrected++;
      else if (s_err.cls == ErrTagFatal) events_fatal++;
      else check(1'b0, "tag pipeline reported a class other than a tag error");
      check(inject_pending.exists(set), $sformatf(
            "tag error event for set %0d with no injection", set));
      if (inject_pending.exists(set)) inject_pending.delete(set);
    end

    // Scrub, snoop, host and walk handshakes
    if (s_scrub_fire) scrub_valid = 1'b0;
    if (s_snoop_fire) snoop_op_valid = 1'b0;
    if (s_host_fire) host_op_valid = 1'b0;
    if (s_walk_fire) begin
      check(int'(walk_op.slot) < WalkSteps && !walk_slot_busy[walk_op.slot], $sformatf(
            "walk step issued in slot %0d, which is out of range or in flight", walk_op.slot));
      if (int'(walk_op.slot) < WalkSteps) walk_slot_busy[walk_op.slot] = 1'b1;
      walk_steps_issued++;
      walk_op_valid = 1'b0;
    end
    if (s_result_valid && s_result.op.source == SrcWalk && int'(s_result.op.slot) < WalkSteps) begin
      walk_slot_busy[s_result.op.slot] = 1'b0;
    end

    // Snoop slot lines leave in order, held while the pipeline refuses them
    if (s_slot_fire) void'(slot_reads.pop_front());
    home_slot_valid = (slot_reads.size() > 0) && (slot_reads[0].due <= cycle);
    home_slot = (slot_reads.size() > 0) ? slot_reads[0].line : '0;

    drive();
  endtask

  // Perform every operation of an MSHR at once, then ask for its tag write
  task automatic mshr_run(int id);
    line_addr_t addr;
    int index;
    bit wrote;
    line_data_t data;
    bit poison;
    addr = mshrs[id].alloc.addr;
    if (mshrs[id].alloc.has_way) begin
      index = array_index(addr, mshrs[id].alloc.way);
      if (!mshrs[id].alloc.upgrade) begin
        check(evict_find(addr) < 0, "miss fetched while the line is still being evicted");
        array_data[index] = host_data[addr];
        mshrs[id].poison  = (mshrs[id].alloc.kind == MissRdOwnNoData) ? 1'b0 : host_poison[addr];
      end
      wrote = 1'b0;
      foreach (mshrs[id].ops[position]) begin
        mshr_op_t op;
        op = mshrs[id].ops[position];
        if (op.write) begin
          array_data[index] = merge_bytes(array_data[index], writes[op.port][op.slot].data,
                                          writes[op.port][op.slot].mask);
          if (op.full) mshrs[id].poison = 1'b0;
          wrote = 1'b1;
          complete_write(op.port, op.slot, 1'b0, "MSHR write");
        end else begin
          complete_read(op.port, op.slot, array_data[index], mshrs[id].poison, "MSHR read");
        end
      end
      mshrs[id].final_write = 1'b1;
      mshrs[id].grant = wrote ? StateM : (chance(50) && !mshrs[id].alloc.device) ? StateS : StateE;
    end else if (mshrs[id].alloc.to_evict) begin
      int evict;
      mshr_op_t op;
      evict = int'(mshrs[id].alloc.evict);
      op = mshrs[id].ops[0];
      check(
          evicts[evict].valid && evicts[evict].alloc.kind == EvictWriteOut &&
            evicts[evict].alloc.addr == addr,
          "write-out MSHR without its eviction entry");
      data = merge_bytes(host_data[addr], evicts[evict].alloc.data, evicts[evict].alloc.mask);
      evicts[evict].has_data = 1'b1;
      evicts[evict].data = data;
      evicts[evict].poison = host_poison[addr];
      evict_merge_next = 1'b1;
      complete_write(op.port, op.slot, 1'b0, "write-out MSHR");
      mshrs[id].valid = 1'b0;
      mshr_release_pending.push_back(mshrs[id].alloc.addr);
    end else begin
      mshr_op_t op;
      op = mshrs[id].ops[0];
      check(!op.write && mshrs[id].ops.size() == 1, "non-allocating read MSHR with merges");
      complete_read(op.port, op.slot, host_data[addr], host_poison[addr], "RdCurr forward");
      mshrs[id].valid = 1'b0;
      mshr_release_pending.push_back(mshrs[id].alloc.addr);
    end
  endtask

  task automatic evict_run(int id);
    evict_alloc_t alloc;
    alloc = evicts[id].alloc;
    case (alloc.kind)
      EvictCleanNoData: begin
        evicts[id].valid = 1'b0;
        evict_release_pending.push_back(evicts[id].alloc.addr);
      end
      EvictDirty: begin
        if (evicts[id].has_data) begin
          host_data[alloc.addr] = evicts[id].data;
          host_poison[alloc.addr] = evicts[id].poison;
          evicts[id].valid = 1'b0;
          evict_release_pending.push_back(evicts[id].alloc.addr);
        end
      end
      EvictClean: begin
        if (evicts[id].has_data) begin
          check(
              evicts[id].poison == host_poison[alloc.addr] &&
                    (evicts[id].poison || evicts[id].data == host_data[alloc.addr]),
              $sformatf("CleanEvict of line %h carries the data of memory", alloc.addr));
          evicts[id].valid = 1'b0;
          evict_release_pending.push_back(evicts[id].alloc.addr);
        end
      end
      EvictItoMWr: begin
        check(alloc.mask == '1, "ItoMWr entry with a partial mask");
        host_data[alloc.addr]   = merge_bytes(host_data[alloc.addr], alloc.data, alloc.mask);
        host_poison[alloc.addr] = 1'b0;
        complete_write(alloc.port, alloc.slot, 1'b0, "ItoMWr");
        evicts[id].valid = 1'b0;
        evict_release_pending.push_back(evicts[id].alloc.addr);
      end
      EvictDevice: begin
        if (alloc.data_from_array && evicts[id].has_data) begin
          check(alloc.mask == '1, "device victim with a partial mask");
          host_data[alloc.addr] = evicts[id].data;
          host_poison[alloc.addr] = evicts[id].poison;
          evicts[id].valid = 1'b0;
          evict_release_pending.push_back(evicts[id].alloc.addr);
        end else if (!alloc.data_from_array) begin
          host_data[alloc.addr] = merge_bytes(host_data[alloc.addr], alloc.data, alloc.mask);
          if (alloc.mask == '1) host_poison[alloc.addr] = 1'b0;
          complete_write(alloc.port, alloc.slot, 1'b0, "device write");
          evicts[id].valid = 1'b0;
          evict_release_pending.push_back(evicts[id].alloc.addr);
        end
      end
      EvictWriteOut: begin
        if (evicts[id].has_data) begin
          host_data[alloc.addr] = evicts[id].data;
          host_poison[alloc.addr] = evicts[id].poison;
          evicts[id].valid = 1'b0;
          evict_release_pending.push_back(evicts[id].alloc.addr);
        end
      end
      default: begin
        check(1'b0, "unexpected eviction kind");
        evicts[id].valid = 1'b0;
      end
    endcase
  endtask

  // Drive the inputs of the next cycle
  task automatic drive();
    int free_mshrs;
    int free_evicts;
    int open_evicts;
    int device_keep;
    bit evict_open_now;
    int id;

    // Block a granule now and then, and end the block with a flip end pulse.
    // A host-bias granule with nothing in flight may turn to device bias.
    // Under walk traffic the flip walks its granule as a blocked range. It
    // starts only while the walker is idle, as a park clears every claim, and
    // ends once its last step is done, when the command's range returns.
    flip_end_valid = 1'b0;
    if (home_on && blocked_granule < 0 && !(walk_traffic && walk_active()) && chance(1)) begin
      line_addr_t addr;
      addr = pool[rnd(pool.size())];
      if (in_window(addr)) begin
        blocked_granule = granule_of(addr);
        block_timer = 100 + rnd(300);
        if (walk_traffic) begin
          flip_walk   = 1'b1;
          walk_range  = granule_range(blocked_granule);
          walk_claims = '0;
          flip_walks++;
        end
      end
    end else if (blocked_granule >= 0) begin
      if (block_timer > 0) block_timer--;
      else if (!(flip_walk && walk_active())) begin
        bit busy;
        busy = 1'b0;
        foreach (mshrs[index]) begin
          if (mshrs[index].valid && in_blocked_granule(mshrs[index].alloc.addr)) busy = 1'b1;
        end
        foreach (evicts[index]) begin
          if (evicts[index].valid && in_blocked_granule(evicts[index].alloc.addr)) busy = 1'b1;
        end
        if (!busy && !granule_device[blocked_granule] && chance(50)) begin
          granule_device[blocked_granule] = 1'b1;
          bias_flips++;
        end
        blocked_granule = -1;
        flip_end_valid  = 1'b1;
        blocks_ended++;
        if (flip_walk) begin
          flip_walk   = 1'b0;
          walk_range  = CommandRange;
          walk_claims = '0;
        end
      end
    end

    // Port operations and walk steps
    for (int p = 0; p < Ports; p++) begin
      if (traffic_on && !port_op_valid[p] && chance(issue_percent)) new_op(p);
    end
    if (traffic_on && walk_traffic && !walk_op_valid && chance(walk_percent)) new_walk_step();

    // MSHR lookup, answered from the entries as they stand
    mshr_lookup = '0;
    id = mshr_find(mshr_lookup_addr);
    if (id >= 0) begin
      mshr_lookup.hit = 1'b1;
      mshr_lookup.id = mshr_id_t'(id);
      mshr_lookup.no_way = !mshrs[id].alloc.has_way;
      mshr_lookup.can_merge = mshrs[id].alloc.has_way && !mshrs[id].final_write &&
          (mshrs[id].ops.size() < Cfg.MshrMerges + 1);
      mshr_lookup.write_merge_ok = 1'b1;
    end
    mshr_lookup.reserved_ways = reserved_in_set(set_of(mshr_lookup_addr), -1);
    mshr_lookup.granule_ways = walk_range.blocked ?
        reserved_in_range(set_of(mshr_lookup_addr), walk_range.base, walk_range.last) : '0;

    id = evict_find(evict_lookup_addr);
    evict_lookup = '0;
    if (id >= 0) begin
      evict_lookup.hit = 1'b1;
      evict_lookup.id  = evict_id_t'(id);
    end

    // Merge answer for the operation now in S3
    mshr_merge_accept = (int'(mshr_merge_id) < Cfg.NumMshrs) && mshrs[mshr_merge_id].valid && mshrs[mshr_merge_id].alloc.has_way &&
        !mshrs[mshr_merge_id].final_write &&
        (mshrs[mshr_merge_id].ops.size() < Cfg.MshrMerges + 1) && chance(merge_percent);

    // Free resources
    free_mshrs = 0;
    for (int index = 0; index < Cfg.NumMshrs; index++) if (!mshrs[index].valid) free_mshrs++;
    mshr_alloc_ready = (free_mshrs > 0) && chance(mshr_percent);
    free_evicts = 0;
    evict_alloc_id = '0;
    for (int index = Cfg.NumEvicts - 1; index >= 0; index--) begin
      if (!evicts[index].valid) begin
        free_evicts++;
        evict_alloc_id = evict_id_t'(index);
      end
    end

    // Claims of the walk slots. A slot with a step in flight keeps its claim,
    // as the walker changes it only with that step's result. Under walk
    // traffic an idle slot draws a claim now and then, for a step waiting in
    // the walker, and otherwise it takes the claim a directed test sets.
    for (int step = 0; step < WalkSteps; step++) begin
      if (!walk_slot_busy[step]) begin
        if (!walk_traffic) walk_claims[step] = claims_directed[step];
        else if (chance(claim_redraw_percent)) walk_claims[step] = chance(claim_percent);
      end
    end

    // Rank the claims as the walker does: a new claim behind every held
    // one, and the younger claims one place up when a claim ends. A slot
    // with a step in flight keeps its claim, so its rank can only move up.
    for (int index = claim_order.size() - 1; index >= 0; index--) begin
      if (!walk_claims[claim_order[index]]) claim_order.delete(index);
    end
    for (int step = 0; step < WalkSteps; step++) begin
      bit ranked;
      ranked = 1'b0;
      foreach (claim_order[index]) if (claim_order[index] == step) ranked = 1'b1;
      if (walk_claims[step] && !ranked) claim_order.push_back(step);
    end
    walk_ranks = '0;
    foreach (claim_order[index]) walk_ranks[claim_order[index]] = WalkRankBits'(index);

    // Answer as the eviction buffer does: a claim of rank k sees every free
    // entry but the k that the older claims are owed, any other allocation
    // only those that no claim holds, a host-memory line leaves the reserve,
    // and a pending merge holds off allocations with data. While a command's
    // steps claim, a device-memory line without a claim also leaves the
    // reserve, which an older host-memory claim may wait for. The whole
    // answer is refused now and then, and under walk traffic each bit is
    // also refused on its own.
    evict_merge_pending = evict_merge_next;
    evict_merge_next = 1'b0;
    open_evicts = free_evicts - $countones(walk_claims);
    if (open_evicts < 0) open_evicts = 0;
    device_keep = (walk_claims != '0 && !walk_range.blocked) ? Cfg.EvictDmReserve : 0;
    evict_open_now = (free_evicts > 0) && chance(evict_percent);
    for (int rank = 0; rank < WalkSteps; rank++) begin
      evict_alloc_ready.claimed_host[rank] =
          (free_evicts > Cfg.EvictDmReserve + rank) && evict_open_now;
      evict_alloc_ready.claimed_device[rank] = (free_evicts > rank) && evict_open_now;
    end
    evict_alloc_ready.host = (open_evicts > Cfg.EvictDmReserve) && evict_open_now;
    evict_alloc_ready.host_data = evict_alloc_ready.host && !evict_merge_pending;
    evict_alloc_ready.device = (open_evicts > device_keep) && evict_open_now;
    evict_alloc_ready.device_data = evict_alloc_ready.device && !evict_merge_pending;
    if (walk_traffic) begin
      for (int index = 0; index < $bits(evict_ready_t); index++) begin
        if (!chance(part_percent)) evict_alloc_ready[index] = 1'b0;
      end
    end
    evict_alloc_ready &= ~evict_refused;
    for (int bank = 0; bank < Banks; bank++) array_bank_ready[bank] = chance(bank_percent);

    // Fill tag write
    tag_write_valid = mshr_tag_pending;
    tag_write = '0;
    if (mshr_tag_pending) begin
      tag_write.addr = mshrs[mshr_tag_id].alloc.addr;
      tag_write.way = mshrs[mshr_tag_id].alloc.way;
      tag_write.state = mshrs[mshr_tag_id].grant;
      tag_write.poison = mshrs[mshr_tag_id].poison;
    end

    // Pick the tag write of the next cycle now, as the MSHR file's register
    // loads it, among the MSHRs that have run or run at the next edge
    mshr_tag_next_id = -1;
    for (int id = Cfg.NumMshrs - 1; id >= 0; id--) begin
      if (mshrs[id].valid && mshrs[id].alloc.has_way &&
          (mshrs[id].final_write || mshrs[id].timer == 0) &&
          !(mshr_tag_pending && id == mshr_tag_id))
        mshr_tag_next_id = id;
    end
    mshr_tag_next_valid = (mshr_tag_next_id >= 0);
    mshr_tag_next_addr = mshr_tag_next_valid ? mshrs[mshr_tag_next_id].alloc.addr : '0;

    // Inject tag errors into idle hot sets
    if (inject_on && chance(2)) inject_error();

    // Bias answer for the operation now in S2. Outside the window the table
    // answers for a meaningless granule, which the pipeline must ignore.
    bias_device  = window_on && chance(50);
    bias_blocked = (blocked_granule >= 0) && chance(50);
    if (s1_record.valid && in_window(s1_record.addr)) begin
      bias_device  = device_line(s1_record.addr);
      bias_blocked = s1_record.blocked;
    end

    // Home stand-in: hold random window lines for a while, then release them
    home_lookup_hit = home_held.exists(home_lookup_addr);
    home_lookup_wr_hit = home_write_held.exists(home_lookup_addr);
    home_release_valid = 1'b0;
    if (home_release_pending.size() > 0) begin
      home_release_valid = 1'b1;
      home_release_addr  = home_release_pending.pop_front();
    end
    foreach (home_held[addr]) begin
      if (home_held[addr] > 0) home_held[addr]--;
      else begin
        home_release_pending.push_back(addr);
        home_held.delete(addr);
        home_write_held.delete(addr);
      end
    end
    if (home_on && chance(2)) begin
      line_addr_t addr;
      addr = pool[rnd(pool.size())];
      if (device_line(addr) && !home_held.exists(addr)) begin
        home_held[addr] = 10 + rnd(80);
        if (chance(50)) home_write_held[addr] = 1'b1;
      end
    end
    home_lookup_hit = home_held.exists(home_lookup_addr);
    home_lookup_wr_hit = home_write_held.exists(home_lookup_addr);
  endtask

  // Draw a new accelerator operation
  task automatic new_op(int p);
    line_op_t op;
    int slot;
    line_addr_t addr;
    addr = pool[rnd(pool.size())];
    op = '0;
    op.write = chance(50);
    op.addr = addr;
    op.port = port_id_t'(p);
    case (rnd(
        10
    ))
      0, 1: op.policy = PolicyStreaming;
      2: op.policy = PolicyDirect;
      default: op.policy = PolicyWriteBack;
    endcase
    slot = -1;
    if (op.write) begin
      for (int index = 0; index < WriteSlots; index++) begin
        if (slot < 0 && !writes[p][index].valid) slot = index;
      end
      if (slot < 0) return;
      writes[p][slot].addr   = addr;
      writes[p][slot].write  = 1'b1;
      writes[p][slot].policy = op.policy;
      writes[p][slot].data   = random_line();
      writes[p][slot].full   = chance(40);
      writes[p][slot].mask   = writes[p][slot].full ? '1 : {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
      if (writes[p][slot].mask == '1) writes[p][slot].full = 1'b1;
      op.full = writes[p][slot].full;
    end else begin
      for (int index = 0; index < ReadSlots; index++) begin
        if (slot < 0 && !reads[p][index].valid) slot = index;
      end
      if (slot < 0) return;
      reads[p][slot].addr   = addr;
      reads[p][slot].write  = 1'b0;
      reads[p][slot].policy = op.policy;
    end
    op.slot = slot_t'(slot);
    port_op[p] = op;
    port_op_valid[p] = 1'b1;
  endtask

  // Draw a line step in an idle walk slot: a clean or a flush of any line
  // for a command, a flush of a line of the blocked granule for a flip. A
  // flip whose block has run out issues no more steps.
  task automatic new_walk_step();
    int slot;
    int start;
    line_addr_t lines[$];
    slot  = -1;
    start = rnd(WalkSteps);
    for (int index = 0; index < WalkSteps; index++) begin
      if (slot < 0 && !walk_slot_busy[(start+index)%WalkSteps]) slot = (start + index) % WalkSteps;
    end
    if (slot < 0) return;
    walk_op = '0;
    walk_op.source = SrcWalk;
    walk_op.slot = slot_t'(slot);
    if (flip_walk) begin
      if (block_timer == 0) return;
      foreach (pool[index]) begin
        if (in_blocked_granule(pool[index])) lines.push_back(pool[index]);
      end
      walk_op.kind = OpWalkFlush;
      walk_op.addr = lines[rnd(lines.size())];
      flip_steps++;
    end else begin
      walk_op.kind = chance(50) ? OpWalkClean : OpWalkFlush;
      walk_op.addr = pool[rnd(pool.size())];
    end
    walk_op_valid = 1'b1;
  endtask

  // Flip one or two bits of a way in a hot set that no operation holds
  task automatic inject_error();
    int set;
    int way;
    int bit_a;
    int bit_b;
    bit busy;
    bit is_double;
    logic [TagWordBits-1:0] flip;
    set = set_of(pool[rnd(pool.size())]);
    if (inject_pending.exists(set)) return;
    busy = (fill_pending && set_of(fill_pending_addr) == set);
    for (int stage = 0; stage < 4; stage++) begin
      if (stage_valid[stage] && set_of(stage_addr[stage]) == set) busy = 1'b1;
    end
    if (busy) return;
    way = rnd(Ways);
    if (reserved_in_set(set, -1) [way]) return;
    // A double error loses its line, so it goes to a way that is not modified
    is_double = chance(30);
    for (int offset = 0; offset < Ways && is_double; offset++) begin
      if (peek_state(
              set, (way + offset) % Ways
          ) != StateM && !reserved_in_set(
              set, -1
          ) [(way+offset)%Ways]) begin
        way = (way + offset) % Ways;
        break;
      end
      if (offset == Ways - 1) is_double = 1'b0;
    end
    bit_a = rnd(TagWordBits);
    bit_b = (bit_a + 1 + rnd(TagWordBits - 1)) % TagWordBits;
    flip = '0;
    flip[bit_a] = 1'b1;
    if (is_double) flip[bit_b] = 1'b1;
    u_tag_pipe.u_state.u_tag_ram.memory_q[set][way*TagWordBits+:TagWordBits] =
        u_tag_pipe.u_state.u_tag_ram.memory_q[set][way*TagWordBits+:TagWordBits] ^ flip;
    inject_pending[set] = 1'b1;
    if (set == trace_set)
      trace($sformatf(
            "  inject way %0d flip %h state %0d line %h",
            way,
            flip,
            peek_state(
                set, way
            ),
            peek_addr(
                set, way
            )
            ));
    if (is_double) injected_double++;
    else injected_single++;
  endtask

  // Next pending fill tag write, as the MSHR file's register would load it
  always_comb begin
    fill_next_valid = tag_write_valid && !tag_write_ready;
    fill_next_addr = tag_write.addr;
    if (!fill_next_valid && mshr_tag_next_valid) begin
      fill_next_valid = 1'b1;
      fill_next_addr = mshr_tag_next_addr;
    end
  end

  // Sample just before every edge and apply just after it, in one process
  bit clock_loop_on = 1'b0;

  initial begin
    wait (clock_loop_on);
    forever begin
      #(ClockPeriod - 2);
      sample ();
      @(posedge clk);
      #1;
      apply();
    end
  end

  // Wait for one clock, until its effects are applied
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Check the tag array against the tables: one way per line, no stray holders
  task automatic check_tags(string when);
    foreach (pool[index]) begin
      line_addr_t addr;
      int set;
      int holders;
      addr = pool[index];
      set  = set_of(addr);
      if (inject_pending.exists(set)) continue;
      if (stage_valid[3] && set_of(stage_addr[3]) == set) continue;
      holders = 0;
      for (int way = 0; way < Ways; way++) begin
        if (peek_state(
                set, way
            ) != StateI && peek_addr(
                set, way
            ) == addr && !reserved_in_set(
                set, -1
            ) [way]) begin
          holders++;
        end
      end
      if (mshr_find(
              addr
          ) >= 0 && !mshrs[mshr_find(
              addr
          )].alloc.upgrade && !mshrs[mshr_find(
              addr
          )].alloc.to_evict) begin
        holders++;
      end
      // A walk clean keeps a device-bias line in E while its entry writes the
      // same data to memory, so the two count as one holder
      if (evict_find(addr) >= 0) begin
        evict_alloc_t entry;
        bit clean_copy;
        entry = evicts[evict_find(addr)].alloc;
        clean_copy = 1'b0;
        for (int way = 0; way < Ways; way++) begin
          if (peek_state(
                  set, way
              ) == StateE && peek_addr(
                  set, way
              ) == addr && !reserved_in_set(
                  set, -1
              ) [way]) begin
            clean_copy = 1'b1;
          end
        end
        if (!(clean_copy && entry.kind == EvictDevice && entry.data_from_array)) holders++;
      end
      if (host_bias_line(addr)) begin
        for (int way = 0; way < Ways; way++) begin
          if (peek_state(
                  set, way
              ) != StateI && peek_addr(
                  set, way
              ) == addr && !reserved_in_set(
                  set, -1
              ) [way]) begin
            check(1'b0, $sformatf("%s: host-bias line %h is cached", when, addr));
          end
        end
      end
      if (holders > 1) begin
        check(1'b0, $sformatf(
              "%s: line %h has %0d holders (mshr %0d evict %0d)",
              when,
              addr,
              holders,
              mshr_find(
                  addr
              ),
              evict_find(
                  addr
              )
              ));
      end
    end
  endtask

  // Compare the final contents of every line with the reference
  task automatic check_final_contents();
    int mismatches;
    mismatches = 0;
    foreach (pool[index]) begin
      line_addr_t addr;
      int set;
      bit found;
      line_data_t data;
      bit poison;
      addr = pool[index];
      if (!golden_data.exists(addr)) continue;
      set   = set_of(addr);
      found = 1'b0;
      for (int way = 0; way < Ways; way++) begin
        if (peek_state(set, way) != StateI && peek_addr(set, way) == addr) begin
          found  = 1'b1;
          data   = array_data[array_index(addr, way_t'(way))];
          poison = peek_poison(set, way);
        end
      end
      if (!found) begin
        data   = host_data[addr];
        poison = host_poison[addr];
      end
      if (poison != golden_poison[addr] || (!poison && data != golden_data[addr])) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display("  line %h: cached %0b poison %0b/%0b data match %0b", addr, found, poison,
                   golden_poison[addr], data == golden_data[addr]);
        end
      end
    end
    check(mismatches == 0, $sformatf(
          "final contents: %0d lines differ from the reference", mismatches));
  endtask

  // Give directed operations some cycles, and more while any is still in
  // flight, so that a slow one never shares its slot with the next. A late
  // one also gets the time for its fill tag write.
  task automatic finish_ops(int cycles, string what);
    int waited;
    run_cycles(cycles);
    waited = 0;
    while ((outstanding > 0 || port_valid_any()) && waited < 500) begin
      step();
      waited++;
    end
    check(outstanding == 0 && !port_valid_any(), $sformatf("%s completes", what));
    if (waited > 0) run_cycles(20);
  endtask

  task automatic drain(string phase);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while ((outstanding > 0 || port_valid_any()) && waited < DrainCycles) begin
      step();
      waited++;
    end
    check(outstanding == 0, $sformatf("%s: %0d operations never completed", phase, outstanding));
    if (outstanding != 0) dump_state();
    run_cycles(20);
    check(mshr_count() == 0, $sformatf("%s: MSHRs left busy", phase));
  endtask

  task automatic dump_state();
    for (int slot = 0; slot < Cfg.ReplaySlots; slot++) begin
      $display("  replay %0d: valid %0b busy %0b ready %0b reason %0d addr %h blockers %b", slot,
               u_arb.u_replay.valid_q[slot], u_arb.u_replay.busy_q[slot],
               u_arb.u_replay.ready_q[slot], u_arb.u_replay.reason_q[slot],
               u_arb.u_replay.op_q[slot].addr, u_arb.u_replay.blocker_q[slot]);
    end
    for (int id = 0; id < Cfg.NumMshrs; id++) begin
      if (mshrs[id].valid)
        $display("  mshr %0d: line %h final %0b", id, mshrs[id].alloc.addr, mshrs[id].final_write);
    end
    for (int id = 0; id < Cfg.NumEvicts; id++) begin
      if (evicts[id].valid)
        $display(
            "  evict %0d: line %h kind %0d data %0b",
            id,
            evicts[id].alloc.addr,
            evicts[id].alloc.kind,
            evicts[id].has_data
        );
    end
  endtask

  function automatic bit walk_busy_any();
    foreach (walk_slot_busy[step]) if (walk_slot_busy[step]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit walk_active();
    return walk_op_valid || walk_busy_any();
  endfunction

  function automatic bit port_valid_any();
    for (int p = 0; p < Ports; p++) if (port_op_valid[p]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int mshr_count();
    int count;
    count = 0;
    for (int id = 0; id < Cfg.NumMshrs; id++) if (mshrs[id].valid) count++;
    return count;
  endfunction

  // Continuous checks of the tag array during traffic
  always @(negedge clk) begin
    if (rst_n && init_done && traffic_on && (cycle % 7 == 0)) check_tags("traffic");
  end

  // Directed: reset sequencer holds everything back, then a hit takes three stages
  task automatic test_init();
    int waited;
    waited = 0;
    while (!init_done && waited < Sets + 64) begin
      step();
      waited++;
    end
    check(init_done, "reset sequencer finished");
    check(waited >= Sets, $sformatf("reset sequencer took %0d cycles for %0d sets", waited, Sets));
    check(issued_before_init == 0, "no issue before the reset sequencer finished");
    for (int set = 0; set < Sets; set += (Sets / 4)) begin
      for (int way = 0; way < Ways; way++) begin
        check(peek_state(set, way) == StateI && tag_word(set, way) == '0,
              "tag array written invalid with valid check bits");
      end
    end
    $display("init: sequencer done after %0d cycles", waited);
  endtask

  task automatic single_op(line_op_t op, line_data_t data, line_mask_t mask);
    int p;
    p = int'(op.port);
    if (op.write) begin
      writes[p][op.slot].addr = op.addr;
      writes[p][op.slot].data = data;
      writes[p][op.slot].mask = mask;
      writes[p][op.slot].full = op.full;
    end else begin
      reads[p][op.slot].addr = op.addr;
    end
    port_op[p] = op;
    port_op_valid[p] = 1'b1;
  endtask

  task automatic test_hit_latency();
    line_op_t op;
    int issue_cycle;
    int request_cycle;
    line_addr_t addr;
    addr = pool[0];
    touch_line(addr);
    bank_percent = 100;
    // Miss then read hit
    op = '0;
    op.addr = addr;
    op.policy = PolicyWriteBack;
    op.slot = '0;
    single_op(op, '0, '0);
    finish_ops(120, "directed read miss");
    single_op(op, '0, '0);
    issue_cycle   = -1;
    request_cycle = -1;
    for (int wait_cycle = 0; wait_cycle < 40; wait_cycle++) begin
      step();
      if (s_issue_valid && s_issue.source == SrcPort && issue_cycle < 0) issue_cycle = cycle;
      if (s_array_fire && s_array.kind == ArrayRead && request_cycle < 0) request_cycle = cycle;
    end
    check(issue_cycle >= 0 && request_cycle - issue_cycle == 3, $sformatf(
          "read hit reaches the data array three cycles after S0 (got %0d)",
          request_cycle - issue_cycle
          ));
    check(outstanding == 0, "directed read hit completes");
    bank_percent = 85;
  endtask

  // Directed: a scrub poisons a modified line and invalidates a clean one
  task automatic test_scrub();
    int start_evicts;
    line_op_t op;
    line_addr_t clean_addr;
    line_addr_t addr;
    int set;
    int way;
    addr = pool[1];
    set  = set_of(addr);
    touch_line(addr);

    // Make the line modified with a full write, then scrub it
    op = '0;
    op.addr = addr;
    op.write = 1'b1;
    op.full = 1'b1;
    op.policy = PolicyWriteBack;
    op.slot = '0;
    single_op(op, random_line(), '1);
    finish_ops(120, "scrub test: write of a line");
    way = -1;
    for (int index = 0; index < Ways; index++) begin
      if (peek_state(set, index) == StateM && peek_addr(set, index) == addr) way = index;
    end
    check(way >= 0, "scrub test: line installed modified");
    if (way < 0) return;

    // A scrub naming another way is dropped
    scrub.addr  = addr;
    scrub.way   = way_t'((way + 1) % Ways);
    scrub_valid = 1'b1;
    run_cycles(10);
    check(!peek_poison(set, way), "scrub of the wrong way is dropped");

    scrub.way   = way_t'(way);
    scrub_valid = 1'b1;
    run_cycles(10);
    check(peek_state(set, way) == StateM && peek_poison(set, way), "scrub poisons a modified line");
    golden_poison[addr] = 1'b1;

    // A read now answers with an error
    op.write = 1'b0;
    op.full = 1'b0;
    single_op(op, '0, '0);
    finish_ops(20, "read of a scrubbed line");

    // A partial write keeps the poison, a full write clears it. Each waits
    // for the one before, as both use the same write slot.
    op.write = 1'b1;
    op.full  = 1'b0;
    single_op(op, random_line(), 64'h0000_0000_0000_00ff);
    finish_ops(20, "partial write of a scrubbed line");
    check(peek_poison(set, way), "partial write keeps the poison bit");
    op.full = 1'b1;
    single_op(op, random_line(), '1);
    finish_ops(20, "full write of a scrubbed line");
    check(!peek_poison(set, way) && peek_state(set, way) == StateM,
          "full write clears the poison bit");

    // A clean line is invalidated by a scrub: pick a line with no modified copy
    clean_addr = pool[2];
    foreach (pool[index]) begin
      bit modified;
      modified = 1'b0;
      for (int index_way = 0; index_way < Ways; index_way++) begin
        if (peek_state(
                set_of(pool[index]), index_way
            ) == StateM && peek_addr(
                set_of(pool[index]), index_way
            ) == pool[index]) begin
          modified = 1'b1;
        end
      end
      if (!modified) clean_addr = pool[index];
    end
    op.write = 1'b0;
    op.full  = 1'b0;
    op.addr  = clean_addr;
    touch_line(clean_addr);
    single_op(op, '0, '0);
    finish_ops(120, "scrub test: read of a clean line");
    way = -1;
    for (int index = 0; index < Ways; index++) begin
      if (peek_state(
              set_of(clean_addr), index
          ) != StateI && peek_addr(
              set_of(clean_addr), index
          ) == clean_addr) begin
        way = index;
      end
    end
    check(way >= 0, "scrub test: clean line installed");
    if (way < 0) return;

    // Without an eviction entry the scrub is dropped and the line stays
    start_evicts = evicts_allocated;
    evict_percent = 0;
    scrub.addr = clean_addr;
    scrub.way = way_t'(way);
    scrub_valid = 1'b1;
    run_cycles(10);
    check(peek_state(set_of(clean_addr), way) != StateI && evicts_allocated == start_evicts,
          "scrub without an eviction entry leaves the clean line");

    // With one, the line leaves as CleanEvictNoData
    evict_percent = 100;
    scrub_valid   = 1'b1;
    run_cycles(10);
    check(peek_state(set_of(clean_addr), way) == StateI, "scrub invalidates a clean line");
    check(
        evicts_allocated == start_evicts + 1 && last_evict.kind == EvictCleanNoData &&
            last_evict.addr == clean_addr && !last_evict.data_from_array,
        "scrub gives up a clean host line with one CleanEvictNoData");
    run_cycles(40);
    evict_percent = 90;
  endtask

  // Directed: a scrub drops a clean device-bias line without a message
  task automatic test_scrub_device();
    line_addr_t line;
    int start_evicts;
    int way;
    line = pick_device_line(5);
    port_access(line, 1'b0, PolicyWriteBack);
    way = holding_way(line);
    check(way >= 0 && peek_state(set_of(line), way) == StateE,
          "scrub test: device line installed in E");
    if (way < 0) return;
    start_evicts = evicts_allocated;
    evict_percent = 100;
    scrub.addr = line;
    scrub.way = way_t'(way);
    scrub_valid = 1'b1;
    run_cycles(10);
    check(holding_way(line) < 0, "scrub invalidates a clean device line");
    check(evicts_allocated == start_evicts, "scrub drops a clean device line without an entry");
    port_access(line, 1'b0, PolicyWriteBack);
    check(holding_way(line) >= 0, "read after the scrub fetches the device line again");
    evict_percent = 90;
  endtask

  // Directed: snoops go first and retry on their own
  task automatic test_priority();
    line_op_t op;
    int snoop_cycle;
    int port_cycle;
    op = '0;
    op.addr = pool[3];
    op.policy = PolicyWriteBack;
    op.slot = 1;
    touch_line(pool[3]);
    single_op(op, '0, '0);
    snoop_op = '0;
    snoop_op.source = SrcSnoop;
    snoop_op.kind = OpSnpData;
    snoop_op.addr = pool[4];
    snoop_op_valid = 1'b1;
    snoop_cycle = -1;
    port_cycle = -1;
    for (int wait_cycle = 0; wait_cycle < 150; wait_cycle++) begin
      step();
      if (s_issue_valid && s_issue.source == SrcSnoop && snoop_cycle < 0) snoop_cycle = cycle;
      if (s_issue_valid && s_issue.source == SrcPort && port_cycle < 0) port_cycle = cycle;
    end
    check(snoop_cycle >= 0 && port_cycle >= 0 && snoop_cycle <= port_cycle,
          "a snoop is picked no later than a port operation offered with it");
    check(outstanding == 0, "port operation beside a snoop completes");
  endtask

  // Read a line of every set with an injected error still unseen, so the
  // pipeline finds and corrects it
  task automatic flush_injections();
    foreach (pool[index]) begin
      if (inject_pending.exists(set_of(pool[index]))) begin
        line_op_t op;
        op = '0;
        op.addr = pool[index];
        op.policy = PolicyStreaming;
        touch_line(pool[index]);
        single_op(op, '0, '0);
        run_cycles(150);
      end
    end
    check(inject_pending.size() == 0, "every injected tag error was found and reported");
  endtask


  // Device memory: turn the window on and add lines of device-bias and
  // host-bias granules to the hot sets
  task automatic window_setup();
    int span;
    int lines;
    span  = (Sets > GranuleLines) ? Sets : GranuleLines;
    lines = WindowLines / span;
    if (lines > TagsPerSet) lines = TagsPerSet;
    window_on = 1'b1;
    cfg = '0;
    cfg.dm_base = WindowBase;
    cfg.dm_size = 20'd1;
    for (int set = 1; set <= HotSets; set++) begin
      for (int k = 0; k < lines; k++) begin
        line_addr_t addr;
        addr = WindowBase + line_addr_t'(k) * line_addr_t'(span) + line_addr_t'(set);
        pool.push_back(addr);
        granule_device[granule_of(addr)] = (k % 3 != 2);
      end
    end
  endtask

  function automatic line_addr_t pick_device_line(int skip);
    foreach (pool[index]) begin
      if (device_line(pool[index])) begin
        if (skip == 0) return pool[index];
        skip--;
      end
    end
    return '0;
  endfunction

  function automatic int holding_way(line_addr_t addr);
    for (int way = 0; way < Ways; way++) begin
      if (peek_state(
              set_of(addr), way
          ) != StateI && peek_addr(
              set_of(addr), way
          ) == addr && !reserved_in_set(
              set_of(addr), -1
          ) [way])
        return way;
    end
    return -1;
  endfunction

  // Run one port operation to the end
  task automatic port_access(line_addr_t addr, bit write, policy_e policy);
    line_op_t op;
    op = '0;
    op.addr = addr;
    op.write = write;
    op.full = write;
    op.policy = policy;
    op.slot = 2;
    touch_line(addr);
    single_op(op, random_line(), write ? '1 : '0);
    finish_ops(150, $sformatf("directed access to line %h", addr));
  endtask

  // Run one host access of the home and collect its outcome and line
  task automatic host_access(op_kind_e kind, line_addr_t addr, int tracker,
                             output pipe_result_t outcome, output int lines,
                             output au_dm_pkg::host_line_t line, output int line_delay);
    int waited;
    home_results = {};
    home_result_cycles = {};
    host_lines = {};
    host_line_cycles = {};
    host_op = '0;
    host_op.source = SrcHost;
    host_op.kind = kind;
    host_op.addr = addr;
    host_op.full = 1'b1;
    host_op.tracker = tracker_id_t'(tracker);
    host_op_valid = 1'b1;
    waited = 0;
    while (home_results.size() == 0 && waited < 60) begin
      step();
      waited++;
    end
    check(home_results.size() == 1, $sformatf("host access to line %h decided once", addr));
    outcome = (home_results.size() > 0) ? home_results[0] : '0;
    run_cycles(30);
    lines = host_lines.size();
    line = (lines > 0) ? host_lines[0] : '0;
    line_delay = (lines > 0 && home_result_cycles.size() > 0) ?
        host_line_cycles[0] - home_result_cycles[0] : -1;
  endtask

  // Directed: host accesses of the device-memory home, decided in S3
  task automatic test_home_ops();
    line_addr_t dirty_line;
    line_addr_t clean_line;
    line_addr_t absent_line;
    pipe_result_t outcome;
    au_dm_pkg::host_line_t line;
    int lines;
    int delay;
    int way;
    bank_percent = 100;
    mshr_percent = 100;
    evict_percent = 100;
    merge_percent = 100;
    home_on = 1'b0;
    dirty_line = pick_device_line(0);
    clean_line = pick_device_line(1);
    absent_line = pick_device_line(2);

    // A modified line is read through the snoop slot and stays modified
    port_access(dirty_line, 1'b1, PolicyWriteBack);
    way = holding_way(dirty_line);
    check(way >= 0 && peek_state(set_of(dirty_line), way) == StateM, "device write miss ends in M");
    host_access(OpHostRead, dirty_line, 5, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone, "host read of a modified line is done");
    check(lines == 1 && line.dirty && int'(line.tracker) == 5, $sformatf(
          "host read of a modified line returns one dirty line (%0d lines)", lines));
    check(line.data == golden_data[dirty_line], "host read returns the modified data");
    way = holding_way(dirty_line);
    check(way >= 0 && peek_state(set_of(dirty_line), way) == StateM, "host read keeps the line");

    // A write takes the modified line out of the cache
    host_access(OpHostWrite, dirty_line, 6, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone && lines == 1 && line.dirty && int'(line.tracker) == 6,
          "host write of a modified line returns it dirty");
    check(line.data == golden_data[dirty_line], "host write gets the modified data");
    check(holding_way(dirty_line) < 0, "host write invalidates the cached copy");
    host_data[dirty_line]   = line.data;
    host_poison[dirty_line] = line.poison;

    // A clean line answers at once without data, and a write drops it
    port_access(clean_line, 1'b0, PolicyWriteBack);
    way = holding_way(clean_line);
    check(way >= 0 && peek_state(set_of(clean_line), way) == StateE,
          "device read miss is granted E");
    host_access(OpHostRead, clean_line, 7, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone && lines == 1 && !line.dirty && int'(line.tracker) == 7,
          "host read of a clean line returns one clean line");
    check(delay == 1, $sformatf("clean line follows its outcome by one cycle (%0d)", delay));
    check(holding_way(clean_line) >= 0, "host read keeps the clean line");
    host_access(OpHostWrite, clean_line, 8, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone && lines == 1 && !line.dirty,
          "host write of a clean line returns it clean");
    check(holding_way(clean_line) < 0, "host write invalidates the clean copy");

    // A miss answers clean
    host_access(OpHostRead, absent_line, 9, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone && lines == 1 && !line.dirty,
          "host read of an absent line returns one clean line");

    // A line with a miss in flight retries
    mshr_latency = 200;
    begin
      line_op_t op;
      op = '0;
      op.addr = clean_line;
      op.policy = PolicyWriteBack;
      op.slot = 3;
      single_op(op, '0, '0);
    end
    run_cycles(12);
    check(mshr_find(clean_line) >= 0, "directed miss is in flight");
    host_access(OpHostRead, clean_line, 10, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeRetry && lines == 0,
          "host access to a line with a miss in flight retries without a line");
    run_cycles(300);
    mshr_latency = 30;
    check(outstanding == 0, "directed miss beside a host access completes");

    // A busy snoop slot makes the read of a modified line retry
    port_access(dirty_line, 1'b1, PolicyWriteBack);
    slot_ready = '0;
    host_access(OpHostRead, dirty_line, 11, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeRetry && lines == 0,
          "host read of a modified line retries while the snoop slot is busy");
    slot_ready = '1;
    host_access(OpHostRead, dirty_line, 11, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone && lines == 1 && line.data == golden_data[dirty_line],
          "host read succeeds once the snoop slot is free");

    // Hold the modified line by another tracker's host write: both kinds of
    // access retry and leave the line as it is
    home_held[dirty_line] = 1000;
    home_write_held[dirty_line] = 1'b1;
    host_access(OpHostRead, dirty_line, 12, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeRetry && outcome.reason == WaitLine && lines == 0,
          "host read of a line held by a host write retries without a line");
    host_access(OpHostWrite, dirty_line, 13, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeRetry && outcome.reason == WaitLine && lines == 0,
          "host write of a line held by a host write retries without a line");
    way = holding_way(dirty_line);
    check(way >= 0 && peek_state(set_of(dirty_line), way) == StateM,
          "a host access behind a host write keeps the modified line");

    // Hold it by a host read instead: a read and then a write go ahead
    home_write_held.delete(dirty_line);
    host_access(OpHostRead, dirty_line, 12, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone && lines == 1 && line.dirty &&
              line.data == golden_data[dirty_line],
          "host read of a line held by a host read is done with the modified data");
    host_access(OpHostWrite, dirty_line, 13, outcome, lines, line, delay);
    check(outcome.outcome == OutcomeDone && lines == 1 && line.dirty &&
              line.data == golden_data[dirty_line],
          "host write of a line held by a host read takes the modified line");
    check(holding_way(dirty_line) < 0, "the host write behind a host read invalidates the line");
    host_data[dirty_line]   = line.data;
    host_poison[dirty_line] = line.poison;
    home_held[dirty_line]   = 0;
    run_cycles(4);
    check(!home_held.exists(dirty_line), "the stand-in released the held line");
    check(host_write_held_retries == 2, $sformatf(
          "%0d host accesses retried behind a host write", host_write_held_retries));
    bank_percent  = 85;
    mshr_percent  = 90;
    evict_percent = 90;
    merge_percent = 90;
  endtask

  // Run one walk step to its result, of a command over the line or of a
  // flip over the line's granule
  task automatic walk_step(op_kind_e kind, line_addr_t addr, int slot, output pipe_result_t outcome,
                           output int evictions, output int reports, input bit flip = 1'b0);
    int start_evicts;
    int waited;
    start_evicts = evicts_allocated;
    walk_range = flip ?
        granule_range(granule_of(addr)) : '{base: addr, last: addr, by_set: 1'b0, blocked: 1'b0};
    walk_op = '0;
    walk_op.source = SrcWalk;
    walk_op.kind = kind;
    walk_op.addr = addr;
    walk_op.slot = slot_t'(slot);
    walk_op_valid = 1'b1;
    reports = 0;
    outcome = '0;
    waited = 0;
    while (waited < 40) begin
      step();
      waited++;
      if (s_walk_wb) begin
        reports++;
        check(s_walk_wb_addr == addr, "walk step reports its own line");
      end
      if (s_result_valid && s_result.op.source == SrcWalk) outcome = s_result;
    end
    evictions = evicts_allocated - start_evicts;
    run_cycles(40);
  endtask

  // Directed: walk steps write device-bias lines back to memory
  task automatic test_walk_device();
    line_addr_t line;
    pipe_result_t outcome;
    int evictions;
    int reports;
    int way;
    int start_victims;
    bank_percent = 100;
    evict_percent = 100;
    line = pick_device_line(3);

    // Clean keeps a written-back device line in E
    port_access(line, 1'b1, PolicyWriteBack);
    start_victims = device_victims;
    walk_step(OpWalkClean, line, 0, outcome, evictions, reports);
    check(outcome.outcome == OutcomeDone, "walk clean of a modified device line is done");
    check(evictions == 1 && device_victims == start_victims + 1 && reports == 1,
          "walk clean writes the device line back once and reports it");
    way = holding_way(line);
    check(way >= 0 && peek_state(set_of(line), way) == StateE, "walk clean keeps the line in E");
    check(host_data[line] == golden_data[line], "device write-back reaches memory");

    // Flush drops a clean device line without a message
    walk_step(OpWalkFlush, line, 1, outcome, evictions, reports);
    check(outcome.outcome == OutcomeDone && evictions == 0 && reports == 0,
          "walk flush drops a clean device line silently");
    check(holding_way(line) < 0, "walk flush invalidates the clean device line");

    // Flush writes a modified device line back and invalidates it
    port_access(line, 1'b1, PolicyWriteBack);
    start_victims = device_victims;
    walk_step(OpWalkFlush, line, WalkSteps - 1, outcome, evictions, reports);
    check(
        outcome.outcome == OutcomeDone && evictions == 1 && reports == 1 &&
            device_victims == start_victims + 1,
        "walk flush writes a modified device line back");
    check(holding_way(line) < 0, "walk flush invalidates the modified device line");
    check(host_data[line] == golden_data[line], "flushed device data reaches memory");
    bank_percent  = 85;
    evict_percent = 90;
  endtask

  // Run set steps over a range until one is done or waits for a resource
  task automatic walk_set_steps(op_kind_e kind, walk_range_t range, int set,
                                output pipe_result_t outcome, output int evictions);
    int start_evicts;
    int tries;
    start_evicts = evicts_allocated;
    walk_range = range;
    tries = 0;
    do begin
      walk_op = '0;
      walk_op.source = SrcWalk;
      walk_op.kind = kind;
      walk_op.addr = line_addr_t'(set);
      walk_op.slot = slot_t'(tries % WalkSteps);
      walk_op_valid = 1'b1;
      outcome = '0;
      for (int waited = 0; waited < 40; waited++) begin
        step();
        if (s_walk_wb) begin
          check(s_walk_wb_addr >= range.base && s_walk_wb_addr <= range.last,
                "set step reports a line of its range");
        end
        if (s_result_valid && s_result.op.source == SrcWalk) outcome = s_result;
      end
      tries++;
    end while (outcome.outcome == OutcomeRetry && outcome.reason == WaitNone && tries <= Ways);
    evictions = evicts_allocated - start_evicts;
    run_cycles(40);
  endtask

  // Reserve a way of a set for a miss that never ends, as the MSHR file
  // would for a miss waiting for the host
  function automatic int hold_way(line_addr_t addr, int way);
    for (int id = 0; id < Cfg.NumMshrs; id++) begin
      if (!mshrs[id].valid) begin
        mshrs[id].valid = 1'b1;
        mshrs[id].alloc = '0;
        mshrs[id].ops.delete();
        mshrs[id].final_write = 1'b0;
        mshrs[id].poison = 1'b0;
        mshrs[id].grant = StateI;
        mshrs[id].alloc.addr = addr;
        mshrs[id].alloc.kind = MissRdShared;
        mshrs[id].alloc.has_way = 1'b1;
        mshrs[id].alloc.way = way_t'(way);
        mshrs[id].timer = 1 << 30;
        return id;
      end
    end
    return -1;
  endfunction

  // Directed: a set step of a flip passes ways reserved by misses outside its
  // granule and waits for misses inside it. A maintenance set step waits for
  // every reserved way.
  task automatic test_walk_flip_set();
    line_addr_t line;
    line_addr_t host_line;
    line_addr_t window_line;
    walk_range_t range;
    pipe_result_t outcome;
    int evictions;
    int set;
    int host_miss;
    int window_miss;
    int start_victims;
    bank_percent = 100;
    evict_percent = 100;
    line = pick_device_line(6);
    set = set_of(line);
    host_line = (line_addr_t'(1) << 40) | line_addr_t'(set);
    window_line = line + line_addr_t'(Sets) * 3;
    if (window_line >= WindowBase + WindowLines) window_line = line - line_addr_t'(Sets) * 3;
    range = '{base: WindowBase, last: WindowBase + WindowLines - 1, by_set: 1'b1, blocked: 1'b1};

    // A host-memory miss holds a way of the set while the flip walks it
    port_access(line, 1'b1, PolicyWriteBack);
    host_miss = hold_way(host_line, (holding_way(line) + 1) % Ways);
    start_victims = device_victims;
    walk_set_steps(OpWalkFlush, range, set, outcome, evictions);
    check(outcome.outcome == OutcomeDone, $sformatf(
          "flip set step passes a host-memory miss (outcome %0d why %0d)", outcome.outcome,
          outcome.reason));
    check(holding_way(line) < 0 && device_victims > start_victims,
          "flip set step writes back and invalidates the dirty device line");
    check(host_data[line] == golden_data[line], "flip set step data reaches memory");

    // A maintenance set step waits for the same miss
    port_access(line, 1'b1, PolicyWriteBack);
    range.blocked = 1'b0;
    walk_set_steps(OpWalkFlush, range, set, outcome, evictions);
    check(outcome.outcome == OutcomeRetry && outcome.reason == WaitMshr && evictions == 0,
          "maintenance set step waits for a host-memory miss of its set");

    // A miss to a line of the granule makes the flip step wait
    range.blocked = 1'b1;
    window_miss = hold_way(window_line, (holding_way(line) + 2) % Ways);
    walk_set_steps(OpWalkFlush, range, set, outcome, evictions);
    check(outcome.outcome == OutcomeRetry && outcome.reason == WaitMshr && evictions == 0,
          "flip set step waits for a miss inside its granule");
    check(holding_way(line) >= 0, "waiting flip set step leaves the line");

    // The step goes on once that miss has ended
    mshrs[window_miss].valid = 1'b0;
    walk_set_steps(OpWalkFlush, range, set, outcome, evictions);
    check(outcome.outcome == OutcomeDone && holding_way(line) < 0,
          "flip set step goes on once the granule's miss has ended");
    mshrs[host_miss].valid = 1'b0;
    walk_op_valid = 1'b0;
    walk_range = '0;
    bank_percent = 85;
    evict_percent = 90;
  endtask

  // Directed: direct accesses to a device-bias line go to memory
  task automatic test_direct_device();
    line_addr_t line;
    int start_writes;
    int start_fills;
    line = pick_device_line(4);
    port_access(line, 1'b1, PolicyWriteBack);
    start_writes = device_writes;
    start_fills  = device_fills;
    port_access(line, 1'b1, PolicyDirect);
    check(holding_way(line) < 0, "direct write evicts the cached device line");
    check(device_writes == start_writes + 1, "direct write goes to memory as a device write");
    check(host_data[line] == golden_data[line], "direct write data reaches memory");
    port_access(line, 1'b0, PolicyDirect);
    check(device_fills == start_fills + 1 && holding_way(line) < 0,
          "direct read reads memory without allocating");
  endtask

  // Modify a line by an accelerator write and check that it is cached in M
  task automatic modify_line(line_addr_t addr, output int way, input string what);
    port_access(addr, 1'b1, PolicyWriteBack);
    way = holding_way(addr);
    check(way >= 0, $sformatf("%s cached", what));
    check(way >= 0 && peek_state(set_of(addr), way) == StateM, $sformatf("%s modified", what));
  endtask

  // Free every eviction entry, hold all but keep_free of them, refuse the
  // answers given, and make the claims one per cycle in the order given, so
  // that the first slot ranks oldest. The pipeline must be idle.
  task automatic hold_and_claim(int keep_free, int order[$], string what,
                                evict_ready_t refused = '0);
    release_held_evicts();
    run_cycles(60);
    check(evict_free_count() == Cfg.NumEvicts, $sformatf(
          "every eviction entry is free before the %s", what));
    hold_evicts(keep_free);
    evict_refused   = refused;
    claims_directed = '0;
    foreach (order[index]) begin
      claims_directed[order[index]] = 1'b1;
      step();
    end
    run_cycles(2);
    foreach (order[index]) begin
      check(walk_claims[order[index]] && int'(walk_ranks[order[index]]) == index, $sformatf(
            "%s: slot %0d claims with rank %0d", what, order[index], index));
    end
  endtask

  // Set the eviction answer to claimed steps only: one entry more than the
  // reserve free, and at least as many claims. Only the oldest claim is
  // answered for a host line.
  task automatic claimed_answer_only(int order[$]);
    evict_ready_t expected;
    check(order.size() > Cfg.EvictDmReserve && order.size() <= WalkSteps,
          "claims test: enough claims to hold every free entry");
    hold_and_claim(Cfg.EvictDmReserve + 1, order, "claims test");
    expected = '0;
    expected.claimed_host[0] = 1'b1;
    for (int rank = 0; rank <= Cfg.EvictDmReserve; rank++) expected.claimed_device[rank] = 1'b1;
    check(evict_alloc_ready == expected, $sformatf(
          "claims leave only the claimed answers (answer %b)", evict_alloc_ready));
  endtask

  // Clear the directed claims and refusals, and let the held entries go
  task automatic release_claims();
    claims_directed = '0;
    evict_refused   = '0;
    release_held_evicts();
  endtask

  // Run a walk step that must be turned back for an entry, and check that it
  // left its modified line where it was
  task automatic walk_step_refused(op_kind_e kind, line_addr_t addr, int slot, int way,
                                   string refused, string left);
    pipe_result_t outcome;
    int evictions;
    int reports;
    walk_step(kind, addr, slot, outcome, evictions, reports);
    check(
        outcome.outcome == OutcomeRetry && outcome.reason == WaitEvict && evictions == 0 &&
              reports == 0,
        $sformatf(
        "%s (outcome %0d why %0d, %0d evictions)",
        refused,
        outcome.outcome,
        outcome.reason,
        evictions
        ));
    check(holding_way(addr) == way && peek_state(set_of(addr), way) == StateM, left);
  endtask

  // Run a walk step that must take an entry, and check that it wrote its
  // line back once as the kind given and invalidated it
  task automatic walk_step_taken(op_kind_e kind, line_addr_t addr, int slot,
                                 evict_kind_e evict_kind, string taken, string invalidated,
                                 bit flip = 1'b0);
    pipe_result_t outcome;
    int evictions;
    int reports;
    walk_step(kind, addr, slot, outcome, evictions, reports, flip);
    check(
        outcome.outcome == OutcomeDone && evictions == 1 && reports == 1 &&
              last_evict.kind == evict_kind && last_evict.addr == addr,
        $sformatf(
        "%s (outcome %0d why %0d, %0d evictions)", taken, outcome.outcome, outcome.reason, evictions
        ));
    check(holding_way(addr) < 0, invalidated);
  endtask

  // End a directed claims case: release the claims and held entries, end
  // the flip's block when asked, check that the lines given reached memory,
  // and restore the traffic percentages
  task automatic end_claims_case(line_addr_t lines[$], string message, bit end_flip = 1'b0);
    bit written;
    release_claims();
    if (end_flip) begin
      block_timer = 0;
      while (blocked_granule >= 0) step();
      walk_range = '0;
    end
    run_cycles(60);
    written = 1'b1;
    foreach (lines[index]) if (host_data[lines[index]] != golden_data[lines[index]]) written = 1'b0;
    check(written, message);
    bank_percent  = 85;
    evict_percent = 90;
  endtask

  // Directed: a walk step with a claim takes an entry that one without a
  // claim is refused, for a host line and for a device-bias line
  task automatic test_claims_walk();
    line_addr_t host_line;
    line_addr_t device_line;
    int claimed_slot;
    int free_slot;
    int order[$];
    int way;
    bank_percent = 100;
    evict_percent = 100;
    claimed_slot = 0;
    free_slot = Cfg.EvictDmReserve + 1;
    for (int step = 0; step <= Cfg.EvictDmReserve; step++) order.push_back(step);
    host_line   = pool[0];
    device_line = pick_device_line(2);

    // Host line: claimed_host is open and host is not
    modify_line(host_line, way, "claims test: host line");
    claimed_answer_only(order);
    walk_step_refused(OpWalkClean, host_line, free_slot, way,
                      "walk step without a claim is turned back for an entry",
                      "refused walk step leaves the host line");
    check(last_walk_ready.claimed_host[0] && !last_walk_ready.host,
          "unclaimed host step meets claimed_host without host");
    walk_step_taken(OpWalkClean, host_line, claimed_slot, EvictDirty,
                    "walk step with a claim takes the entry",
                    "claimed walk clean invalidates the host line");
    check(last_walk_ready.claimed_host[0] && !last_walk_ready.host,
          "claimed host step meets claimed_host without host");

    // Device-bias line: claimed_device is open and device is not
    release_claims();
    modify_line(device_line, way, "claims test: device line");
    claimed_answer_only(order);
    walk_step_refused(OpWalkFlush, device_line, free_slot, way,
                      "device walk step without a claim is turned back for an entry",
                      "refused walk step leaves the device line");
    walk_step_taken(OpWalkFlush, device_line, claimed_slot, EvictDevice,
                    "device walk step with a claim takes the entry",
                    "claimed walk flush invalidates the device line");

    end_claims_case({host_line, device_line}, "lines written back by claimed steps reach memory");
  endtask

  // Directed: claims are served oldest first. With one entry more than the
  // reserve free, a host step of the second claim is turned back while the
  // oldest claim is answered, the step of the oldest takes the entry, and
  // the second claim takes the next entry once it has moved up. The oldest
  // claim is made in the higher slot, so that ranks and slots differ.
  task automatic test_claims_rank();
    line_addr_t older_line;
    line_addr_t younger_line;
    int older_slot;
    int younger_slot;
    int order[$];
    int older_way;
    int way;
    int waited;
    bank_percent = 100;
    evict_percent = 100;
    older_slot = 2;
    younger_slot = 1;
    order = {older_slot, younger_slot};
    for (int step = WalkSteps - 1; step >= 0; step--) begin
      if (order.size() <= Cfg.EvictDmReserve && step != older_slot && step != younger_slot) begin
        order.push_back(step);
      end
    end
    older_line   = pool[0];
    younger_line = pool[TagsPerSet];

    // Modify a host line in each hot set
    modify_line(older_line, older_way, "rank test: first line");
    modify_line(younger_line, way, "rank test: second line");
    claimed_answer_only(order);

    // Turn back the step of rank 1
    walk_step_refused(OpWalkClean, younger_line, younger_slot, way,
                      "step of rank 1 is turned back for an entry",
                      "refused step of rank 1 leaves its line");
    check(
        last_walk_ready.claimed_host[0] && !last_walk_ready.claimed_host[1] &&
              !last_walk_ready.host,
        $sformatf("step of rank 1 meets claimed_host[0] alone (answer %b)", last_walk_ready));

    // Let the step of rank 0 take the entry
    walk_step_taken(OpWalkClean, older_line, older_slot, EvictDirty,
                    "step of rank 0 takes the entry", "step of rank 0 invalidates its line");
    check(
        last_walk_ready.claimed_host[0] && !last_walk_ready.claimed_host[1] &&
              !last_walk_ready.host,
        $sformatf("step of rank 0 meets claimed_host[0] alone (answer %b)", last_walk_ready));

    // End the oldest claim and wait for its entry to free
    claims_directed[older_slot] = 1'b0;
    waited = 0;
    while (evict_free_count() <= Cfg.EvictDmReserve && waited < 200) begin
      step();
      waited++;
    end
    run_cycles(2);
    check(evict_free_count() == Cfg.EvictDmReserve + 1,
          "rank test: the entry of the oldest claim is free again");
    check(
        walk_claims[younger_slot] && walk_ranks[younger_slot] == '0 &&
              !walk_claims[older_slot] && walk_ranks[older_slot] == '0,
        "second claim moves up to rank 0 when the oldest ends");

    // Let the claim that moved up take the entry
    walk_step_taken(OpWalkClean, younger_line, younger_slot, EvictDirty,
                    "claim moved up takes the entry", "claim moved up invalidates its line");
    check(last_walk_ready.claimed_host[0] && !last_walk_ready.host, $sformatf(
          "claim moved up meets claimed_host[0] without host (answer %b)", last_walk_ready));

    end_claims_case({older_line, younger_line}, "lines written back in claim order reach memory");
  endtask

  // Directed: a command's claimed step of a dirty device-memory line leaves
  // the reserve, because an older claim may be for a host-memory line, and
  // the same step of a flip's walk takes it. The reserve is free and as many
  // claims hold it, so only claimed_device is answered. Without a reserve
  // both claimed answers are alike, so the case refuses claimed_host[0] on
  // its own, as the random answer does now and then.
  task automatic test_claims_flip();
    line_addr_t line;
    int free;
    int slot;
    int order[$];
    int way;
    evict_ready_t refused;
    evict_ready_t expected;
    bank_percent = 100;
    evict_percent = 100;
    free = (Cfg.EvictDmReserve > 0) ? Cfg.EvictDmReserve : 1;
    slot = WalkSteps - 1;
    order.push_back(slot);
    for (int step = 0; order.size() < free; step++) order.push_back(step);
    refused = '0;
    if (Cfg.EvictDmReserve == 0) refused.claimed_host[0] = 1'b1;
    line = pick_device_line(1);

    // Modify the line and claim every free entry
    modify_line(line, way, "flip claims test: line");
    hold_and_claim(free, order, "flip claims test", refused);
    expected = '0;
    for (int rank = 0; rank < free; rank++) expected.claimed_device[rank] = 1'b1;
    check(evict_alloc_ready == expected, $sformatf(
          "reserve claimed: only claimed_device is answered (answer %b)", evict_alloc_ready));

    // Turn back the command's step
    walk_step_refused(OpWalkFlush, line, slot, way,
                      "claimed command step of a device-memory line leaves the reserve",
                      "refused command step leaves the device-memory line");
    check(last_walk_ready.claimed_device[0] && !last_walk_ready.claimed_host[0], $sformatf(
          "command step meets claimed_device[0] alone (answer %b)", last_walk_ready));

    // Let the same step of a flip take the entry, with its granule blocked
    blocked_granule = granule_of(line);
    block_timer = 1 << 30;
    walk_step_taken(OpWalkFlush, line, slot, EvictDevice, "claimed flip step takes the reserve",
                    "claimed flip step invalidates the device-memory line", 1'b1);
    check(last_walk_ready.claimed_device[0] && !last_walk_ready.claimed_host[0], $sformatf(
          "flip step meets claimed_device[0] alone (answer %b)", last_walk_ready));

    // End the flip and the claims
    end_claims_case({line}, "line flushed by the flip reaches memory", 1'b1);
  endtask

  // Directed: an accelerator miss whose victim is dirty is refused while
  // only claimed steps are answered, and goes on once the claims end
  task automatic test_claims_accel();
    line_addr_t lines[$];
    line_addr_t miss_line;
    line_op_t op;
    pipe_result_t outcome;
    bit seen;
    bit allocated;
    bit evicted;
    evict_ready_t ready;
    int set;
    int start_evicts;
    int start_dirty;
    int order[$];
    bank_percent = 100;
    evict_percent = 100;
    mshr_percent = 100;
    set = HotSets + 3;
    for (int step = 0; step <= Cfg.EvictDmReserve; step++) order.push_back(step);

    // Fill a set of its own with modified lines
    for (int index = 0; index <= Ways; index++) lines.push_back(make_addr(2000 + index, set));
    for (int index = 0; index < Ways; index++) port_access(lines[index], 1'b1, PolicyWriteBack);
    for (int way = 0; way < Ways; way++) begin
      check(peek_state(set, way) == StateM, $sformatf(
            "claims test: way %0d of set %0d modified", way, set));
    end

    // The miss waits for an entry that only claimed steps may take
    miss_line = lines[Ways];
    claimed_answer_only(order);
    start_evicts = evicts_allocated;
    start_dirty  = dirty_evicts;
    touch_line(miss_line);
    op = '0;
    op.addr = miss_line;
    op.policy = PolicyWriteBack;
    op.slot = 4;
    single_op(op, '0, '0);
    seen = 1'b0;
    allocated = 1'b0;
    evicted = 1'b0;
    for (int waited = 0; waited < 40; waited++) begin
      step();
      if (s_alloc_fire) allocated = 1'b1;
      if (s_evict_fire) evicted = 1'b1;
      if (!seen && s_result_valid && s_result.op.addr == miss_line) begin
        seen = 1'b1;
        outcome = s_result;
        ready = s_evict_ready;
      end
    end
    check(seen && outcome.outcome == OutcomeReplay && outcome.reason == WaitEvict, $sformatf(
          "miss with a dirty victim is turned back for an entry (outcome %0d why %0d)",
          outcome.outcome,
          outcome.reason
          ));
    check(
        ready.claimed_host[0] && ready.claimed_device[0] && !ready.host && !ready.host_data &&
              !ready.device && !ready.device_data,
        $sformatf("refused miss met only the claimed answers (answer %b)", ready));
    check(!allocated && !evicted, "refused miss sends no MSHR or eviction allocation");
    run_cycles(100);
    check(evicts_allocated == start_evicts && outstanding == 1 && mshr_find(miss_line) < 0,
          "miss keeps waiting while every free entry is claimed");

    // Ending the claims lets it go on
    release_claims();
    run_cycles(300);
    check(outstanding == 0 && holding_way(miss_line) >= 0 && dirty_evicts == start_dirty + 1,
          "miss goes on with one dirty eviction once the claims end");
    foreach (lines[index]) pool.push_back(lines[index]);
    bank_percent  = 85;
    evict_percent = 90;
    mshr_percent  = 90;
  endtask

  task automatic random_phase(string name, int cycles);
    int start_accepted;
    start_accepted = accepted;
    traffic_on = 1'b1;
    for (int index = 0; index < cycles; index++) begin
      step();
      if (index % 3000 == 2999) begin
        $display("%s: cycle %0d, %0d accepted, %0d completed, %0d outstanding, %0d replays", name,
                 index + 1, accepted, completed, outstanding, replays_seen);
      end
    end
    drain(name);
    $display("%s: %0d operations accepted in %0d cycles, more than %0d needed", name,
             accepted - start_accepted, cycles, cycles / 40);
    check(accepted - start_accepted > cycles / 40, $sformatf(
          "%s: traffic flowed (%0d operations)", name, accepted - start_accepted));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace_set=%d", trace_set));
    rng_state = rng_state ^ longint'(seed) * 64'h2545_f491_4f6c_dd1d;
    void'(rnd(1));
    $display("tag pipeline test: %0d ways, %0d sets, %0d ports, %0d MSHRs, %0d replay slots", Ways,
             Sets, Ports, Cfg.NumMshrs, Cfg.ReplaySlots);

    // Lines of two hot sets, more per set than there are ways
    for (int set = 1; set <= HotSets; set++) begin
      for (int tag = 0; tag < TagsPerSet; tag++) pool.push_back(make_addr(tag * 5 + 3, set));
    end

    port_op_valid = '0;
    port_op = '0;
    snoop_op_valid = 1'b0;
    snoop_op = '0;
    scrub_valid = 1'b0;
    scrub = '0;
    mshr_release_valid = 1'b0;
    mshr_release_addr = '0;
    evict_release_valid = 1'b0;
    evict_release_addr = '0;
    mshr_lookup = '0;
    evict_lookup = '0;
    mshr_alloc_ready = 1'b0;
    mshr_merge_accept = 1'b0;
    evict_alloc_ready = '0;
    evict_alloc_id = '0;
    array_bank_ready = '0;
    tag_write_valid = 1'b0;
    tag_write = '0;
    mshr_tag_pending = 1'b0;
    mshr_tag_id = 0;
    mshr_tag_next_id = -1;
    mshr_tag_next_valid = 1'b0;
    wbuf_data = '0;
    wbuf_mask = '0;
    foreach (mshrs[id]) mshrs[id].valid = 1'b0;
    foreach (evicts[id]) evicts[id].valid = 1'b0;
    cfg = '0;
    bias_device = 1'b0;
    bias_blocked = 1'b0;
    flip_end_valid = 1'b0;
    home_lookup_hit = 1'b0;
    home_lookup_wr_hit = 1'b0;
    home_release_valid = 1'b0;
    home_release_addr = '0;
    host_op_valid = 1'b0;
    host_op = '0;
    walk_op_valid = 1'b0;
    walk_op = '0;
    walk_range = '0;
    walk_claims = '0;
    walk_ranks = '0;
    home_slot_valid = 1'b0;
    home_slot = '0;
    slot_ready = '1;
    s1_record = empty_record();
    s2_record = empty_record();
    s3_record = empty_record();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    clock_loop_on = 1'b1;

    $display("phase: reset sequencer");
    test_init();
    $display("phase: read hit path");
    test_hit_latency();
    $display("phase: snoop priority");
    test_priority();
    $display("phase: random traffic");
    random_phase("random", RandomCycles);
    check_final_contents();
    $display("phase: scarce resources");
    mshr_percent  = ScarcePercent;
    evict_percent = ScarcePercent;
    bank_percent  = 50;
    merge_percent = 60;
    mshr_latency  = 80;
    random_phase("scarce", ScarceCycles);
    check_final_contents();
    $display("phase: tag errors under traffic");
    mshr_percent = 90;
    evict_percent = 90;
    bank_percent = 85;
    mshr_latency = 30;
    inject_on = 1'b1;
    random_phase("tag errors", RandomCycles / 2);
    inject_on = 1'b0;
    run_cycles(50);
    flush_injections();
    check(injected_single > 0 && injected_double > 0, $sformatf(
          "tag errors injected (%0d single, %0d double)", injected_single, injected_double));
    check(
        events_corrected + events_fatal >= injected_single + injected_double -
          inject_pending.size(),
        $sformatf(
        "every detected injection reported (%0d + %0d events)", events_corrected, events_fatal));
    check(events_fatal > 0 && events_corrected > 0, "both tag error classes reported");
    check(replay_reason_count[WaitRetry] > 0, "tag errors re-run their operation");
    inject_pending.delete();
    check_final_contents();
    $display("phase: scrub");
    test_scrub();
    check_tags("end");

    $display("phase: device memory, directed");
    window_setup();
    test_home_ops();
    test_walk_device();
    test_walk_flip_set();
    test_direct_device();
    test_scrub_device();
    check_final_contents();
    $display("phase: device memory under traffic, with walk steps");
    home_on = 1'b1;
    walk_range = CommandRange;
    walk_traffic = 1'b1;
    random_phase("device memory", RandomCycles);
    walk_traffic = 1'b0;
    home_on = 1'b0;
    while (blocked_granule >= 0 || home_held.size() > 0 || walk_op_valid || walk_busy_any()) step();
    drain("device memory tail");
    walk_range = '0;
    check_final_contents();
    check_tags("device memory end");
    $display(
        "summary: device memory: %0d fills, %0d writes, %0d victims, %0d host-bias misses, %0d blocks, %0d flips",
        device_fills, device_writes, device_victims, host_bias_misses, blocks_ended, bias_flips);
    check(device_fills > 0 && device_writes > 0 && device_victims > 0 && host_bias_misses > 0,
          "device-memory traffic reached fills, writes, victims and host-bias misses");
    check(replay_reason_count[WaitGranule] > 0 && blocks_ended > 0,
          "operations waited for blocked granules");
    $display(
        "summary: walk steps: %0d issued, %0d done, %0d turned back for an entry (%0d while the oldest claim would have been answered, %0d of them behind an older claim), %0d entries taken with a claim (%0d behind an older claim)",
        walk_steps_issued, walk_steps_done, walk_evict_waits, walk_claimed_only_waits,
        walk_younger_waits, walk_claimed_takes, walk_younger_takes);
    check(
        walk_steps_done > 0 && walk_evict_waits > 0 && walk_claimed_only_waits > 0 &&
              walk_claimed_takes > 0,
        "walk traffic reached done steps, refusals for an entry and claimed allocations");
    $display(
        "summary: %0d flip walks of %0d steps; claimed device-memory steps: %0d of commands turned back while claimed_device was open, %0d of flips took an entry while claimed_host was closed",
        flip_walks, flip_steps, walk_command_reserve_waits, walk_flip_reserve_takes);
    check(flip_walks > 0 && flip_steps > 0, "flips walked their granules under traffic");

    $display("phase: eviction claims, directed");
    test_claims_walk();
    test_claims_rank();
    test_claims_flip();
    test_claims_accel();
    check_final_contents();
    check_tags("claims end");
    $display(
        "summary: %0d accelerator refusals for an entry while a claim would have been answered",
        accel_claimed_only_waits);
    check(accel_claimed_only_waits > 0, "accelerator allocations met claimed-only answers");

    $display("summary: %0d operations (%0d reads, %0d writes), %0d MSHRs, %0d merges, %0d upgrades",
             accepted, reads_done, writes_done, mshrs_allocated, merges_accepted, upgrades);
    $display(
        "summary: %0d evictions (%0d dirty), %0d replays (line %0d, mshr %0d, evict %0d, bank %0d, retry %0d)",
        evicts_allocated, dirty_evicts, replays_seen, replay_reason_count[WaitLine],
        replay_reason_count[WaitMshr], replay_reason_count[WaitEvict],
        replay_reason_count[WaitBank], replay_reason_count[WaitRetry]);
    check(merges_accepted > 0 && upgrades > 0 && dirty_evicts > 0,
          "traffic reached merges, upgrades and dirty evictions");
    check(
        replay_reason_count[WaitLine] > 0 && replay_reason_count[WaitMshr] > 0 &&
          replay_reason_count[WaitBank] > 0,
        "traffic reached the main replay reasons");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 400_000;
  initial begin
    #(ClockPeriod * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
