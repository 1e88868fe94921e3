// Starvation and conflict-load tests, included in the harness after the device-memory corner tests

`ifndef AU_TB_SELFTEST
  // Cycles within which a home tracker of the flowing class is turned over: the memory slave
  // answers within 60 cycles at 70% ready, and the link and the home's pipeline add the rest.
  // The flowing class keeps its reserve while an S2M channel is starved, and one tracker at
  // least while the memory holds the other kind of request.
  localparam int unsigned HomeTurnBound = 200;

  // Requests the host-path memory took while one of its request channels was held
  longint unsigned host_path_requests[2];

  always @(posedge clk) begin
    if (rst_n) begin
      host_path_requests[0] += longint'(host_bus.arvalid && host_bus.arready);
      host_path_requests[1] += longint'(host_bus.awvalid && host_bus.awready);
    end
  end

  // Send one host access of the flowing or the blocked class
  function automatic void home_read(longint unsigned line_addr, int k);
    au_dm_cpu_read(longint'(line_addr), k % 4 == 3 ? DmSnpNone : DmSnpCur);
  endfunction

  function automatic void home_write(longint unsigned line_addr, int k);
    au_dm_cpu_write(longint'(line_addr), k % 4 == 1 ? 64'h00ff_00ff_00ff_00ff : -1);
  endfunction

  // One S2M channel starved (s2m_ndr, s2m_drs) or one request channel of the host-path memory
  // held (mem_aw, mem_ar) while the other class of host accesses keeps its reserve
  task automatic test_home_starve(string mode);
    int host_granule = 26;
    int device_granule = 27;
    bit memory = mode == "mem_aw" || mode == "mem_ar";
    bit writes_blocked = mode == "s2m_ndr" || mode == "mem_aw";
    int reserve = int'(Cfg.HomeTrackers) / 4;
    int credits = mode == "s2m_ndr" ? int'(u_m2s.S2mNdrCredits) :
        mode == "s2m_drs" ? int'(u_m2s.S2mDrsCredits) : 0;
    int buffer = writes_blocked ? int'(Cfg.M2sRwdCredits) : int'(Cfg.M2sReqCredits);
    int blocked = credits + int'(Cfg.HomeTrackers) + buffer + 8;
    int invalidations = writes_blocked ? int'(Cfg.M2sReqCredits) / 2 : 0;
    int window = 3000;
    int trackers = memory ? 1 : reserve;
    int minimum = trackers * window / int'(HomeTurnBound);
    int blocked_index = writes_blocked ? 2 : 3;
    int flow_index = writes_blocked ? 3 : 2;
    string blocked_kind = writes_blocked ? "writes" : "reads";
    string flow_kind = writes_blocked ? "reads" : "writes";
    longint unsigned start_msgs[4];
    longint unsigned start_requests[2];
    longint unsigned start_cycle;
    longint unsigned flow_start;
    longint unsigned flow_answered;
    int flow_sent = 0;
    dm_window();
    if (!memory) dm_flip(device_granule, 1'b1);
    set_backpressure(100, 100);
    for (int c = 0; c < 4; c++) start_msgs[c] = mem_msgs[c];
    for (int c = 0; c < 2; c++) start_requests[c] = host_path_requests[c];

    // Starve the channel or hold the memory
    start_cycle = cycle_count;
    case (mode)
      "s2m_ndr", "s2m_drs": u_m2s.set_starve(mode, cycle_count, 1_000_000);
      "mem_aw": u_host_mem.hold_aw(1_000_000);
      "mem_ar": u_host_mem.hold_ar(1_000_000);
      default: au_ref_fail({test_name, ": unknown starvation mode ", mode});
    endcase
    note($sformatf("%s held, %0d host %s and %0d MemInv arrive (reserve %0d of %0d trackers)",
                   mode, blocked, blocked_kind, invalidations, reserve, Cfg.HomeTrackers));

    // Send the blocked class until the block takes no more
    for (int k = 0; k < blocked; k++) begin
      longint unsigned line_addr = dm_line(memory || k % 2 == 0 ? host_granule : device_granule,
                                           k);
      if (writes_blocked) home_write(line_addr, k);
      else home_read(line_addr, k);
    end
    wait_counter_still(writes_blocked ? 1 : 0, 300, 4000);
    for (int k = 0; k < invalidations; k++) begin
      au_dm_cpu_inv_snp(longint'(dm_line(host_granule, 128 + k)), k % 2 == 0 ? DmSnpNone :
                        DmSnpCur);
    end
    wait_counter_still(0, 300, 4000);
    note($sformatf("the block took %0d %s and %0d M2S requests, and sent %0d NDR and %0d DRS",
                   mem_msgs[writes_blocked ? 1 : 0] - start_msgs[writes_blocked ? 1 : 0],
                   blocked_kind, mem_msgs[0] - start_msgs[0], mem_msgs[2] - start_msgs[2],
                   mem_msgs[3] - start_msgs[3]));

    // Keep the flowing class supplied for the window and count its answers
    flow_start = mem_msgs[flow_index];
    for (int cycle = 0; cycle < window; cycle++) begin
      flow_answered = mem_msgs[flow_index] - flow_start;
      if (longint'(flow_sent) < flow_answered + longint'(3 * reserve)) begin
        longint unsigned line_addr = dm_line(memory || flow_sent % 2 == 0 ? host_granule :
                                             device_granule, 256 + flow_sent % 512);
        if (writes_blocked) home_read(line_addr, flow_sent);
        else home_write(line_addr, flow_sent);
        flow_sent++;
      end
      @(posedge clk);
    end
    flow_answered = mem_msgs[flow_index] - flow_start;
    note($sformatf("MEASURED %0d host %s answered in %0d cycles while %s was held (at least %0d: %0d trackers, one turn per %0d cycles)",
                   flow_answered, flow_kind, window, mode, minimum, trackers, HomeTurnBound));
    check(flow_answered >= longint'(minimum), $sformatf(
          "host %s stopped behind the held %s: %0d answered, at least %0d expected", flow_kind,
          mode, flow_answered, minimum));

    // Let the flowing class finish while the hold goes on
    for (int cycle = 0; cycle < 2000 && mem_msgs[flow_index] - flow_start < longint'(flow_sent);
         cycle++) begin
      @(posedge clk);
    end
    check(mem_msgs[flow_index] - flow_start == longint'(flow_sent), $sformatf(
          "%0d of %0d host %s answered while %s was held", mem_msgs[flow_index] - flow_start,
          flow_sent, flow_kind, mode));
    if (credits != 0) begin
      check(mem_msgs[blocked_index] - start_msgs[blocked_index] <= longint'(credits),
            $sformatf("more %s messages than credits", mode));
    end else begin
      check(host_path_requests[writes_blocked ? 1 : 0] == start_requests[writes_blocked ? 1 : 0],
            "the host-path memory took a held request");
    end

    // Release and let everything complete
    case (mode)
      "s2m_ndr", "s2m_drs": u_m2s.set_starve(mode, 0, 0);
      "mem_aw": u_host_mem.hold_aw(0);
      default: u_host_mem.hold_ar(0);
    endcase
    note($sformatf("%s released after %0d cycles", mode, cycle_count - start_cycle));
    dm_wait_host("host accesses after the release");
    check(mem_msgs[blocked_index] - start_msgs[blocked_index] ==
          longint'(writes_blocked ? blocked + invalidations : blocked), $sformatf(
          "%0d %s messages after the release, expected %0d", mem_msgs[blocked_index] -
          start_msgs[blocked_index], blocked_index == 2 ? "NDR" : "DRS",
          writes_blocked ? blocked + invalidations : blocked));
    check(mem_msgs[flow_index] - start_msgs[flow_index] == longint'(flow_sent),
          "answers to the flowing class differ from its count");
  endtask

  // Snoop conflict load. The snooped sets hold read and write lines of every port and fresh
  // lines whose streaming accesses the host holds in MSHRs and eviction entries while snoops
  // meet them again and again. The control sets hold the same read and write lines and are
  // never snooped, and the pool sets hold one line each for snoops without conflict.
  import "DPI-C" function void au_host_hold(
    input longint unsigned line_addr,
    input int opcode
  );
  import "DPI-C" function int au_host_parked(input longint unsigned line_addr);
  import "DPI-C" function void au_host_release(input longint unsigned line_addr);

  localparam int unsigned LoadSets = 16;
  localparam int unsigned LoadSetBase = 64;
  localparam int unsigned LoadHotWays = NumWays / 2;
  localparam longint unsigned LoadHotTag = 'h400;
  localparam longint unsigned LoadTargetTag = 'h800;

  // Set groups and the work a snoop meets
  localparam int LoadSnooped = 0;
  localparam int LoadControl = 1;
  localparam int LoadPool = 2;
  localparam int LoadNone = 0;
  localparam int LoadMshr = 1;
  localparam int LoadEntry = 2;

  // Held targets per port. They may hold a quarter of the eviction buffer on the large build
  // and half on the small one, so the victims of the port misses keep the rest.
  localparam int unsigned LoadReadTargets = LargeBuild ? 4 : 8;
  localparam int unsigned LoadWriteTargets = LargeBuild ? 2 : 4;
  localparam int unsigned LoadTargets = Ports * (LoadReadTargets + LoadWriteTargets);
  localparam int unsigned LoadEntryHolds = Cfg.NumEvicts / (LargeBuild ? 4 : 2);
  localparam int unsigned LoadSnoopsPerLine = 2;
  localparam int unsigned LoadTargetId = 32;
  // ItoMWr, as the host model numbers D2H request opcodes
  localparam int LoadItoMWr = 5;

  // Timed read pairs per port, each on two read IDs that carry nothing else
  localparam int unsigned LoadPairs = LargeBuild ? 4 : 8;
  localparam int unsigned LoadPairId = 128;

  // Bounds of the interface specification (Snoops), N = H2dReqCredits, B = NumBanks, Y = 16
  localparam int unsigned LoadN = Cfg.H2dReqCredits;
  localparam int unsigned MshrSnoopBound = 2 * LoadN + 10;
  localparam int unsigned EntrySnoopBound = 4 * LoadN + 37 + 2 * 16 + 2 * (LoadN - 1) * (2 * LoadN + 2)
      + 4 * (NumBanks + 2) + LoadN * (NumBanks + 1);
  localparam int unsigned MshrPassDelay = 5;
  localparam int unsigned EntryPassDelay = 15;

  typedef enum int {
    SlotIdle,
    SlotIssued,
    SlotHeld,
    SlotDraining
  } load_slot_state_e;

  typedef struct {
    load_slot_state_e state;
    int port;
    int id;
    bit write;
    bit partial;
    int stage;
    longint unsigned line;
    longint unsigned release_at;
  } load_slot_t;

  typedef struct {
    longint unsigned line;
    longint unsigned start;
    int group;
    int set;
    bit alone;
    bit timed;
    longint unsigned seen[3];
  } load_read_t;

  typedef struct {
    bit busy;
    bit snooped_first;
    int left;
    bit valid;
    longint unsigned latency[2];
    longint unsigned allowance;
  } load_pair_t;

  bit load_window = 1'b0;
  bit load_targets_on = 1'b0;
  bit load_hot_read[longint unsigned];
  bit load_hot_left[longint unsigned];
  int load_target_stage[longint unsigned];
  load_slot_t load_slots[LoadTargets];
  int unsigned load_pending[longint unsigned];
  int unsigned load_entry_holds;
  load_read_t load_reads[Ports][256][$];
  bit load_in_burst[Ports][256];
  load_pair_t load_pairs[Ports][LoadPairs];

  // Snoops of each snooped set by what they meet: open now, and started so far
  int unsigned load_set_open[LoadSets][3];
  longint unsigned load_set_started[LoadSets][3];
  bit load_snoop_open[UqidCount];
  longint unsigned load_snoop_sent[UqidCount];
  longint unsigned load_snoop_line[UqidCount];
  int load_snoop_stage[UqidCount];
  int load_snoop_set[UqidCount];

  longint unsigned load_pair_count;
  longint unsigned load_pair_sum[2];
  longint unsigned load_pair_worst[2];
  longint unsigned load_allowance_sum;
  longint signed load_pair_excess_worst;
  longint unsigned load_pair_over;
  longint unsigned load_pair_split;
  longint unsigned load_hot_requests;
  int unsigned load_rsp_uqid[$];
  int unsigned load_rsp_latency[$];
  longint unsigned load_conflict_count[3];
  longint unsigned load_conflict_sum[3];
  longint unsigned load_conflict_worst[3];
  longint unsigned load_unflagged;
  int unsigned load_open_max;
  longint unsigned load_window_cycles;
  longint unsigned load_full_cycles;
  longint unsigned load_open_full_cycles;
  longint unsigned load_in_use_sum;
  longint unsigned load_open_sum;
  longint unsigned load_holds[3];
  longint unsigned load_valid_cycles[Ports][2];
  int unsigned load_serial;

  function automatic longint unsigned load_line(longint unsigned tag, int group, int set);
    return tag * NumSets + LoadSetBase + longint'(group * LoadSets + set);
  endfunction

  // Group of a line's set, or -1 outside the three groups
  function automatic int load_group(longint unsigned line);
    longint unsigned offset = line % NumSets - LoadSetBase;
    return offset < 3 * LoadSets ? int'(offset / LoadSets) : -1;
  endfunction

  function automatic void load_clear();
    load_hot_requests = 0;
    load_unflagged = 0;
    load_open_max = 0;
    load_window_cycles = 0;
    load_full_cycles = 0;
    load_open_full_cycles = 0;
    load_in_use_sum = 0;
    load_open_sum = 0;
    load_pair_count = 0;
    load_allowance_sum = 0;
    load_pair_excess_worst = -1_000_000;
    load_pair_over = 0;
    load_pair_split = 0;
    for (int k = 0; k < 3; k++) begin
      load_conflict_count[k] = 0;
      load_conflict_sum[k] = 0;
      load_conflict_worst[k] = 0;
      load_holds[k] = 0;
    end
    for (int g = 0; g < 2; g++) begin
      load_pair_sum[g] = 0;
      load_pair_worst[g] = 0;
    end
    for (int set = 0; set < int'(LoadSets); set++) begin
      for (int k = 0; k < 3; k++) begin
        load_set_open[set][k] = 0;
        load_set_started[set][k] = 0;
      end
    end
    for (int u = 0; u < int'(UqidCount); u++) load_snoop_open[u] = 1'b0;
    for (int p = 0; p < int'(Ports); p++) begin
      load_valid_cycles[p] = '{0, 0};
      for (int id = 0; id < 256; id++) load_in_burst[p][id] = 1'b0;
      for (int pair = 0; pair < int'(LoadPairs); pair++) begin
        load_pairs[p][pair].busy = 1'b0;
        load_pairs[p][pair].snooped_first = 1'b0;
      end
    end
  endfunction

  // Settle a timed read pair once both reads have their first beat
  function automatic void load_pair_done(int port, int pair);
    load_pair_t entry = load_pairs[port][pair];
    longint signed excess;
    load_pairs[port][pair].busy = 1'b0;
    if (!entry.valid) return;
    excess = longint'(entry.latency[LoadSnooped]) - longint'(entry.allowance) -
        longint'(entry.latency[LoadControl]);
    load_pair_count++;
    load_allowance_sum += entry.allowance;
    for (int g = 0; g < 2; g++) begin
      load_pair_sum[g] += entry.latency[g];
      if (entry.latency[g] > load_pair_worst[g]) load_pair_worst[g] = entry.latency[g];
    end
    if (excess > load_pair_excess_worst) load_pair_excess_worst = excess;
    if (excess > 0) load_pair_over++;
  endfunction

  // Time reads from AR to the first R beat, per port and ID, with the snoops of their set
  for (genvar p = 0; p < Ports; p++) begin : g_load_port
    always @(posedge clk) begin
      if (load_window) begin
        load_valid_cycles[p][0] += longint'(port_bus[p].arvalid);
        load_valid_cycles[p][1] += longint'(port_bus[p].awvalid);
      end
      if (port_bus[p].arvalid && port_bus[p].arready) begin
        automatic load_read_t read;
        automatic int id = int'(port_bus[p].arid);
        read.line = longint'(port_bus[p].araddr >> 6);
        read.start = cycle_count;
        read.group = load_hot_read.exists(read.line) ? load_group(read.line) : -1;
        read.set = read.group >= 0 ? int'((read.line % NumSets - LoadSetBase) % LoadSets) : 0;
        read.alone = load_reads[p][id].size() == 0;
        read.timed = id >= LoadPairId && id < LoadPairId + 2 * LoadPairs && load_window;
        for (int k = 0; k < 3; k++) begin
          read.seen[k] = read.group == LoadSnooped ?
              load_set_started[read.set][k] - load_set_open[read.set][k] : 0;
        end
        load_reads[p][id].push_back(read);
      end
      if (port_bus[p].rvalid && port_bus[p].rready) begin
        automatic int id = int'(port_bus[p].rid);
        if (!load_in_burst[p][id] && load_reads[p][id].size() != 0 &&
            id >= LoadPairId && id < LoadPairId + 2 * LoadPairs) begin
          automatic load_read_t read = load_reads[p][id].pop_front();
          automatic int pair = (id - LoadPairId) / 2;
          automatic int group = (id - LoadPairId) % 2;
          load_pairs[p][pair].latency[group] = cycle_count - read.start;

          // Allow the delay the specification gives for each snoop of the set open meanwhile
          if (group == LoadSnooped) begin
            load_pairs[p][pair].allowance =
                MshrPassDelay * (load_set_started[read.set][LoadMshr] - read.seen[LoadMshr]) +
                EntryPassDelay * (load_set_started[read.set][LoadEntry] - read.seen[LoadEntry]);
          end
          if (!(read.timed && load_window && read.alone && read.group == group &&
                !load_hot_left.exists(read.line))) begin
            load_pairs[p][pair].valid = 1'b0;
          end
          load_pairs[p][pair].left--;
          if (load_pairs[p][pair].left == 0) load_pair_done(p, pair);
        end else if (!load_in_burst[p][id] && load_reads[p][id].size() != 0) begin
          void'(load_reads[p][id].pop_front());
        end
        load_in_burst[p][id] = !port_bus[p].rlast;
      end
    end
  end

  // Follow the hot lines and the snoops
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < ReqLanes; lane++) begin
        if (d2h_req_valid[lane]) begin
          automatic longint unsigned line = longint'(d2h_req[lane].addr);
          if (load_hot_read.exists(line) && load_window) begin
            load_hot_left[line] = 1'b1;
            load_hot_requests++;
          end
        end
      end

      if (h2d_req_valid) begin
        automatic longint unsigned line = longint'(h2d_req.addr);
        automatic int uqid = int'(h2d_req.uqid);
        load_snoop_open[uqid] = 1'b1;
        load_snoop_sent[uqid] = cycle_count;
        load_snoop_line[uqid] = line;
        load_snoop_stage[uqid] = load_target_stage.exists(line) ? load_target_stage[line] :
            LoadNone;
        load_snoop_set[uqid] = load_group(line) == LoadSnooped ?
            int'(line % NumSets - LoadSetBase) : -1;
        if (load_snoop_set[uqid] >= 0) begin
          load_set_open[load_snoop_set[uqid]][load_snoop_stage[uqid]]++;
          load_set_started[load_snoop_set[uqid]][load_snoop_stage[uqid]]++;
        end
      end
      if (d2h_rsp_valid && load_snoop_open[int'(d2h_rsp.uqid)]) begin
        automatic int uqid = int'(d2h_rsp.uqid);
        automatic longint unsigned line = load_snoop_line[uqid];
        load_snoop_open[uqid] = 1'b0;
        if (load_snoop_set[uqid] >= 0) load_set_open[load_snoop_set[uqid]][load_snoop_stage[uqid]]--;
        if (load_pending.exists(line) && load_pending[line] != 0) load_pending[line]--;
        load_rsp_uqid.push_back(uqid);
        load_rsp_latency.push_back(int'(cycle_count - load_snoop_sent[uqid]));
      end
    end
  end

  // Count the credits in use, and sort answered snoops once the snoop monitor has settled
  // their conflict
  always @(negedge clk) begin
    if (load_window) begin
      automatic int unsigned in_use = LoadN - u_cxl.h2d_req_credits;
      automatic int unsigned open = snoop_on_line.size();
      load_window_cycles++;
      load_in_use_sum += in_use;
      load_open_sum += open;
      if (open > load_open_max) load_open_max = open;
      if (open >= LoadN) load_open_full_cycles++;
      if (in_use >= LoadN) load_full_cycles++;
    end
    while (load_rsp_uqid.size() != 0) begin
      automatic int unsigned uqid = load_rsp_uqid.pop_front();
      automatic int unsigned latency = load_rsp_latency.pop_front();
      automatic int stage = load_snoop_stage[uqid];
      if (!load_window) continue;
      if (snoop_track[uqid].conflict) begin
        load_conflict_count[stage]++;
        load_conflict_sum[stage] += latency;
        if (latency > load_conflict_worst[stage]) load_conflict_worst[stage] = latency;
      end else if (stage != LoadNone) begin
        load_unflagged++;
      end
    end
  end

  function automatic int load_snoop_opcode(bit current);
    int unsigned pick = test_rng.below(current ? 6 : 3);
    return pick == 0 ? int'(SnpData) : pick == 1 ? int'(SnpInv) : int'(SnpCur);
  endfunction

  // Send a snoop to a line and count it until its response
  function automatic void load_snoop(longint unsigned line, bit current);
    au_host_peer_snoop(line, load_snoop_opcode(current));
    load_pending[line] = load_pending.exists(line) ? load_pending[line] + 1 : 1;
  endfunction

  // Start a streaming access to a fresh line of a snooped set, held at the host at its first
  // request: a read (RdCurr) or a partial write (RdOwn) in an MSHR, or a full write (ItoMWr)
  // in an eviction entry
  function automatic void load_start(int k);
    int set = int'(load_serial % LoadSets);
    longint unsigned line = load_line(LoadTargetTag + longint'(load_serial / LoadSets),
                                      LoadSnooped, set);
    load_serial++;
    load_slots[k].line = line;
    load_slots[k].stage = LoadMshr;
    load_slots[k].partial = 1'b0;
    load_slots[k].state = SlotIssued;
    if (!load_slots[k].write) begin
      au_host_hold(line, int'(D2hRdCurr));
      read_line(load_slots[k].port, load_slots[k].id, line, CacheStreaming);
    end else if (test_rng.percent(50) || load_entry_holds >= LoadEntryHolds) begin
      load_slots[k].partial = 1'b1;
      au_host_hold(line, int'(D2hRdOwn));
      write_line(load_slots[k].port, load_slots[k].id, line, CacheStreaming, 1'b0);
    end else begin
      load_slots[k].stage = LoadEntry;
      load_entry_holds++;
      au_host_hold(line, LoadItoMWr);
      write_line(load_slots[k].port, load_slots[k].id, line, CacheStreaming);
    end
  endfunction

  // Advance one target: wait for its request to be held, snoop it for the hold time, then let
  // the host answer it. A partial write is held again at its DirtyEvict.
  function automatic void load_step(int k);
    longint unsigned line = load_slots[k].line;
    case (load_slots[k].state)
      SlotIssued: begin
        if (au_host_parked(line) != 0) begin
          load_slots[k].state = SlotHeld;
          load_slots[k].release_at = cycle_count + 600 + longint'(test_rng.below(600));
          load_target_stage[line] = load_slots[k].stage;
          load_holds[load_slots[k].stage]++;
        end
      end
      SlotHeld: begin
        if (cycle_count < load_slots[k].release_at) begin
          while (!load_pending.exists(line) || load_pending[line] < LoadSnoopsPerLine) begin
            load_snoop(line, load_slots[k].partial && load_slots[k].stage == LoadEntry);
          end
        end else if (!load_pending.exists(line) || load_pending[line] == 0) begin
          load_target_stage.delete(line);
          au_host_release(line);
          if (load_slots[k].stage == LoadMshr && load_slots[k].partial &&
              load_entry_holds < LoadEntryHolds) begin
            au_host_hold(line, int'(D2hDirtyEvict));
            load_slots[k].stage = LoadEntry;
            load_slots[k].state = SlotIssued;
            load_entry_holds++;
          end else begin
            if (load_slots[k].stage == LoadEntry) load_entry_holds--;
            load_slots[k].state = SlotDraining;
          end
        end
      end
      SlotDraining: begin
        if (au_host_line_busy(line) == 0 && au_ref_line_busy(line) == 0) begin
          load_slots[k].state = SlotIdle;
        end
      end
      default: load_start(k);
    endcase
  endfunction

  // Start a timed pair: a hot read of a snooped set and the same read of its control set, one
  // right behind the other in alternating order, so that both meet the same port load
  function automatic void load_pair_start(int port, int pair, longint unsigned snooped,
                                          longint unsigned control);
    bit snooped_first = !load_pairs[port][pair].snooped_first;
    load_pairs[port][pair].busy = 1'b1;
    load_pairs[port][pair].snooped_first = snooped_first;
    load_pairs[port][pair].left = 2;
    load_pairs[port][pair].valid = 1'b1;
    load_pairs[port][pair].allowance = 0;
    for (int k = 0; k < 2; k++) begin
      if ((k == 0) == snooped_first) read_line(port, int'(LoadPairId) + 2 * pair, snooped);
      else read_line(port, int'(LoadPairId) + 2 * pair + 1, control);
    end
  endfunction

  // Hot line of a port: pick among the port's read (odd 0) or write (odd 1) lines of a group
  function automatic longint unsigned load_hot(int port, int group, int pick, int odd);
    int index = pick * int'(Ports) + port;
    return load_line(LoadHotTag + longint'(2 * (index / int'(LoadSets)) + odd), group,
                     index % int'(LoadSets));
  endfunction

  function automatic string load_stats(longint unsigned count, longint unsigned sum,
                                       longint unsigned worst, string what);
    longint unsigned mean_centi = count == 0 ? 0 : sum * 100 / count;
    return $sformatf("worst %0d cycles, mean %0d.%02d cycles over %0d %s", worst,
                     mean_centi / 100, mean_centi % 100, count, what);
  endfunction

  function automatic string load_mean(longint signed sum, longint unsigned count);
    longint signed mean_centi = count == 0 ? 0 : sum * 100 / longint'(count);
    longint signed size = mean_centi < 0 ? -mean_centi : mean_centi;
    string text = $sformatf("%0d.%02d", size / 100, size % 100);
    return mean_centi < 0 ? {"-", text} : text;
  endfunction

  // Snoops meeting held MSHRs and eviction entries on every snoop credit under full port load
  task automatic test_perf_snoop_conflict();
    int warmup = 2000;
    int window = 12000;
    int picks = int'(LoadSets * LoadHotWays) / (2 * int'(Ports));
    int full_minimum = window * 9 / 10;
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned valid_least[2] = '{-1, -1};
    host_knob("rtt", LargeBuild ? 180 : 112);
    host_knob("snoop_delay", 0);
    set_backpressure(100, 100);
    load_clear();
    load_entry_holds = 0;
    for (int k = 0; k < int'(LoadTargets); k++) begin
      int local_index = k / int'(Ports);
      load_slots[k].state = SlotIdle;
      load_slots[k].port = k % int'(Ports);
      load_slots[k].write = local_index >= int'(LoadReadTargets);
      load_slots[k].id = int'(LoadTargetId) + (load_slots[k].write ?
          local_index - int'(LoadReadTargets) : local_index);
    end

    // Even ways are read and odd ways written, each line by one port
    note($sformatf("warm %0d read and write lines in %0d snooped and %0d control sets, %0d pool lines",
                   2 * LoadSets * LoadHotWays, LoadSets, LoadSets, LoadSets));
    for (int group = 0; group < 2; group++) begin
      for (int pick = 0; pick < picks; pick++) begin
        for (int p = 0; p < Ports; p++) begin
          load_hot_read[load_hot(p, group, pick, 0)] = 1'b1;
          write_line(p, pick % 16, load_hot(p, group, pick, 0));
          write_line(p, pick % 16, load_hot(p, group, pick, 1));
        end
      end
    end
    for (int set = 0; set < int'(LoadSets); set++) begin
      read_line(set % int'(Ports), 0, load_line(LoadHotTag, LoadPool, set));
    end
    wait_quiet("warm lines");

    // Every port reads and writes at full load: hot reads of both groups, misses outside the
    // three groups and hot writes, each kind on its own IDs, beside the timed pairs. The held
    // targets are snooped while held, and the pool lines now and then.
    note($sformatf("%0d held targets (%0d reads and %0d writes per port, at most %0d eviction entries), %0d snoops queued per held line, %0d timed read pairs per port",
                   LoadTargets, LoadReadTargets, LoadWriteTargets, LoadEntryHolds,
                   LoadSnoopsPerLine, LoadPairs));
    feeding = 1'b1;
    load_targets_on = 1'b1;
    fork
      begin
        int first = 0;
        while (feeding) begin
          for (int p = 0; p < Ports; p++) begin
            if (masters[p].ar_queue.size() < 8) begin
              if (test_rng.percent(50)) begin
                longint unsigned line = (test_rng.next64() >> 20) & 64'h3f_ffff_ffff;
                if (load_group(line) >= 0) line += 3 * LoadSets;
                read_line(p, 64 + int'(test_rng.below(64)), line);
              end else begin
                read_line(p, int'(test_rng.below(32)), load_hot(p, int'(test_rng.below(2)),
                                                               int'(test_rng.below(picks)), 0));
              end
            end
            if (masters[p].aw_queue.size() < 8) begin
              write_line(p, int'(test_rng.below(32)), load_hot(p, int'(test_rng.below(2)),
                                                               int'(test_rng.below(picks)), 1),
                         CacheWriteBack, test_rng.percent(50));
            end
            for (int pair = 0; pair < int'(LoadPairs); pair++) begin
              if (!load_pairs[p][pair].busy) begin
                int pick = int'(test_rng.below(picks));
                load_pair_start(p, pair, load_hot(p, LoadSnooped, pick, 0),
                                load_hot(p, LoadControl, pick, 0));
              end
            end
          end
          if (load_targets_on) begin
            for (int n = 0; n < int'(LoadTargets); n++) load_step((first + n) % int'(LoadTargets));
            first = (first + 1) % int'(LoadTargets);
            if (test_rng.percent(3)) begin
              longint unsigned line = load_line(LoadHotTag, LoadPool,
                                                int'(test_rng.below(LoadSets)));
              if (!load_pending.exists(line) || load_pending[line] == 0) load_snoop(line, 1'b0);
            end
          end
          @(posedge clk);
        end
      end
    join_none
    clocks(warmup);

    // Measure over the window
    clear_snoop_stats();
    reads_before = reads_total();
    writes_before = writes_total();
    load_window = 1'b1;
    for (int cycle = 0; cycle < window; cycle += 1000) begin
      clocks(1000);
      note($sformatf("%0d cycles: %0d snoops met a held MSHR and %0d a held eviction entry, %0d timed pairs",
                     cycle + 1000, load_conflict_count[LoadMshr], load_conflict_count[LoadEntry],
                     load_pair_count));
    end
    load_window = 1'b0;

    // Let the host answer every held request
    load_targets_on = 1'b0;
    for (int k = 0; k < int'(LoadTargets); k++) au_host_release(load_slots[k].line);
    feeding = 1'b0;

    // Report the load, the snoop latencies and the read hits
    for (int p = 0; p < int'(Ports); p++) begin
      for (int k = 0; k < 2; k++) begin
        if (load_valid_cycles[p][k] < valid_least[k]) valid_least[k] = load_valid_cycles[p][k];
      end
    end
    note($sformatf("port load over the window: %0d reads and %0d writes per 1,000 cycles and port, ARVALID and AWVALID high in at least %0d and %0d of %0d cycles on every port",
                   (reads_total() - reads_before) * 1000 / longint'(window * Ports),
                   (writes_total() - writes_before) * 1000 / longint'(window * Ports),
                   valid_least[0], valid_least[1], load_window_cycles));
    note($sformatf("%0d streaming accesses started, held %0d times in an MSHR and %0d times in an eviction entry",
                   load_serial, load_holds[LoadMshr], load_holds[LoadEntry]));
    note($sformatf("MEASURED every H2D request credit in use in %0d of %0d cycles (at least %0d), %0d snoops unanswered together in %0d cycles, at most %0d; mean %s credits in use and %s snoops unanswered",
                   load_full_cycles, load_window_cycles, full_minimum, LoadN,
                   load_open_full_cycles, load_open_max,
                   load_mean(load_in_use_sum, load_window_cycles),
                   load_mean(load_open_sum, load_window_cycles)));
    note($sformatf("%0d requests of hot lines to the host, %0d target snoops not seen as conflicts, %0d other snoops met a conflict",
                   load_hot_requests, load_unflagged, load_conflict_count[LoadNone]));
    note($sformatf("MEASURED snoop latency meeting a miss waiting for its GO %s (bound %0d)",
                   load_stats(load_conflict_count[LoadMshr], load_conflict_sum[LoadMshr],
                              load_conflict_worst[LoadMshr], "snoops"), MshrSnoopBound));
    note($sformatf("MEASURED snoop latency meeting an eviction entry %s (bound %0d)",
                   load_stats(load_conflict_count[LoadEntry], load_conflict_sum[LoadEntry],
                              load_conflict_worst[LoadEntry], "snoops"), EntrySnoopBound));
    note($sformatf("MEASURED snoop latency without conflict %s (target 24)",
                   load_stats(snoop_measured, snoop_latency_sum, snoop_worst, "snoops")));
    note($sformatf("MEASURED read hits in %0d timed pairs: snooped sets worst %0d, mean %s cycles; control sets worst %0d, mean %s cycles; allowance mean %s cycles",
                   load_pair_count, load_pair_worst[LoadSnooped],
                   load_mean(load_pair_sum[LoadSnooped], load_pair_count),
                   load_pair_worst[LoadControl],
                   load_mean(load_pair_sum[LoadControl], load_pair_count),
                   load_mean(load_allowance_sum, load_pair_count)));
    note($sformatf("MEASURED snooped read less its allowance against its control read: mean %s cycles against %s, worst %0d cycles more, %0d of %0d pairs more",
                   load_mean(longint'(load_pair_sum[LoadSnooped]) - longint'(load_allowance_sum),
                             load_pair_count),
                   load_mean(load_pair_sum[LoadControl], load_pair_count),
                   load_pair_excess_worst, load_pair_over, load_pair_count));

    // Check the stimulus reached its aim, then the bounds
    check(load_full_cycles >= longint'(full_minimum), $sformatf(
          "every H2D request credit was in use in only %0d of %0d cycles", load_full_cycles,
          load_window_cycles));
    check(load_open_max >= LoadN, "the snoops were never all unanswered together");
    check(load_unflagged == 0, "a snoop of a held target was not seen as a conflict");
    check(load_conflict_count[LoadMshr] >= 1000, "too few snoops met a miss waiting for its GO");
    check(load_conflict_count[LoadEntry] >= 1000, "too few snoops met an eviction entry");
    check(snoop_measured >= 100, "too few snoops without conflict were measured");
    check(load_pair_count >= 500, "too few read hits were timed");
    check(load_conflict_worst[LoadMshr] <= MshrSnoopBound, $sformatf(
          "snoop meeting a miss waiting for its GO above %0d cycles", MshrSnoopBound));
    check(load_conflict_worst[LoadEntry] <= EntrySnoopBound, $sformatf(
          "snoop meeting an eviction entry above %0d cycles", EntrySnoopBound));
    check(snoop_worst <= SnoopLatencyTarget, "snoop latency without conflict above 24 cycles");
    check(load_pair_sum[LoadSnooped] <= load_pair_sum[LoadControl] + load_allowance_sum,
          "read hits in the snooped sets waited longer than the snoops of their sets allow");
  endtask

  function automatic bit load_test_exists(string name);
    case (name)
      "home_starve_ndr", "home_starve_drs", "home_hold_aw", "home_hold_ar", "perf_snoop_conflict":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic load_run_test(string name);
    case (name)
      "home_starve_ndr": test_home_starve("s2m_ndr");
      "home_starve_drs": test_home_starve("s2m_drs");
      "home_hold_aw": test_home_starve("mem_aw");
      "home_hold_ar": test_home_starve("mem_ar");
      "perf_snoop_conflict": test_perf_snoop_conflict();
      default: ;
    endcase
  endtask
`else
  function automatic bit load_test_exists(string name);
    return 1'b0;
  endfunction

  task automatic load_run_test(string name);
  endtask
`endif
