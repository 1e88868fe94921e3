// MSHR file unit test

module tb_au_mshr;

  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mem_pkg::mem_req_t;
  import au_mem_pkg::mem_rd_rsp_t;
  import au_mem_pkg::mem_client_tag_t;

`ifdef AU_TB_MSHR_TINY
  localparam au_cfg_t Cfg = '{
      NumWays: 4,
      NumSets: 64,
      NumPorts: 2,
      PortDataWidth: 256,
      NumMshrs: 8,
      MshrMerges: 3,
      NumEvicts: 4,
      EvictDmReserve: 1,
      NumBanks: 4,
      RobSlots: 32,
      WbufSlots: 16,
      ReplaySlots: 4,
      D2hReqLanes: 1,
      H2dRspLanes: 2,
      MemDataWidth: 256,
      H2dReqCredits: 8,
      H2dRspCredits: 8,
      H2dDataCredits: 8,
      M2sReqCredits: 8,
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

  localparam int unsigned Mshrs = Cfg.NumMshrs;
  localparam int unsigned Merges = Cfg.MshrMerges;
  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned Sets = Cfg.NumSets;
  localparam int unsigned Ports = Cfg.NumPorts;
  localparam int unsigned Lanes = Cfg.H2dRspLanes;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned HotSets = (Mshrs >= 32) ? 16 : 4;
  localparam int unsigned LinesPerSet = 2 * Ways;
  localparam int unsigned OpLimit = 3 * Mshrs;
  localparam int unsigned TrafficCycles = 12000;
  localparam int unsigned DrainCycles = 20000;
  localparam time ClockPeriod = 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClockPeriod / 2) clk = !clk;

  // Device under test
  line_addr_t               lookup_addr;
  mshr_lookup_t             lookup;
  logic                     alloc_valid;
  logic                     alloc_ready;
  mshr_alloc_t              alloc;
  logic                     merge_valid;
  logic                     snoop_valid;
  mshr_id_t                 snoop_id;
  line_addr_t               snoop_addr;
  mshr_id_t                 merge_id;
  mshr_op_t                 merge;
  logic                     merge_accept;
  logic                     req_valid;
  logic                     req_ready;
  d2h_req_t                 req;
  logic         [Lanes-1:0] go_valid;
  mshr_go_t     [Lanes-1:0] go;
  logic                     data_valid;
  logic                     data_ready;
  mshr_data_t               data;
  logic         [Mshrs-1:0] expect_go;
  logic         [Mshrs-1:0] expect_data;
  logic                     fill_valid;
  logic                     fill_ready;
  fill_req_t                fill;
  logic                     wbuf_read_valid;
  port_id_t                 wbuf_read_port;
  slot_t                    wbuf_read_slot;
  logic         [Ports-1:0] wbuf_read_ready;
  line_data_t   [Ports-1:0] wbuf_data;
  line_mask_t   [Ports-1:0] wbuf_mask;
  logic                     tag_write_valid;
  logic                     tag_write_ready;
  tag_write_t               tag_write;
  logic                     fill_next_valid;
  line_addr_t               fill_next_addr;
  logic                     fill_next_valid_q;
  line_addr_t               fill_next_addr_q;
  logic                     evict_merge_valid;
  evict_merge_t             evict_merge;
  logic                     write_done_valid;
  write_done_t              write_done;
  logic                     release_valid;
  line_addr_t               release_addr;
  logic                     err_valid;
  err_event_t               err;
  logic                     mem_req_valid;
  logic                     mem_req_ready;
  mem_req_t                 mem_req;
  logic                     mem_rsp_valid;
  logic                     mem_rsp_ready;
  mem_rd_rsp_t              mem_rsp;
  logic                     block_valid;
  line_addr_t               block_base;
  line_addr_t               block_mask;
  logic                     in_granule;

  au_mshr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lookup_addr_i      (lookup_addr),
      .lookup_o           (lookup),
      .alloc_valid_i      (alloc_valid),
      .alloc_ready_o      (alloc_ready),
      .alloc_i            (alloc),
      .merge_valid_i      (merge_valid),
      .merge_id_i         (merge_id),
      .merge_i            (merge),
      .snoop_valid_i      (snoop_valid),
      .snoop_id_i         (snoop_id),
      .snoop_addr_i       (snoop_addr),
      .merge_accept_o     (merge_accept),
      .req_valid_o        (req_valid),
      .req_ready_i        (req_ready),
      .req_o              (req),
      .go_valid_i         (go_valid),
      .go_i               (go),
      .data_valid_i       (data_valid),
      .data_ready_o       (data_ready),
      .data_i             (data),
      .expect_go_o        (expect_go),
      .expect_data_o      (expect_data),
      .fill_valid_o       (fill_valid),
      .fill_ready_i       (fill_ready),
      .fill_o             (fill),
      .wbuf_read_valid_o  (wbuf_read_valid),
      .wbuf_read_port_o   (wbuf_read_port),
      .wbuf_read_slot_o   (wbuf_read_slot),
      .wbuf_read_ready_i  (wbuf_read_ready),
      .wbuf_data_i        (wbuf_data),
      .wbuf_mask_i        (wbuf_mask),
      .tag_write_valid_o  (tag_write_valid),
      .tag_write_ready_i  (tag_write_ready),
      .tag_write_o        (tag_write),
      .fill_next_valid_o  (fill_next_valid),
      .fill_next_addr_o   (fill_next_addr),
      .evict_merge_valid_o(evict_merge_valid),
      .evict_merge_o      (evict_merge),
      .write_done_valid_o (write_done_valid),
      .write_done_o       (write_done),
      .release_valid_o    (release_valid),
      .release_addr_o     (release_addr),
      .mem_req_valid_o    (mem_req_valid),
      .mem_req_ready_i    (mem_req_ready),
      .mem_req_o          (mem_req),
      .mem_rsp_valid_i    (mem_rsp_valid),
      .mem_rsp_ready_o    (mem_rsp_ready),
      .mem_rsp_i          (mem_rsp),
      .block_valid_i      (block_valid),
      .block_base_i       (block_base),
      .block_mask_i       (block_mask),
      .in_granule_o       (in_granule),
      .err_valid_o        (err_valid),
      .err_o              (err)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // One accelerator operation
  class op_c;
    line_addr_t addr;
    bit         write;
    bit         full;
    bit         streaming;
    int         port;
    int         slot;
    line_data_t data;
    line_mask_t mask;
    bit         answered;
  endclass

  // What one MSHR must do for its line, from allocation to release
  class episode_c;
    line_addr_t addr;
    miss_kind_e kind;
    bit         has_way;
    int         way;
    bit         upgrade;
    bit         to_evict;
    int         evict;
    int         id                 = -1;
    op_c        ops           [$];
    int         next_op;
    miss_kind_e current_kind;
    int         requests;
    bit         requested;
    bit         go_seen;
    bit         go_error;
    bit         go_mismatch;
    bit         data_owed;
    longint     data_used_cycle    = -1;
    mesi_e      go_state;
    bit         data_seen;
    line_data_t data_value;
    bit         data_poison;
    bit         filled;
    bit         installed;
    bit         owned;
    bit         dirty;
    bit         value_known;
    line_data_t value;
    bit         poison;
    bit         resend_due;
    bit         closing;
    bit         snooped;
    bit         device;
    bit         mem_requested;
    longint     born;
    int         pending_done  [$];
  endclass

  // Memory read of a device-bias miss and its answer
  class mem_txn_c;
    int         id;
    longint     time_due;
    bit         error;
    bit         poison;
    line_data_t value;
  endclass

  // Host transaction: one request and its answers
  class host_txn_c;
    int         id;
    miss_kind_e kind;
    longint     go_time;
    longint     data_time;
    bit         go_sent;
    bit         data_needed;
    bit         go_error;
    bit         go_mismatch;
    mesi_e      state;
    line_data_t value;
    bit         poison;
  endclass

  // Testbench state
  longint cycle = 0;
  episode_c episodes[line_addr_t];
  episode_c by_id[int];
  op_c waiting_ops[$];
  op_c read_owner[int];
  op_c write_owner[int];
  int read_free[Ports][$];
  int write_free[Ports][$];
  int evict_free[$];
  line_data_t image[int];
  host_txn_c host_txns[$];
  bit traffic_on = 1'b0;
  int ops_created = 0;
  int ops_done = 0;
  int episodes_done = 0;
  int upgrades_seen = 0;
  int go_errors_sent = 0;
  int mismatches_sent = 0;
  int mismatches_with_data = 0;
  int mismatches_data_owed = 0;
  int protocol_due = 0;
  int cancel_due[$];
  int poisons_sent = 0;
  int merges_accepted = 0;
  int merges_refused = 0;
  int snoops_sent = 0;
  int alloc_refused = 0;
  int max_live = 0;
  mem_txn_c mem_txns[$];
  bit mem_driven;
  int device_episodes = 0;
  int device_reads = 0;
  int device_grants = 0;
  int device_errors = 0;
  int granule_checks = 0;
  int granule_hits = 0;
  logic [1:0] granule_history[$];

  // Pipeline model stages: S1 looks up, S2 holds the answer, S3 merges or allocates
  typedef struct {
    bit           valid;
    op_c          op;
    mshr_lookup_t answer;
    bit           allocating;
    episode_c     episode;
  } stage_t;

  stage_t stage1, stage2, stage3, stage4, stage5;
  bit tag_ready_draw;
  bit busy_valid[3];
  int busy_set[3];
  bit data_driven;
  host_txn_c data_txn;
  bit wbuf_pending[Ports];
  int wbuf_pending_slot[Ports];

  // Random line data
  function automatic line_data_t random_line();
    line_data_t value;
    for (int part = 0; part < LineBits / 32; part++) value[part*32+:32] = $urandom();
    return value;
  endfunction

  function automatic int set_of(line_addr_t addr);
    return int'(addr[SetBits-1:0]);
  endfunction

  function automatic int slot_key(int port, int slot);
    return port * 1024 + slot;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old_value, line_data_t new_value,
                                             line_mask_t mask);
    line_data_t result = old_value;
    for (int b = 0; b < LineBytes; b++) if (mask[b]) result[b*8+:8] = new_value[b*8+:8];
    return result;
  endfunction

  // Whether a set has an operation between S1 and S4 in the cycle of the pick
  function automatic bit set_busy(int set);
    return (stage1.valid && set_of(stage1.op.addr) == set) ||
        (stage2.valid && set_of(stage2.op.addr) == set) ||
        (stage3.valid && set_of(stage3.op.addr) == set) ||
        (stage4.valid && set_of(stage4.op.addr) == set) ||
        (stage5.valid && set_of(stage5.op.addr) == set);
  endfunction

  // Mirror S1 to S3 in plain variables for the tag write gate
  function automatic void mirror_stages();
    busy_valid[0] = stage1.valid;
    busy_valid[1] = stage2.valid;
    busy_valid[2] = stage3.valid;
    busy_set[0]   = stage1.valid ? set_of(stage1.op.addr) : -1;
    busy_set[1]   = stage2.valid ? set_of(stage2.op.addr) : -1;
    busy_set[2]   = stage3.valid ? set_of(stage3.op.addr) : -1;
  endfunction

  // Ways held by live entries in a set, from the reference
  function automatic way_mask_t reference_reserved(int set, output way_mask_t unsure);
    way_mask_t ways = '0;
    unsure = '0;
    foreach (episodes[addr]) begin
      if (episodes[addr].has_way && set_of(addr) == set) begin
        if (episodes[addr].closing) unsure[episodes[addr].way] = 1'b1;
        else ways[episodes[addr].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  // The tag pipeline takes a fill tag write only while its set is clear of S1 to S3
  always_comb begin
    tag_write_ready = tag_ready_draw;
    for (int i = 0; i < 3; i++) begin
      if (busy_valid[i] && busy_set[i] == int'(tag_write.addr[SetBits-1:0])) begin
        tag_write_ready = 1'b0;
      end
    end
  end

  // Make a new operation with its port slot and write data
  function automatic op_c new_op();
    op_c op;
    int  port;
    int  set;
    port = $urandom_range(0, Ports - 1);
    op = new;
    op.write = ($urandom_range(0, 99) < 40);
    if (op.write && write_free[port].size() == 0) return null;
    if (!op.write && read_free[port].size() == 0) return null;
    set = $urandom_range(0, HotSets - 1);
    op.addr = line_addr_t'((($urandom_range(0, LinesPerSet - 1) + 1) << SetBits) | set);
    op.full = op.write && ($urandom_range(0, 99) < 30);
    op.streaming = ($urandom_range(0, 99) < 15);
    op.port = port;
    if (op.write) begin
      op.slot = write_free[port].pop_front();
      op.data = random_line();
      op.mask = op.full ? '1 : line_mask_t'({$urandom(), $urandom()});
      if (!op.full && op.mask == '1) op.mask[0] = 1'b0;
      write_owner[slot_key(port, op.slot)] = op;
    end else begin
      op.slot = read_free[port].pop_front();
      read_owner[slot_key(port, op.slot)] = op;
    end
    ops_created++;
    return op;
  endfunction

  // Retire an answered operation and free its slot
  function automatic void retire(op_c op);
    check(!op.answered, $sformatf("operation of port %0d slot %0d answered twice", op.port, op.slot
          ));
    op.answered = 1'b1;
    ops_done++;
    if (op.write) begin
      write_owner.delete(slot_key(op.port, op.slot));
      write_free[op.port].push_back(op.slot);
    end else begin
      read_owner.delete(slot_key(op.port, op.slot));
      read_free[op.port].push_back(op.slot);
    end
  endfunction

  function automatic bit ready_to_run(episode_c e);
    return e.go_seen && (e.go_error || e.filled || !needs_data(e.current_kind));
  endfunction

  function automatic bit needs_data(miss_kind_e kind);
    return kind != MissRdOwnNoData;
  endfunction

  // Granted states that answer each request
  function automatic bit grant_fits(miss_kind_e kind, mesi_e state);
    case (kind)
      MissRdShared: return state inside {StateS, StateE};
      MissRdCurr: return state == StateI;
      default: return state inside {StateE, StateM};
    endcase
  endfunction

  // Forget everything the device held, as a core reset does
  function automatic void clear_state();
    episodes.delete();
    by_id.delete();
    waiting_ops.delete();
    read_owner.delete();
    write_owner.delete();
    host_txns.delete();
    evict_free.delete();
    cancel_due.delete();
    for (int p = 0; p < Ports; p++) begin
      read_free[p].delete();
      write_free[p].delete();
      for (int s = 0; s < Cfg.RobSlots; s++) read_free[p].push_back(s);
      for (int s = 0; s < Cfg.WbufSlots; s++) write_free[p].push_back(s);
      wbuf_pending[p] = 1'b0;
    end
    for (int e = 0; e < Cfg.NumEvicts; e++) evict_free.push_back(e);
    stage1.valid = 1'b0;
    stage2.valid = 1'b0;
    stage3.valid = 1'b0;
    stage4.valid = 1'b0;
    stage5.valid = 1'b0;
    mirror_stages();
    data_driven  = 1'b0;
    protocol_due = 0;
    mem_txns.delete();
    mem_driven = 1'b0;
    granule_history.delete();
  endfunction

  // A device-bias full-line write is granted inside the MSHR file with no
  // message, so the reference takes the grant at its first visible effect
  function automatic void settle_device_grant(episode_c e);
    if (e == null || !e.device || e.go_seen || e.current_kind != MissRdOwnNoData) return;
    e.go_seen = 1'b1;
    e.go_state = StateE;
    e.owned = 1'b1;
    device_grants++;
  endfunction

  // Check the lookup answer against the reference before this edge's events
  function automatic void check_lookup(line_addr_t addr, mshr_lookup_t answer);
    episode_c  e;
    way_mask_t unsure;
    way_mask_t expected;
    bit        releasing;
    releasing = release_valid && release_addr == addr;
    expected  = reference_reserved(set_of(addr), unsure);
    if (release_valid && episodes.exists(
            release_addr
        ) && set_of(
            release_addr
        ) == set_of(
            addr
        ) && episodes[release_addr].has_way) begin
      unsure[episodes[release_addr].way] = 1'b1;
    end
    check((answer.reserved_ways & ~unsure) == (expected & ~unsure), $sformatf(
          "reserved ways %h, expected %h for set %0d", answer.reserved_ways, expected, set_of(addr)
          ));
    if (!episodes.exists(addr)) begin
      check(!answer.hit, $sformatf("lookup of line %h hits without an MSHR", addr));
      return;
    end
    e = episodes[addr];
    if (e.closing || releasing) return;
    check(answer.hit, $sformatf("lookup of line %h misses its MSHR", addr));
    if (!answer.hit) return;
    if (e.id < 0) e.id = int'(answer.id);
    check(int'(answer.id) == e.id, $sformatf(
          "lookup of line %h gives id %0d, expected %0d", addr, answer.id, e.id));
    check(answer.no_way == !e.has_way, $sformatf("lookup of line %h: no_way wrong", addr));
    if (answer.has_go) settle_device_grant(e);
    check(answer.has_go == e.go_seen, $sformatf(
          "lookup of line %h: has_go %0b, expected %0b", addr, answer.has_go, e.go_seen));
    if (answer.can_merge) begin
      check(e.has_way && e.ops.size() < Merges + 1 && !e.go_error, $sformatf(
            "lookup of line %h offers a merge it must refuse", addr));
    end
    if (e.has_way && e.ops.size() < Merges + 1 && !e.go_seen && !e.go_error) begin
      check(answer.can_merge, $sformatf("lookup of line %h refuses a merge before its GO", addr));
    end
  endfunction

  // Check every expect bit against the reference
  function automatic void check_expect();
    for (int id = 0; id < Mshrs; id++) begin
      bit want_go = 1'b0;
      bit want_data = 1'b0;
      if (by_id.exists(id)) begin
        episode_c e = by_id[id];
        want_go   = e.requested && !e.go_seen;
        want_data = e.requested && !e.data_seen && (!e.go_error || e.data_owed) &&
            needs_data(e.current_kind);
      end
      check(expect_go[id] == want_go, $sformatf("expect_go[%0d] is %0b", id, expect_go[id]));
      check(expect_data[id] == want_data, $sformatf("expect_data[%0d] is %0b", id, expect_data[id]
            ));
    end
  endfunction

  // The next unanswered operation of an episode
  function automatic op_c next_op(episode_c e);
    if (e.next_op < e.ops.size()) return e.ops[e.next_op];
    return null;
  endfunction

  function automatic episode_c episode_of(line_addr_t addr, string what);
    if (!episodes.exists(addr)) begin
      check(1'b0, $sformatf("%s for line %h, which has no MSHR", what, addr));
      return null;
    end
    return episodes[addr];
  endfunction

  // One fill-path request against what the episode must do next
  function automatic void check_fill(fill_req_t request);
    episode_c e;
    op_c      op;
    e = episode_of(request.addr, "fill request");
    if (e == null) return;
    settle_device_grant(e);
    check(!e.closing, $sformatf("fill request after the final tag write of line %h", e.addr));
    op = next_op(e);
    case (request.kind)
      FillLine: begin
        check(e.has_way && e.data_seen && !e.filled && !e.go_error,
              $sformatf("FillLine of line %h not due", e.addr));
        check(int'(request.way) == e.way, $sformatf(
              "FillLine of line %h to way %0d", e.addr, request.way));
        check(request.data == e.data_value && request.poison == e.data_poison, $sformatf(
              "FillLine of line %h carries the wrong data", e.addr));
        e.filled = 1'b1;
        e.data_used_cycle = cycle;
        e.value = e.data_value;
        e.value_known = 1'b1;
        e.poison = e.data_poison;
        image[set_of(e.addr)*Ways+e.way] = request.data;
        if (e.next_op == 0 && !e.ops[0].write) begin
          check(
              request.forward && int'(request.port) == e.ops[0].port &&
                    int'(request.slot) == e.ops[0].slot,
              $sformatf("FillLine of line %h does not forward to the primary read", e.addr));
          e.next_op = 1;
          retire(e.ops[0]);
        end else begin
          check(!request.forward, $sformatf("FillLine of line %h forwards", e.addr));
        end
      end
      FillForward: begin
        if (e.go_error && op != null) begin
          check(ready_to_run(e
                ) && !op.write && int'(request.port) == op.port && int'(request.slot) == op.slot &&
                    request.error,
                $sformatf("error answer of line %h out of order", e.addr));
          e.next_op++;
          retire(op);
        end else begin
          check(
              !e.has_way && !e.to_evict && e.data_seen && !e.filled && op != null &&
                    !op.write && e.next_op == 0,
              $sformatf("FillForward of line %h not due", e.addr));
          if (op == null) return;
          check(
              int'(request.port) == op.port && int'(request.slot) == op.slot &&
                    request.data == e.data_value && request.error == e.data_poison,
              $sformatf("FillForward of line %h carries the wrong data or slot", e.addr));
          e.filled  = 1'b1;
          e.data_used_cycle = cycle;
          e.next_op = 1;
          retire(op);
        end
      end
      FillRead: begin
        check(op != null && !op.write && ready_to_run(e) && !e.go_error && e.has_way, $sformatf(
              "FillRead of line %h not due", e.addr));
        if (op == null) return;
        check(
            int'(request.port) == op.port && int'(request.slot) == op.slot &&
                  int'(request.way) == e.way,
            $sformatf("FillRead of line %h: wrong slot or way", e.addr));
        check(request.poison == e.poison, $sformatf(
              "FillRead of line %h: poison %0b", e.addr, request.poison));
        check(!e.value_known || image[set_of(e.addr)*Ways+e.way] == e.value, $sformatf(
              "FillRead of line %h would return the wrong data", e.addr));
        e.next_op++;
        retire(op);
      end
      default: begin
        check(op != null && op.write && ready_to_run(e) && !e.go_error && e.owned, $sformatf(
              "FillWrite of line %h not due", e.addr));
        if (op == null) return;
        check(int'(request.way) == e.way && request.mask == op.mask && merge_bytes(
              '0, request.data, request.mask) == merge_bytes('0, op.data, op.mask), $sformatf(
              "FillWrite of line %h: wrong way, data or mask", e.addr));
        image[set_of(e.addr)*Ways+e.way] =
            merge_bytes(image[set_of(e.addr)*Ways+e.way], request.data, request.mask);
        e.value = merge_bytes(e.value, op.data, op.mask);
        if (op.full) begin
          e.value_known = 1'b1;
          e.poison = 1'b0;
        end
        e.dirty = 1'b1;
        e.pending_done.push_back(slot_key(op.port, op.slot));
        e.next_op++;
      end
    endcase
  endfunction

  // A write completion: after its FillWrite, or as an answer of an error or a write-out
  function automatic void check_write_done(write_done_t done);
    op_c      op;
    episode_c e;
    int       key;
    key = slot_key(int'(done.port), int'(done.slot));
    if (!write_owner.exists(key)) begin
      check(1'b0, $sformatf("write_done for idle slot %0d of port %0d", done.slot, done.port));
      return;
    end
    op = write_owner[key];
    e  = episode_of(op.addr, "write_done");
    if (e == null) return;
    settle_device_grant(e);
    foreach (e.pending_done[i]) begin
      if (e.pending_done[i] == key) begin
        check(!done.error, $sformatf("write of line %h answered with an error", e.addr));
        e.pending_done.delete(i);
        retire(op);
        return;
      end
    end
    check(next_op(e) == op && ready_to_run(e) && (e.go_error || e.to_evict), $sformatf(
          "write_done of line %h not due", e.addr));
    check(done.error == e.go_error, $sformatf("write_done of line %h: error %0b", e.addr, done.error
          ));
    e.next_op++;
    retire(op);
  endfunction

  // A tag write: the upgrade step writes S, the final one the granted state
  function automatic void check_tag_write(tag_write_t write);
    episode_c e;
    op_c      op;
    e = episode_of(write.addr, "tag write");
    if (e == null) return;
    settle_device_grant(e);
    op = next_op(e);
    check(e.has_way && int'(write.way) == e.way && ready_to_run(e) && !e.closing, $sformatf(
          "tag write of line %h not due", e.addr));
    if (!e.go_error && op != null && op.write && !e.owned) begin
      check(write.state == StateS && write.poison == e.poison, $sformatf(
            "upgrade step of line %h writes state %0d poison %0b", e.addr, write.state, write.poison
            ));
      e.installed = 1'b1;
      e.snooped = 1'b0;
      e.resend_due = 1'b1;
      e.current_kind = op.full ? MissRdOwnNoData : MissRdOwn;
      e.requested = 1'b0;
      e.go_seen = 1'b0;
      e.data_seen = 1'b0;
      e.filled = 1'b0;
      upgrades_seen++;
      return;
    end
    check(op == null, $sformatf(
          "final tag write of line %h with %0d operations unanswered",
          e.addr,
          e.ops.size() - e.next_op
          ));
    // A failed miss writes its way invalid
    if (e.go_error) begin
      check(!e.installed && write.state == StateI, $sformatf(
            "tag write of line %h after GO-Err", e.addr));
    end else begin
      check(write.state == (e.dirty ? StateM : e.go_state) && write.poison == e.poison, $sformatf(
            "final tag write of line %h: state %0d poison %0b, expected %0d %0b",
            e.addr,
            write.state,
            write.poison,
            e.dirty ? StateM : e.go_state,
            e.poison
            ));
      check(!e.value_known || image[set_of(e.addr)*Ways+e.way] == e.value, $sformatf(
            "line %h holds the wrong data at its final tag write", e.addr));
    end
    e.closing = 1'b1;
  endfunction

  // Release ends the episode
  function automatic void check_release(line_addr_t addr);
    episode_c e;
    e = episode_of(addr, "release");
    if (e == null) return;
    settle_device_grant(e);
    check(next_op(e) == null && e.pending_done.size() == 0, $sformatf(
          "release of line %h with work left", addr));
    if (e.has_way && !(e.go_error && e.installed)) begin
      check(e.closing, $sformatf("release of line %h before its tag write", addr));
    end
    check(e.go_seen, $sformatf("release of line %h before its GO", addr));
    // A failed write-out frees its eviction entry only once the cancel arrives
    if (e.to_evict && e.go_error) cancel_due.push_back(e.evict);
    else if (e.to_evict) evict_free.push_back(e.evict);
    if (e.go_mismatch) protocol_due++;
    episodes.delete(addr);
    if (e.id >= 0) by_id.delete(e.id);
    episodes_done++;
  endfunction

  // A request on the D2H lane
  function automatic void check_request(d2h_req_t request);
    episode_c  e;
    host_txn_c txn;
    int        id;
    e = episode_of(request.addr, "request");
    if (e == null) return;
    id = int'(request.cqid[CqidIndexWidth-1:0]);
    check(request.cqid[CqidWidth-1-:2] == CqidMshr, "request CQID class is not MSHR");
    check(!e.device, $sformatf("D2H request for device-bias line %h", e.addr));
    if (e.id < 0) e.id = id;
    check(id == e.id, $sformatf("request of line %h uses id %0d, expected %0d", e.addr, id, e.id));
    check(!e.requested && (e.resend_due || e.requests == 0), $sformatf(
          "request of line %h not due", e.addr));
    case (e.current_kind)
      MissRdShared: check(request.opcode == D2hRdShared, "request is not RdShared");
      MissRdOwn: check(request.opcode == D2hRdOwn, "request is not RdOwn");
      MissRdOwnNoData: check(request.opcode == D2hRdOwnNoData, "request is not RdOwnNoData");
      default: check(request.opcode == D2hRdCurr, "request is not RdCurr");
    endcase
    by_id[id]   = e;
    e.requested = 1'b1;
    e.requests++;
    e.resend_due = 1'b0;

    // Draw the host's answer
    txn = new;
    txn.id = id;
    txn.kind = e.current_kind;
    txn.go_time = cycle + $urandom_range(2, 3 * Mshrs);
    txn.data_time = cycle + $urandom_range(2, 3 * Mshrs);
    txn.go_error = ($urandom_range(0, 99) < 6);
    txn.data_needed = needs_data(txn.kind) && !txn.go_error;
    txn.value = random_line();
    txn.poison = ($urandom_range(0, 99) < 8);
    case (txn.kind)
      MissRdShared: txn.state = $urandom_range(0, 1) ? StateS : StateE;
      MissRdCurr: txn.state = StateI;
      default: txn.state = $urandom_range(0, 1) ? StateM : StateE;
    endcase
    // A GO whose state does not fit the request, sent with the request's data
    txn.go_mismatch = !txn.go_error && needs_data(txn.kind) && ($urandom_range(0, 99) < 4);
    if (txn.go_mismatch) begin
      txn.state = (txn.kind == MissRdShared) ? StateI : StateS;
      mismatches_sent++;
    end
    if (txn.go_error) go_errors_sent++;
    if (txn.data_needed && txn.poison) poisons_sent++;
    host_txns.push_back(txn);
  endfunction

  // Choose an unreserved way for an allocation, or -1
  function automatic int pick_way(int set);
    way_mask_t unsure;
    way_mask_t taken;
    int        free_ways[$];
    taken = reference_reserved(set, unsure) | unsure;
    for (int w = 0; w < Ways; w++) if (!taken[w]) free_ways.push_back(w);
    if (free_ways.size() == 0) return -1;
    return free_ways[$urandom_range(0, free_ways.size()-1)];
  endfunction

  // Drive the S3 action of the operation that leaves S2
  function automatic void drive_stage3(ref stage_t s);
    op_c      op;
    episode_c e;
    int       way;
    op = s.op;
    // A snoop that finds the MSHR holding its GO closes it to merges
    if (s.answer.hit && s.answer.has_go && $urandom_range(
            0, 3
        ) == 0 && !(episodes.exists(
            op.addr
        ) && episodes[op.addr].device)) begin
      snoop_valid <= 1'b1;
      snoop_id <= s.answer.id;
      snoop_addr <= op.addr;
      if (episodes.exists(op.addr)) begin
        episodes[op.addr].snooped = 1'b1;
        snoops_sent++;
      end
      waiting_ops.push_back(op);
      s.valid = 1'b0;
      return;
    end
    if (s.answer.hit) begin
      if (s.answer.can_merge && !s.answer.no_way) begin
        merge_valid <= 1'b1;
        merge_id <= s.answer.id;
        merge.write <= op.write;
        merge.full <= op.full;
        merge.port <= port_id_t'(op.port);
        merge.slot <= slot_t'(op.slot);
      end else begin
        waiting_ops.push_back(op);
        s.valid = 1'b0;
      end
      return;
    end
    e = new;
    e.addr = op.addr;
    e.has_way = 1'b1;
    e.to_evict = 1'b0;
    if (op.streaming && !(op.write && op.full)) begin
      e.has_way = 1'b0;
      e.kind = op.write ? MissRdOwn : MissRdCurr;
      e.to_evict = op.write;
      if (op.write) begin
        if (evict_free.size() == 0) begin
          waiting_ops.push_back(op);
          s.valid = 1'b0;
          return;
        end
        e.evict = evict_free.pop_front();
      end
    end else if (op.write) begin
      e.kind = op.full ? MissRdOwnNoData : MissRdOwn;
      e.upgrade = ($urandom_range(0, 99) < 20);
    end else begin
      e.kind = MissRdShared;
    end
    if (e.has_way) begin
      way = pick_way(set_of(op.addr));
      if (way < 0) begin
        waiting_ops.push_back(op);
        s.valid = 1'b0;
        return;
      end
      e.way = way;
    end
    e.device = !e.upgrade && !e.to_evict && ($urandom_range(0, 99) < 30);
    e.ops.push_back(op);
    e.current_kind = e.kind;
    e.installed = e.upgrade;
    if (e.upgrade) begin
      e.go_state = StateS;
      e.value = random_line();
      e.value_known = 1'b1;
      image[set_of(op.addr)*Ways+e.way] = e.value;
    end
    alloc_valid <= 1'b1;
    alloc.addr <= op.addr;
    alloc.kind <= e.kind;
    alloc.has_way <= e.has_way;
    alloc.way <= way_t'(e.has_way ? e.way : 0);
    alloc.upgrade <= e.upgrade;
    alloc.to_evict <= e.to_evict;
    alloc.device <= e.device;
    alloc.evict <= evict_id_t'(e.to_evict ? e.evict : 0);
    alloc.op.write <= op.write;
    alloc.op.full <= op.full;
    alloc.op.port <= port_id_t'(op.port);
    alloc.op.slot <= slot_t'(op.slot);
    s.allocating = 1'b1;
    s.episode = e;
  endfunction

  // Settle the S3 action at the edge that ends it
  function automatic void finish_stage3(ref stage_t s);
    if (!s.valid) return;
    if (s.allocating) begin
      if (alloc_ready) begin
        episodes[s.op.addr] = s.episode;
        s.episode.born = cycle;
        if (s.episode.device) device_episodes++;
        if (episodes.size() > max_live) max_live = episodes.size();
      end else begin
        alloc_refused++;
        if (s.episode.to_evict) evict_free.push_back(s.episode.evict);
        waiting_ops.push_back(s.op);
      end
      return;
    end
    if (!episodes.exists(s.op.addr)) begin
      check(!merge_accept, $sformatf("merge into line %h accepted after its release", s.op.addr));
      waiting_ops.push_back(s.op);
      return;
    end
    begin
      episode_c e = episodes[s.op.addr];
      bit early = e.has_way && e.ops.size() < Merges + 1 && !e.go_seen && !e.go_error;
      if (merge_accept) begin
        check(e.has_way && e.ops.size() < Merges + 1 && !e.go_error && !e.closing, $sformatf(
              "merge into line %h accepted while it must be refused", s.op.addr));
        check(!e.snooped, $sformatf("merge into line %h accepted while a snoop waits", s.op.addr));
        e.ops.push_back(s.op);
        merges_accepted++;
      end else begin
        check(!early, $sformatf("merge into line %h refused before its GO", s.op.addr));
        merges_refused++;
        waiting_ops.push_back(s.op);
      end
    end
  endfunction

  // Pick a waiting operation whose set is free, or make a new one
  function automatic op_c pick_op();
    op_c op;
    // Retry waiting operations in half of the picks, new ones in the other half
    for (
        int tries = 0;
        tries < 4 && waiting_ops.size() > 0 && (!traffic_on || $urandom_range(0, 1) == 0);
        tries++
    ) begin
      int index = $urandom_range(0, waiting_ops.size() - 1);
      op = waiting_ops[index];
      if (!set_busy(
              set_of(op.addr)
          ) && !(tag_write_valid && set_of(
              tag_write.addr
          ) == set_of(
              op.addr
          ))) begin
        waiting_ops.delete(index);
        return op;
      end
    end
    if (!traffic_on || ops_created - ops_done >= OpLimit) return null;
    op = new_op();
    if (op == null) return null;
    if (set_busy(
            set_of(op.addr)
        ) || (tag_write_valid && set_of(
            tag_write.addr
        ) == set_of(
            op.addr
        ))) begin
      waiting_ops.push_back(op);
      return null;
    end
    return op;
  endfunction

  // Models of the pipeline, host, fill path and write buffers
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      merge_valid <= 1'b0;
      snoop_valid <= 1'b0;
      go_valid <= '0;
      data_valid <= 1'b0;
      fill_ready <= 1'b0;
      req_ready <= 1'b0;
      wbuf_read_ready <= '0;
      tag_ready_draw <= 1'b0;
      lookup_addr <= '0;
      mem_req_ready <= 1'b0;
      mem_rsp_valid <= 1'b0;
      block_valid <= 1'b0;
      fill_next_valid_q <= 1'b0;
      fill_next_addr_q <= '0;
    end else begin
      cycle++;

      // Check the lookup and the expect bits as they stood before this edge
      if (stage1.valid) begin
        check_lookup(stage1.op.addr, lookup);
        stage1.answer = lookup;
      end
      check_expect();

      // Settle S3 on the state the merge decision saw
      finish_stage3(stage3);

      // The arbiter's copy of the pending fill, loaded from the next value, must match the write
      check(tag_write_valid == fill_next_valid_q && (!tag_write_valid || tag_write.addr == fill_next_addr_q),
            $sformatf("tag write valid %0b line %h, announced valid %0b line %h", tag_write_valid,
                      tag_write.addr, fill_next_valid_q, fill_next_addr_q));
      fill_next_valid_q <= fill_next_valid;
      fill_next_addr_q <= fill_next_addr;

      // Releases first, then tag writes, so that a release cannot pass its tag write
      if (release_valid) check_release(release_addr);
      if (tag_write_valid && tag_write_ready) check_tag_write(tag_write);
      if (fill_valid && fill_ready) check_fill(fill);
      if (write_done_valid) check_write_done(write_done);
      if (evict_merge_valid && evict_merge.cancel) begin
        check(cancel_due.size() > 0 && cancel_due[0] == int'(evict_merge.id), $sformatf(
              "cancel to eviction entry %0d not due", evict_merge.id));
        if (cancel_due.size() > 0) evict_free.push_back(cancel_due.pop_front());
      end else if (evict_merge_valid) begin
        automatic episode_c e = null;
        foreach (episodes[addr]) begin
          if (episodes[addr].to_evict && episodes[addr].evict == int'(evict_merge.id)) begin
            e = episodes[addr];
          end
        end
        check(e != null && e.data_seen && !e.filled && !e.go_error, $sformatf(
              "evict_merge to entry %0d not due", evict_merge.id));
        if (e != null) begin
          check(evict_merge.data == e.data_value && evict_merge.poison == e.data_poison, $sformatf(
                "evict_merge of line %h carries the wrong data", e.addr));
          e.filled = 1'b1;
        end
      end
      if (err_valid) begin
        check(err.cls inside {ErrGoError, ErrPoisonedFill, ErrProtocol}, $sformatf(
              "unexpected error class %0d", err.cls));
        if (err.cls == ErrProtocol) begin
          check(protocol_due > 0, "protocol error logged for no GO that failed to fit");
          protocol_due--;
        end
      end

      // Host answers consumed at this edge
      for (int lane = 0; lane < Lanes; lane++) begin
        if (go_valid[lane]) begin
          automatic int id = int'(go[lane].id);
          check(expect_go[id], $sformatf("GO to entry %0d, which does not expect one", id));
          if (by_id.exists(id)) begin
            automatic episode_c e = by_id[id];
            e.go_seen = 1'b1;
            e.go_mismatch = (go[lane].kind == GoGrant) &&
                !grant_fits(e.current_kind, go[lane].state);
            e.go_error = (go[lane].kind == GoError) || e.go_mismatch;
            // No data of a failed entry reaches the fill path, so a failed
            // GO never meets its data held there, and data that leaves the
            // FIFO in the GO's own cycle is dropped
            check(!(e.go_error && fill_held && fill_last.addr == e.addr &&
                    fill_last.kind inside {FillLine, FillForward}), $sformatf(
                  "failed GO of line %h met its data held on the fill path", e.addr));
            // Data offered and not taken at a failed GO stays expected until taken
            e.data_owed = e.go_error && data_valid && !data_ready && int'(data.id) == id;
            check(!(e.go_error && e.data_used_cycle == cycle), $sformatf(
                  "data of line %h used in the cycle of its failed GO", e.addr));
            e.go_state = go[lane].state;
            e.owned = !e.go_error && (go[lane].state inside {StateE, StateM});
          end
        end
      end
      if (data_valid && data_ready) begin
        automatic int id = int'(data.id);
        check(expect_data[id], $sformatf("data to entry %0d, which does not expect it", id));
        if (by_id.exists(id)) begin
          automatic episode_c e = by_id[id];
          e.data_seen   = 1'b1;
          e.data_value  = data.data;
          e.data_poison = data.poison;
        end
        data_driven = 1'b0;
      end

      // A failed GO with its data on the bus: the data is taken with it, or
      // stays offered, since the entry still expects it
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic int id = int'(go[lane].id);
        if (go_valid[lane] && by_id.exists(id) && by_id[id].go_mismatch && data_valid &&
            data.id == go[lane].id) begin
          if (data_ready) mismatches_with_data++;
          else mismatches_data_owed++;
        end
      end
      if (req_valid && req_ready) check_request(req);

      // Memory reads of device-bias misses, and their answers
      if (mem_req_valid && mem_req_ready) begin
        automatic episode_c e = episode_of(mem_req.addr, "memory read");
        automatic int id = int'(mem_req.tag);
        if (e != null) begin
          check(e.device && !e.mem_requested && !mem_req.write && needs_data(e.current_kind),
                $sformatf("memory read of line %h not due", e.addr));
          if (e.id < 0) e.id = id;
          check(id == e.id, $sformatf("memory read of line %h uses tag %0d", e.addr, id));
          by_id[id] = e;
          e.mem_requested = 1'b1;
          begin
            automatic mem_txn_c txn = new;
            txn.id = id;
            txn.time_due = cycle + $urandom_range(2, 2 * Mshrs);
            txn.error = ($urandom_range(0, 99) < 4);
            txn.poison = ($urandom_range(0, 99) < 4);
            txn.value = random_line();
            mem_txns.push_back(txn);
            device_reads++;
            if (txn.error || txn.poison) device_errors++;
          end
        end
      end
      if (mem_rsp_valid && mem_rsp_ready) begin
        automatic int id = int'(mem_rsp.tag);
        check(by_id.exists(id
              ) && by_id[id].device && by_id[id].mem_requested && !by_id[id].data_seen, $sformatf(
              "memory data to entry %0d not due", id));
        if (by_id.exists(id)) begin
          automatic episode_c e = by_id[id];
          e.go_seen = 1'b1;
          e.go_state = (e.current_kind == MissRdCurr) ? StateI : StateE;
          e.owned = (e.current_kind != MissRdCurr);
          e.data_seen = 1'b1;
          e.data_value = mem_rsp.data;
          e.data_poison = mem_rsp.error || mem_rsp.poison;
        end
        mem_driven = 1'b0;
      end
      if (!mem_driven) begin
        mem_rsp_valid <= 1'b0;
        for (int i = 0; i < mem_txns.size(); i++) begin
          if (!mem_driven && mem_txns[i].time_due <= cycle && $urandom_range(0, 2) != 0) begin
            mem_rsp_valid <= 1'b1;
            mem_rsp.client <= '0;
            mem_rsp.tag <= mem_client_tag_t'(mem_txns[i].id);
            mem_rsp.error <= mem_txns[i].error;
            mem_rsp.poison <= mem_txns[i].poison;
            mem_rsp.data <= mem_txns[i].value;
            mem_txns.delete(i);
            mem_driven = 1'b1;
          end
        end
      end

      // Granule check. An entry counts as held from two cycles after its
      // allocation until its final tag write, and as free once released.
      begin
        automatic bit sure = 1'b0;
        automatic bit maybe = 1'b0;
        foreach (episodes[addr]) begin
          if (block_valid && ((addr & block_mask) == block_base)) begin
            maybe = 1'b1;
            if (episodes[addr].born + 2 <= cycle && !episodes[addr].closing) sure = 1'b1;
          end
        end
        granule_history.push_back(sure ? 2'd2 : (maybe ? 2'd1 : 2'd0));
        if (granule_history.size() > 4) void'(granule_history.pop_front());
        if (granule_history.size() == 4 && (granule_history.min() == granule_history.max())
            && granule_history[0] != 2'd1) begin
          automatic bit held = (granule_history[0] == 2'd2);
          check(in_granule == held, $sformatf(
                "in_granule is %0b for base %h mask %h, expected %0b",
                in_granule, block_base, block_mask, held));
          granule_checks++;
          if (held) granule_hits++;
        end
      end
      if (cycle % 97 == 0) begin
        automatic int shift = $urandom_range(SetBits - 2, SetBits + 3);
        automatic line_addr_t pick = line_addr_t'({$urandom(), $urandom()});
        foreach (episodes[addr]) if ($urandom_range(0, 3) == 0) pick = addr;
        block_valid <= ($urandom_range(0, 99) < 75);
        block_mask  <= line_addr_t'('1) << shift;
        block_base  <= pick & (line_addr_t'('1) << shift);
        granule_history.delete();
      end

      // Write buffer reads taken at this edge answer in the next cycle
      for (int p = 0; p < Ports; p++) begin
        wbuf_data[p] <= random_line();
        wbuf_mask[p] <= line_mask_t'({$urandom(), $urandom()});
        if (wbuf_read_valid && wbuf_read_ready[p] && int'(wbuf_read_port) == p) begin
          automatic int key = slot_key(p, int'(wbuf_read_slot));
          check(write_owner.exists(key), $sformatf(
                "write buffer read of idle slot %0d", wbuf_read_slot));
          if (write_owner.exists(key)) begin
            wbuf_data[p] <= write_owner[key].data;
            wbuf_mask[p] <= write_owner[key].mask;
          end
        end
      end

      // Pipeline: advance; the merge target is noise while its valid is low
      alloc_valid <= 1'b0;
      merge_valid <= 1'b0;
      merge_id <= mshr_id_t'($urandom_range(0, Cfg.NumMshrs - 1));
      snoop_valid <= 1'b0;
      snoop_id <= mshr_id_t'($urandom_range(0, Cfg.NumMshrs - 1));
      snoop_addr <= line_addr_t'({$urandom, $urandom});
      // S0 picked in the cycle that just ended, so it saw the operation leaving S4
      stage5 = stage4;
      stage4 = stage3;
      stage3 = stage2;
      stage2 = stage1;
      stage1.valid = 1'b0;
      if (stage3.valid) begin
        stage3.allocating = 1'b0;
        drive_stage3(stage3);
      end
      begin
        automatic op_c op = pick_op();
        if (op != null) begin
          stage1.valid = 1'b1;
          stage1.op = op;
          lookup_addr <= op.addr;
        end else begin
          lookup_addr <= line_addr_t'({$urandom(), $urandom()});
        end
      end
      mirror_stages();

      // Host: one data message and up to one GO per lane. A mismatched GO
      // can go out in the cycle its data is first driven.
      begin
        automatic int driven_id = data_driven ? int'(data.id) : -1;
        if (!data_driven) begin
          data_valid <= 1'b0;
          foreach (host_txns[i]) begin
            if (!data_driven && host_txns[i].data_needed && host_txns[i].data_time <= cycle) begin
              data_valid <= 1'b1;
              data.id <= mshr_id_t'(host_txns[i].id);
              data.data <= host_txns[i].value;
              data.poison <= host_txns[i].poison;
              host_txns[i].data_needed = 1'b0;
              data_driven = 1'b1;
              driven_id = host_txns[i].id;
            end
          end
        end
        go_valid <= '0;
        begin
          automatic int lane = 0;
          for (int i = 0; i < host_txns.size() && lane < Lanes; i++) begin
            automatic host_txn_c txn = host_txns[i];
            // A mismatched GO goes out with its data, or after the data was taken
            automatic bit with_data = driven_id == txn.id;
            if (!txn.go_sent && txn.go_time <= cycle && $urandom_range(0, 3) != 0 &&
                (!txn.go_mismatch || with_data || !txn.data_needed)) begin
              go_valid[lane] <= 1'b1;
              go[lane].id <= mshr_id_t'(txn.id);
              go[lane].kind <= txn.go_error ? GoError : GoGrant;
              go[lane].state <= txn.state;
              txn.go_sent = 1'b1;
              lane++;
            end
          end
        end
      end
      for (int i = host_txns.size() - 1; i >= 0; i--) begin
        if (host_txns[i].go_sent && !host_txns[i].data_needed) host_txns.delete(i);
      end

      // Backpressure
      fill_ready <= ($urandom_range(0, 99) < 75);
      req_ready <= ($urandom_range(0, 99) < 80);
      tag_ready_draw <= ($urandom_range(0, 99) < 70);
      mem_req_ready <= ($urandom_range(0, 99) < 70);
      for (int p = 0; p < Ports; p++) wbuf_read_ready[p] <= ($urandom_range(0, 99) < 75);
    end
  end

  // Coverage of the close race: S3 merges into an entry in the cycle the
  // runner answers what was its last operation
  int close_races = 0;
  always @(posedge clk) begin
    if (rst_n && dut.merge_fire && dut.run_event.valid && dut.run_event.requeue &&
        dut.run_event_index == dut.merge_index &&
        (dut.run_event.answered ? dut.run_event.next : dut.u_runner.b_next_q) >
        dut.entry_q[dut.merge_index].merges) begin
      close_races++;
    end
  end

  // Coverage of data meeting a failed GO: data that leaves the data FIFO in
  // the GO's cycle, and data offered to a fill path that is not ready
  int go_cycle_drops = 0;
  int unready_at_failed_go = 0;
  always @(posedge clk) begin
    if (rst_n && dut.pop_fire && dut.pop_go_failed) go_cycle_drops++;
    if (rst_n && dut.data_request && dut.pop_go_failed && !fill_ready) unready_at_failed_go++;
  end

  // The fill path never sees a request change before it is taken
  logic fill_held;
  fill_req_t fill_last;
  always @(posedge clk) begin
    if (rst_n && fill_held) begin
      check(fill_valid && fill == fill_last, "fill request changed before it was taken");
    end
    fill_held <= rst_n && fill_valid && !fill_ready;
    fill_last <= fill;
  end

  // Run traffic until every operation has finished
  task automatic run_traffic(int unsigned cycles, string name);
    int unsigned waited = 0;
    $display("[%0t] %s: traffic for %0d cycles", $time, name, cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    $display("[%0t] %s: draining, %0d live MSHRs, %0d operations waiting", $time, name,
             episodes.size(), waiting_ops.size());
    while ((episodes.size() != 0 || waiting_ops.size() != 0 || stage1.valid || stage2.valid ||
            stage3.valid) && waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    check(episodes.size() == 0 && waiting_ops.size() == 0, $sformatf(
          "%s: %0d MSHRs and %0d operations left after draining",
          name,
          episodes.size(),
          waiting_ops.size()
          ));
    foreach (episodes[addr]) begin
      $display("  stuck line %h id %0d kind %0d next %0d of %0d go %0b err %0b data %0b filled %0b",
               addr, episodes[addr].id, episodes[addr].current_kind, episodes[addr].next_op,
               episodes[addr].ops.size(), episodes[addr].go_seen, episodes[addr].go_error,
               episodes[addr].data_seen, episodes[addr].filled);
    end
    repeat (4) @(posedge clk);
    check(
        alloc_ready && !req_valid && !fill_valid && !tag_write_valid && !wbuf_read_valid &&
              !mem_req_valid && expect_go == '0 && expect_data == '0,
        $sformatf("%s: the MSHR file is not idle after draining", name));
    check(protocol_due == 0, $sformatf(
          "%s: %0d GOs that did not fit were never logged", name, protocol_due));
    $display(
        "[%0t] %s: %0d operations, %0d MSHRs, %0d merges (%0d refused), %0d snoop marks, %0d upgrades, %0d GO-Err, %0d poisoned fills, peak %0d live",
        $time, name, ops_done, episodes_done, merges_accepted, merges_refused, snoops_sent,
        upgrades_seen, go_errors_sent, poisons_sent, max_live);
    $display(
        "[%0t] %s: %0d device-bias misses, %0d memory reads (%0d with error or poison), %0d grants without a read, %0d granule checks (%0d held)",
        $time, name, device_episodes, device_reads, device_errors, device_grants, granule_checks,
        granule_hits);
  endtask

  // Reset, then check the outputs are idle and an allocation is taken at once
  task automatic reset_dut(string name);
    rst_n = 1'b0;
    clear_state();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check(
        alloc_ready && !req_valid && !fill_valid && !tag_write_valid && !release_valid &&
              !mem_req_valid && !in_granule &&
              !write_done_valid && !evict_merge_valid && expect_go == '0 && expect_data == '0,
        $sformatf("%s: outputs not idle after reset", name));
  endtask

  initial begin
    $display("[%0t] MSHR file unit test: %0d entries, %0d merges, %0d ways, %0d ports, %0d lanes",
             $time, Mshrs, Merges, Ways, Ports, Lanes);
    reset_dut("first reset");
    run_traffic(TrafficCycles, "random traffic");

    // Reset in mid-traffic, then run again from the first cycle
    traffic_on = 1'b1;
    repeat (700) @(posedge clk);
    $display("[%0t] reset in mid-traffic with %0d live MSHRs", $time, episodes.size());
    check(episodes.size() != 0, "no traffic in flight at the mid-traffic reset");
    reset_dut("mid-traffic reset");
    run_traffic(TrafficCycles / 2, "traffic after reset");

    check(merges_accepted > 0 && upgrades_seen > 0 && go_errors_sent > 0 && poisons_sent > 0,
          "a traffic class never occurred");
    $display("[%0t] %0d GOs that did not fit their request, %0d taken with their data, %0d with their data left offered",
             $time, mismatches_sent, mismatches_with_data, mismatches_data_owed);
    check(mismatches_with_data > 0, "no GO that failed to fit arrived with its data");
    $display("[%0t] %0d data deliveries dropped in the cycle of a failed GO, %0d met it with the fill path not ready",
             $time, go_cycle_drops, unready_at_failed_go);
    check(go_cycle_drops > 0, "no data left the data FIFO in the cycle of a failed GO");
    check(unready_at_failed_go > 0, "no failed GO met its data waiting for the fill path");
    check(max_live >= int'(Mshrs) / 2, $sformatf("only %0d MSHRs were ever live", max_live));
    check(alloc_refused > 0, "the MSHR file never ran full");
    check(device_reads > 0 && device_grants > 0 && device_errors > 0,
          "a device-bias fill class never occurred");
    check(granule_hits > 0 && granule_checks > granule_hits,
          "the granule check never saw both answers");
    $display("[%0t] %0d merges met their entry in the runner's closing cycle", $time, close_races);
`ifdef AU_TB_MSHR_TINY
    check(close_races > 0, "no merge met its entry in the runner's closing cycle");
`endif
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "MSHR unit test failed");
    $finish;
  end

  // Stop the run at about ten times its length
  localparam longint unsigned WatchdogCycles = 300_000;
  initial begin
    #(ClockPeriod * WatchdogCycles);
    $display("FAIL watchdog: no end after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
