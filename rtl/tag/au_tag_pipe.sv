// Tag pipeline

`include "au_assert.svh"

module au_tag_pipe
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ports = Cfg.NumPorts,
    localparam int unsigned Banks = Cfg.NumBanks
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Clean victim choice, device-memory window and granule size
    input csr_cfg_t cfg_i,

    // Issue from the arbiter
    input logic     issue_valid_i,
    input pipe_op_t issue_i,

    // Occupancy toward the arbiter
    output logic       [3:0] stage_valid_o,
    output line_addr_t [3:0] stage_addr_o,
    output logic       [2:0] stage_accel_o,
    output logic             fill_pending_o,
    output line_addr_t       fill_pending_addr_o,

    // Conflict lookups in S1
    output line_addr_t    mshr_lookup_addr_o,
    input  mshr_lookup_t  mshr_lookup_i,
    output line_addr_t    evict_lookup_addr_o,
    input  evict_lookup_t evict_lookup_i,
    output line_addr_t    replay_lookup_addr_o,
    input  logic          replay_lookup_hit_i,
    output line_addr_t    home_lookup_addr_o,
    output tracker_id_t   home_lookup_id_o,
    input  logic          home_lookup_hit_i,
    input  logic          home_lookup_wr_hit_i,

    // Bias read in S1, answered in S2
    output logic        bias_read_o,
    output granule_id_t bias_granule_o,
    input  logic        bias_device_i,
    input  logic        bias_blocked_i,

    // Write buffer read in S1, data in S2
    output logic                   wbuf_read_valid_o,
    output port_id_t               wbuf_read_port_o,
    output slot_t                  wbuf_read_slot_o,
    input  line_data_t [Ports-1:0] wbuf_data_i,
    input  line_mask_t [Ports-1:0] wbuf_mask_i,

    // S3 results
    output logic         result_valid_o,
    output pipe_result_t result_o,

    // MSHR file
    output logic        mshr_alloc_valid_o,
    input  logic        mshr_alloc_ready_i,
    output mshr_alloc_t mshr_alloc_o,
    output logic        mshr_merge_valid_o,
    output mshr_id_t    mshr_merge_id_o,
    output mshr_op_t    mshr_merge_o,
    input  logic        mshr_merge_accept_i,

    // Eviction buffer
    output logic         evict_alloc_valid_o,
    input  evict_ready_t evict_alloc_ready_i,
    input  evict_id_t    evict_alloc_id_i,
    output evict_alloc_t evict_alloc_o,

    // Data array
    output logic                   array_req_valid_o,
    output array_req_t             array_req_o,
    input  logic       [Banks-1:0] array_bank_ready_i,

    // Snoop decisions and their requests
    output logic                      snoop_result_valid_o,
    output snoop_result_t             snoop_result_o,
    output logic                      array_snoop_valid_o,
    output array_snoop_t              array_snoop_o,
    input  logic          [Banks-1:0] array_snoop_ready_i,
    output logic                      evict_snoop_valid_o,
    output evict_snoop_t              evict_snoop_o,
    input  logic                      evict_snoop_ready_i,
    output logic                      mshr_snoop_valid_o,
    output mshr_id_t                  mshr_snoop_id_o,
    output line_addr_t                mshr_snoop_addr_o,

    // Lines of host accesses toward the device-memory home: a dirty line
    // comes back through the snoop slot, a clean outcome goes at once
    input  logic                  home_slot_valid_i,
    output logic                  home_slot_ready_o,
    input  snoop_return_t         home_slot_i,
    output logic                  host_line_valid_o,
    output au_dm_pkg::host_line_t host_line_o,

    // Walk steps: the range of the running walk and the lines they hand over
    input  walk_range_t  walk_range_i,
    input  logic         walk_hold_i,
    input  line_addr_t   walk_hold_addr_i,
    input  walk_claims_t walk_claims_i,
    input  walk_ranks_t  walk_ranks_i,
    output logic         walk_wb_valid_o,
    output line_addr_t   walk_wb_addr_o,

    // Write hit completions
    output logic        write_done_valid_o,
    output write_done_t write_done_o,

    // Fill tag writes from the MSHR file
    input  logic       tag_write_valid_i,
    output logic       tag_write_ready_o,
    input  tag_write_t tag_write_i,

    // Tag errors
    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned Ways = Cfg.NumWays;
  localparam int unsigned SetBits = $clog2(Cfg.NumSets);
  localparam int unsigned TagBits = LineAddrWidth - SetBits;
  localparam int unsigned EntryBits = TagBits + 3;
  localparam int unsigned CheckBits = au_secded_pkg::au_secded_check_width(EntryBits);
  localparam int unsigned WayIndexWidth = $clog2(Ways);
  localparam int unsigned PlruBits = Ways - 1;
  localparam int unsigned SyndromeInfoBits = 8;

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [SetBits-1:0] set_t;
  typedef logic [WayIndexWidth-1:0] way_index_t;

  typedef struct packed {
    tag_t  tag;
    mesi_e state;
    logic  poison;
  } tag_entry_t;

  // Stage registers
  logic s1_valid_q;
  pipe_op_t s1_op_q;

  logic s2_valid_q;
  pipe_op_t s2_op_q;
  mshr_lookup_t s2_mshr_q;
  evict_lookup_t s2_evict_q;
  logic s2_replay_hit_q;
  logic s1_window;
  logic s2_window_q;
  logic s2_home_hit_q;
  logic s2_home_write_hit_q;

  logic s3_valid_q;
  pipe_op_t s3_op_q;
  mshr_lookup_t s3_mshr_q;
  evict_lookup_t s3_evict_q;
  logic s3_replay_hit_q;
  logic s3_window_q;
  logic s3_device_q;
  logic s3_blocked_q;
  logic s3_home_hit_q;
  logic s3_home_write_hit_q;
  logic [Ways-1:0] s3_way_window_q;
  logic s3_hit_q;
  way_index_t s3_hit_way_q;
  tag_entry_t [Ways-1:0] s3_entries_q;
  logic s3_error_q;
  logic [Ways-1:0] s3_error_ways_q;
  logic [Ways-1:0] s3_fatal_ways_q;
  way_index_t s3_error_way_q;
  logic s3_error_multiple_q;
  logic [CheckBits-1:0] s3_syndrome_q;
  logic [PlruBits-1:0] s3_plru_q;
  line_data_t s3_wdata_q;
  line_mask_t s3_wmask_q;

  logic s4_valid_q;
  line_addr_t s4_addr_q;
  logic s4_write_q;
  logic [Ways-1:0] s4_ways_q;
  tag_entry_t [Ways-1:0] s4_entries_q;
  logic s4_touch_q;
  way_index_t s4_touch_way_q;
  logic [PlruBits-1:0] s4_plru_q;

  // State array signals
  logic [Ways-1:0][EntryBits-1:0] raw_bits;
  logic [Ways-1:0][EntryBits-1:0] corrected_bits;
  logic [Ways-1:0][CheckBits-1:0] syndromes;
  logic [Ways-1:0] single_errors;
  logic [Ways-1:0] double_errors;
  logic [PlruBits-1:0] plru_bits;
  logic array_write;
  set_t array_write_set;
  logic [Ways-1:0] array_write_ways;
  tag_entry_t [Ways-1:0] array_write_entries;
  logic [PlruBits-1:0] plru_next;

  // S2 results
  tag_entry_t [Ways-1:0] raw_entries;
  tag_t [Ways-1:0] raw_tags;
  tag_entry_t [Ways-1:0] corrected_entries;
  logic [Ways-1:0] way_hits;
  logic [Ways-1:0] error_ways;
  logic hit_found;
  way_index_t hit_way;
  logic [Ways-1:0] way_window;
  logic error_found;
  way_index_t error_way;

  // S3 decision
  mesi_e [Ways-1:0] s3_states;
  logic [Ways-1:0] s3_poisons;
  tag_t [Ways-1:0] s3_tags;
  logic decide_tag_write;
  way_index_t decide_tag_way;
  mesi_e decide_tag_state;
  logic decide_tag_poison;
  logic decide_touch;
  way_index_t decide_touch_way;
  logic snoop_s3;
  logic scrub_s3;
  pipe_result_t decide_result;
  logic decide_evict_valid;
  evict_alloc_t decide_evict;
  logic decide_array_valid;
  array_req_t decide_array;
  logic walk_s3;
  pipe_result_t walk_result;
  logic walk_evict_valid;
  evict_alloc_t walk_evict;
  logic walk_array_valid;
  array_req_t walk_array;
  logic walk_tag_write;
  way_index_t walk_tag_way;
  mesi_e walk_tag_state;
  logic walk_set_held;
  logic home_s3;
  pipe_result_t home_result;
  logic home_array_snoop_valid;
  array_snoop_t home_array_snoop;
  logic snoop_array_snoop_valid;
  array_snoop_t snoop_array_snoop;
  logic home_clean_line;
  logic home_tag_write;
  way_index_t home_tag_way;
  logic clean_line_q;
  tracker_id_t clean_tracker_q;
  logic snoop_tag_write;
  way_index_t snoop_tag_way;
  mesi_e snoop_tag_state;
  logic snoop_tag_poison;
  logic s4_write_d;
  logic [Ways-1:0] s4_ways_d;
  tag_entry_t [Ways-1:0] s4_entries_d;

  // Fill tag write
  logic fill_set_busy;
  logic fill_write;

  function automatic set_t set_of(line_addr_t addr);
    return addr[SetBits-1:0];
  endfunction

  function automatic tag_t tag_of(line_addr_t addr);
    return addr[LineAddrWidth-1:SetBits];
  endfunction

  function automatic logic accel_source(op_source_e source);
    return (source == SrcPort) || (source == SrcReplay);
  endfunction

  // Stage occupancy
  assign stage_valid_o = {s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q};
  assign stage_addr_o = {s4_addr_q, s3_op_q.addr, s2_op_q.addr, s1_op_q.addr};
  assign stage_accel_o = {
    s3_valid_q && (s3_op_q.source == SrcPort),
    s2_valid_q && (s2_op_q.source == SrcPort),
    s1_valid_q && (s1_op_q.source == SrcPort)
  };

  // S1: read the set and the bias, and present the lookups
  assign mshr_lookup_addr_o = s1_op_q.addr;
  assign evict_lookup_addr_o = s1_op_q.addr;
  assign replay_lookup_addr_o = s1_op_q.addr;
  assign home_lookup_addr_o = s1_op_q.addr;
  assign home_lookup_id_o = s1_op_q.tracker;
  assign s1_window = au_mem_pkg::in_window(s1_op_q.addr, cfg_i, Cfg.BiasGranules);
  assign bias_read_o = s1_valid_q && s1_window;
  assign bias_granule_o = au_mem_pkg::granule_of(s1_op_q.addr, cfg_i);
  assign wbuf_read_valid_o = s1_valid_q && accel_source(
      s1_op_q.source
  ) && (s1_op_q.kind == OpWrite);
  assign wbuf_read_port_o = s1_op_q.port;
  assign wbuf_read_slot_o = s1_op_q.slot;

  au_tag_array #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done_o),
      .read_i            (s1_valid_q),
      .read_set_i        (set_of(s1_op_q.addr)),
      .raw_o             (raw_bits),
      .corrected_o       (corrected_bits),
      .syndrome_o        (syndromes),
      .single_error_o    (single_errors),
      .double_error_o    (double_errors),
      .plru_o            (plru_bits),
      .write_i           (array_write),
      .write_set_i       (array_write_set),
      .write_ways_i      (array_write_ways),
      .write_entries_i   (array_write_entries),
      .plru_write_i      (s4_touch_q),
      .plru_write_set_i  (set_of(s4_addr_q)),
      .plru_write_state_i(plru_next)
  );

  // S2: compare raw tags while the syndromes are computed
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      raw_entries[way] = tag_entry_t'(raw_bits[way]);
      raw_tags[way] = raw_entries[way].tag;
      corrected_entries[way] = tag_entry_t'(corrected_bits[way]);
      way_hits[way] = (raw_entries[way].state != StateI) &&
          (raw_entries[way].tag == tag_of(s2_op_q.addr)) && !s2_mshr_q.reserved_ways[way];
      error_ways[way] = single_errors[way] || double_errors[way];
    end
  end

  // Find the ways whose lines lie in the device-memory window. Raw tags do,
  // as a tag error cancels the decision anyway.
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      way_window[way] = au_mem_pkg::in_window({raw_entries[way].tag, set_of(s2_op_q.addr)}, cfg_i,
                                              Cfg.BiasGranules);
    end
  end

  au_prio_enc #(
      .Width(Ways)
  ) u_hit_enc (
      .request_i(way_hits),
      .valid_o  (hit_found),
      .index_o  (hit_way)
  );

  au_prio_enc #(
      .Width(Ways)
  ) u_error_enc (
      .request_i(error_ways),
      .valid_o  (error_found),
      .index_o  (error_way)
  );

  // S3: decide
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      s3_states[way] = s3_entries_q[way].state;
      s3_poisons[way] = s3_entries_q[way].poison;
      s3_tags[way] = s3_entries_q[way].tag;
    end
  end

  au_tag_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .cfg_clean_evict_i  (cfg_i.clean_evict),
      .valid_i            (s3_valid_q),
      .op_i               (s3_op_q),
      .mshr_i             (s3_mshr_q),
      .evict_i            (s3_evict_q),
      .replay_hit_i       (s3_replay_hit_q),
      .hit_i              (s3_hit_q),
      .hit_way_i          (s3_hit_way_q),
      .error_i            (s3_error_q),
      .states_i           (s3_states),
      .poisons_i          (s3_poisons),
      .tags_i             (s3_tags),
      .plru_i             (s3_plru_q),
      .wdata_i            (s3_wdata_q),
      .wmask_i            (s3_wmask_q),
      .window_i           (s3_window_q),
      .device_i           (s3_device_q),
      .blocked_i          (s3_blocked_q),
      .set_held_i         (walk_set_held),
      .way_window_i       (s3_way_window_q),
      .home_hit_i         (s3_home_hit_q),
      .mshr_alloc_ready_i (mshr_alloc_ready_i),
      .merge_accept_i     (mshr_merge_accept_i),
      .evict_alloc_ready_i(evict_alloc_ready_i),
      .evict_alloc_id_i   (evict_alloc_id_i),
      .bank_ready_i       (array_bank_ready_i),
      .result_valid_o     (result_valid_o),
      .result_o           (decide_result),
      .mshr_alloc_valid_o (mshr_alloc_valid_o),
      .mshr_alloc_o       (mshr_alloc_o),
      .merge_valid_o      (mshr_merge_valid_o),
      .merge_id_o         (mshr_merge_id_o),
      .merge_o            (mshr_merge_o),
      .evict_alloc_valid_o(decide_evict_valid),
      .evict_alloc_o      (decide_evict),
      .array_req_valid_o  (decide_array_valid),
      .array_req_o        (decide_array),
      .write_done_valid_o (write_done_valid_o),
      .write_done_o       (write_done_o),
      .tag_write_o        (decide_tag_write),
      .tag_way_o          (decide_tag_way),
      .tag_state_o        (decide_tag_state),
      .tag_poison_o       (decide_tag_poison),
      .touch_o            (decide_touch),
      .touch_way_o        (decide_touch_way)
  );

  // Walk step decision, apart from the accelerator flows. The accelerator
  // decision sends no request for a walk step, so its requests are merged here.
  assign walk_s3 = s3_valid_q && (s3_op_q.source == SrcWalk);

  au_walk_decide #(
      .Cfg(Cfg)
  ) u_walk_decide (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .range_i            (walk_range_i),
      .s2_set_i           (set_of(s2_op_q.addr)),
      .s2_tags_i          (raw_tags),
      .hold_i             (walk_hold_i),
      .hold_addr_i        (walk_hold_addr_i),
      .set_held_o         (walk_set_held),
      .claims_i           (walk_claims_i),
      .ranks_i            (walk_ranks_i),
      .s2_slot_i          (s2_op_q.slot),
      .valid_i            (walk_s3),
      .op_i               (s3_op_q),
      .mshr_i             (s3_mshr_q),
      .hit_i              (s3_hit_q),
      .hit_way_i          (s3_hit_way_q),
      .error_i            (s3_error_q),
      .states_i           (s3_states),
      .poisons_i          (s3_poisons),
      .tags_i             (s3_tags),
      .way_window_i       (s3_way_window_q),
      .evict_alloc_ready_i(evict_alloc_ready_i),
      .evict_alloc_id_i   (evict_alloc_id_i),
      .bank_ready_i       (array_bank_ready_i),
      .result_o           (walk_result),
      .evict_alloc_valid_o(walk_evict_valid),
      .evict_alloc_o      (walk_evict),
      .array_req_valid_o  (walk_array_valid),
      .array_req_o        (walk_array),
      .tag_write_o        (walk_tag_write),
      .tag_way_o          (walk_tag_way),
      .tag_state_o        (walk_tag_state),
      .wb_valid_o         (walk_wb_valid_o),
      .wb_addr_o          (walk_wb_addr_o)
  );

  // Host access decision, apart from the accelerator flows
  assign home_s3 = s3_valid_q && (s3_op_q.source == SrcHost);

  au_home_decide #(
      .Cfg(Cfg)
  ) u_home_decide (
      .valid_i            (home_s3),
      .op_i               (s3_op_q),
      .mshr_hit_i         (s3_mshr_q.hit),
      .evict_hit_i        (s3_evict_q.hit),
      .write_held_i       (s3_home_write_hit_q),
      .hit_i              (s3_hit_q),
      .hit_way_i          (s3_hit_way_q),
      .error_i            (s3_error_q),
      .states_i           (s3_states),
      .poisons_i          (s3_poisons),
      .bank_snoop_ready_i (array_snoop_ready_i),
      .result_o           (home_result),
      .array_snoop_valid_o(home_array_snoop_valid),
      .array_snoop_o      (home_array_snoop),
      .clean_line_o       (home_clean_line),
      .tag_write_o        (home_tag_write),
      .tag_way_o          (home_tag_way)
  );

  always_comb begin
    result_o = decide_result;
    if (walk_s3) begin
      result_o = walk_result;
    end else if (home_s3) begin
      result_o = home_result;
    end
  end

  assign evict_alloc_valid_o = decide_evict_valid || walk_evict_valid;
  assign evict_alloc_o = walk_s3 ? walk_evict : decide_evict;
  assign array_req_valid_o = decide_array_valid || walk_array_valid;
  assign array_req_o = walk_s3 ? walk_array : decide_array;

  assign scrub_s3 = s3_valid_q && (s3_op_q.source == SrcScrub);

  // Snoop decision, apart from the accelerator flows
  assign snoop_s3 = s3_valid_q && (s3_op_q.source == SrcSnoop);

  au_snoop_decide #(
      .Cfg(Cfg)
  ) u_snoop_decide (
      .valid_i            (snoop_s3),
      .op_i               (s3_op_q),
      .mshr_i             (s3_mshr_q),
      .evict_i            (s3_evict_q),
      .hit_i              (s3_hit_q),
      .hit_way_i          (s3_hit_way_q),
      .error_i            (s3_error_q),
      .states_i           (s3_states),
      .poisons_i          (s3_poisons),
      .tags_i             (s3_tags),
      .bank_snoop_ready_i (array_snoop_ready_i),
      .evict_snoop_ready_i(evict_snoop_ready_i),
      .result_valid_o     (snoop_result_valid_o),
      .result_o           (snoop_result_o),
      .array_snoop_valid_o(snoop_array_snoop_valid),
      .array_snoop_o      (snoop_array_snoop),
      .evict_snoop_valid_o(evict_snoop_valid_o),
      .evict_snoop_o      (evict_snoop_o),
      .mshr_snoop_valid_o (mshr_snoop_valid_o),
      .tag_write_o        (snoop_tag_write),
      .tag_way_o          (snoop_tag_way),
      .tag_state_o        (snoop_tag_state),
      .tag_poison_o       (snoop_tag_poison)
  );

  assign mshr_snoop_id_o = s3_mshr_q.id;
  assign mshr_snoop_addr_o = s3_op_q.addr;
  assign array_snoop_valid_o = snoop_array_snoop_valid || home_array_snoop_valid;
  assign array_snoop_o = home_s3 ? home_array_snoop : snoop_array_snoop;

  // Return one line per finished host access. A clean outcome goes out in the
  // next cycle and holds off a dirty line from the snoop slot.
  assign home_slot_ready_o = !clean_line_q;
  assign host_line_valid_o = clean_line_q || home_slot_valid_i;
  always_comb begin
    host_line_o = '0;
    if (clean_line_q) begin
      host_line_o.tracker = clean_tracker_q;
    end else begin
      host_line_o.tracker = home_slot_i.tracker;
      host_line_o.tracker[SlotHomeBit] = 1'b0;
      host_line_o.dirty = 1'b1;
      host_line_o.poison = home_slot_i.poisoned || home_slot_i.uncorrectable;
      host_line_o.data = home_slot_i.data;
    end
  end

  // Plan the S4 write: the corrected set after an error, else the decision
  always_comb begin
    s4_write_d = 1'b0;
    s4_ways_d = '0;
    s4_entries_d = s3_entries_q;
    if (s3_valid_q && s3_error_q) begin
      s4_write_d = 1'b1;
      s4_ways_d  = s3_error_ways_q;
      for (int way = 0; way < Ways; way++) begin
        if (s3_fatal_ways_q[way]) begin
          s4_entries_d[way] = '0;
        end
      end
    end else if (decide_tag_write) begin
      s4_write_d = 1'b1;
      s4_ways_d[decide_tag_way] = 1'b1;
      s4_entries_d[decide_tag_way].state = decide_tag_state;
      s4_entries_d[decide_tag_way].poison = decide_tag_poison;
      if (decide_tag_state == StateI) begin
        s4_entries_d[decide_tag_way] = '0;
      end
    end else if (snoop_tag_write) begin
      s4_write_d = 1'b1;
      s4_ways_d[snoop_tag_way] = 1'b1;
      s4_entries_d[snoop_tag_way].state = snoop_tag_state;
      s4_entries_d[snoop_tag_way].poison = snoop_tag_poison;
      if (snoop_tag_state == StateI) begin
        s4_entries_d[snoop_tag_way] = '0;
      end
    end else if (home_tag_write) begin
      s4_write_d = 1'b1;
      s4_ways_d[home_tag_way] = 1'b1;
      s4_entries_d[home_tag_way] = '0;
    end else if (walk_tag_write) begin
      s4_write_d = 1'b1;
      s4_ways_d[walk_tag_way] = 1'b1;
      s4_entries_d[walk_tag_way].state = walk_tag_state;
      if (walk_tag_state == StateI) begin
        s4_entries_d[walk_tag_way] = '0;
      end
    end
  end

  // Tag errors leave with the S3 decision
  assign err_valid_o = s3_valid_q && s3_error_q;
  always_comb begin
    err_o = '0;
    err_o.cls = (s3_fatal_ways_q != '0) ? ErrTagFatal : ErrTagCorrected;
    err_o.addr = s3_op_q.addr;
    err_o.info[15:12] = 4'(s3_error_way_q);
    err_o.info[11] = s3_error_multiple_q;
    err_o.info[SyndromeInfoBits-1:0] = SyndromeInfoBits'(s3_syndrome_q);
  end

  // S4: pseudo-LRU touch of the used way
  au_plru_tree #(
      .Ways(Ways)
  ) u_touch (
      .state_i       (s4_plru_q),
      .touch_valid_i (s4_touch_q),
      .touch_way_i   (s4_touch_way_q),
      .state_o       (plru_next),
      .eligible_i    ('1),
      .victim_valid_o(),
      .victim_way_o  ()
  );

  // Fill tag write once its set is clear of S1 to S3 and S4 leaves the port free
  always_comb begin
    fill_set_busy = 1'b0;
    for (int stage = 0; stage < 3; stage++) begin
      if (stage_valid_o[stage] && (set_of(stage_addr_o[stage]) == set_of(tag_write_i.addr))) begin
        fill_set_busy = 1'b1;
      end
    end
  end

  assign fill_write = init_done_o && tag_write_valid_i && !fill_set_busy && !s4_write_q;
  assign tag_write_ready_o = fill_write;
  assign fill_pending_o = tag_write_valid_i;
  assign fill_pending_addr_o = tag_write_i.addr;

  always_comb begin
    array_write = s4_write_q || fill_write;
    array_write_set = set_of(s4_addr_q);
    array_write_ways = s4_ways_q;
    array_write_entries = s4_entries_q;
    if (!s4_write_q) begin
      array_write_set = set_of(tag_write_i.addr);
      array_write_ways = '0;
      array_write_ways[tag_write_i.way[WayIndexWidth-1:0]] = 1'b1;
      for (int way = 0; way < Ways; way++) begin
        array_write_entries[way] = '{
            tag: tag_of(tag_write_i.addr),
            state: tag_write_i.state,
            poison: tag_write_i.poison
        };
      end
    end
  end

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      s4_valid_q   <= 1'b0;
      s4_write_q   <= 1'b0;
      s4_touch_q   <= 1'b0;
      clean_line_q <= 1'b0;
    end else begin
      s1_valid_q   <= issue_valid_i;
      s2_valid_q   <= s1_valid_q;
      s3_valid_q   <= s2_valid_q;
      s4_valid_q   <= s3_valid_q;
      s4_write_q   <= s4_write_d;
      s4_touch_q   <= decide_touch;
      clean_line_q <= home_clean_line;
    end
  end

  // Operation registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_op_q <= '0;
      s2_op_q <= '0;
      s2_mshr_q <= '0;
      s2_evict_q <= '0;
      s2_replay_hit_q <= 1'b0;
      s2_window_q <= 1'b0;
      s2_home_hit_q <= 1'b0;
      s2_home_write_hit_q <= 1'b0;
      s3_op_q <= '0;
      s3_mshr_q <= '0;
      s3_evict_q <= '0;
      s3_replay_hit_q <= 1'b0;
      s3_window_q <= 1'b0;
      s3_device_q <= 1'b0;
      s3_blocked_q <= 1'b0;
      s3_home_hit_q <= 1'b0;
      s3_home_write_hit_q <= 1'b0;
      s3_way_window_q <= '0;
      clean_tracker_q <= '0;
      s3_hit_q <= 1'b0;
      s3_hit_way_q <= '0;
      s3_error_q <= 1'b0;
      s3_error_ways_q <= '0;
      s3_fatal_ways_q <= '0;
      s3_error_way_q <= '0;
      s3_error_multiple_q <= 1'b0;
      s3_syndrome_q <= '0;
      s4_addr_q <= '0;
      s4_ways_q <= '0;
      s4_touch_way_q <= '0;
    end else begin
      s1_op_q <= issue_i;
      s2_op_q <= s1_op_q;
      s2_mshr_q <= mshr_lookup_i;
      s2_evict_q <= evict_lookup_i;
      s2_replay_hit_q <= replay_lookup_hit_i;
      s2_window_q <= s1_window;
      s2_home_hit_q <= home_lookup_hit_i;
      s2_home_write_hit_q <= home_lookup_wr_hit_i;
      s3_op_q <= s2_op_q;
      s3_mshr_q <= s2_mshr_q;
      s3_evict_q <= s2_evict_q;
      s3_replay_hit_q <= s2_replay_hit_q;
      s3_window_q <= s2_window_q;
      s3_device_q <= bias_device_i;
      s3_blocked_q <= bias_blocked_i;
      s3_home_hit_q <= s2_home_hit_q;
      s3_home_write_hit_q <= s2_home_write_hit_q;
      s3_way_window_q <= way_window;
      clean_tracker_q <= s3_op_q.tracker;
      s3_hit_q <= hit_found;
      s3_hit_way_q <= hit_way;
      s3_error_q <= error_found;
      s3_error_ways_q <= error_ways;
      s3_fatal_ways_q <= double_errors;
      s3_error_way_q <= error_way;
      s3_error_multiple_q <= (error_ways & (error_ways - 1'b1)) != '0;
      s3_syndrome_q <= syndromes[error_way];
      s4_addr_q <= s3_op_q.addr;
      s4_ways_q <= s4_ways_d;
      s4_touch_way_q <= decide_touch_way;
    end
  end

  // Wide data registers need no reset
  always_ff @(posedge clk_i) begin
    s3_entries_q <= corrected_entries;
    s3_plru_q <= plru_bits;
    s3_wdata_q <= wbuf_data_i[s2_op_q.port];
    s3_wmask_q <= wbuf_mask_i[s2_op_q.port];
    s4_entries_q <= s4_entries_d;
    s4_plru_q <= s3_plru_q;
  end

  // Lines owed to the home, one per finished host access, for the checks below
`ifndef SYNTHESIS
  logic [MaxTrackers-1:0] lines_owed_q;
  logic home_done;
  logic [Ways-1:0] s3_reserved;

  assign s3_reserved = s3_mshr_q.reserved_ways[Ways-1:0];

  assign home_done   = home_s3 && (home_result.outcome == OutcomeDone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_owed_q <= '0;
    end else begin
      if (host_line_valid_o) begin
        lines_owed_q[host_line_o.tracker] <= 1'b0;
      end
      if (home_done) begin
        lines_owed_q[s3_op_q.tracker] <= 1'b1;
      end
    end
  end

  `AU_ASSERT(home_done_owes_line, home_done |-> (home_clean_line || home_array_snoop_valid))
  `AU_ASSERT(home_line_owed_once, home_done |-> !lines_owed_q[s3_op_q.tracker])
  `AU_ASSERT(host_line_was_owed, host_line_valid_o |-> lines_owed_q[host_line_o.tracker])
`endif

  // Assertions
  `AU_ASSERT_INIT(ways_in_range, (Ways >= 2) && (Ways <= MaxWays))
  `AU_ASSERT_INIT(banks_divide_sets, (Banks >= 1) && (Cfg.NumSets % Banks == 0))
  `AU_ASSERT(no_issue_during_init, !init_done_o |-> !issue_valid_i)
  `AU_ASSERT(one_way_per_line, (s2_valid_q && !error_found) |-> $onehot0(way_hits))
  `AU_ASSERT(one_op_per_set_s1, (s1_valid_q && s2_valid_q) |-> (set_of(s1_op_q.addr) != set_of(
                                s2_op_q.addr)))
  `AU_ASSERT(interlock_s3, (s1_valid_q && s3_valid_q) |-> (set_of(s1_op_q.addr) != set_of(
                           s3_op_q.addr)))
  `AU_ASSERT(interlock_s4, (s1_valid_q && s4_valid_q) |-> (set_of(s1_op_q.addr) != set_of(s4_addr_q
                           )))
  `AU_ASSERT(fill_write_set_clear, fill_write |-> !fill_set_busy)
  `AU_ASSERT(fill_write_not_during_s4, tag_write_ready_o |-> !s4_write_q)
  `AU_ASSERT_STABLE_VALID(fill_write_stable, tag_write_valid_i, tag_write_ready_o, tag_write_i)
  `AU_ASSERT(result_every_s3, s3_valid_q |-> result_valid_o)
  `AU_ASSERT(snoop_decides_alone, snoop_tag_write |-> !decide_tag_write)
  `AU_ASSERT(snoop_kind_legal, snoop_s3 |-> (s3_op_q.kind inside {OpSnpData, OpSnpInv, OpSnpCur}))
  `AU_ASSERT(snoop_read_to_ready_bank,
             array_snoop_valid_o |-> array_snoop_ready_i[s3_op_q.addr[$clog2(Banks)-1:0]])
  `AU_ASSERT(
      upgrade_held_in_s,
      (snoop_s3 && !s3_error_q && s3_mshr_q.hit && !s3_mshr_q.has_go && !s3_mshr_q.no_way && (s3_states[s3_mshr_q.way[WayIndexWidth-1:0]] != StateI) && (s3_tags[s3_mshr_q.way[WayIndexWidth-1:0]] == tag_of(
      s3_op_q.addr))) |-> (s3_states[s3_mshr_q.way[WayIndexWidth-1:0]] == StateS))
  `AU_ASSERT(
      reserved_never_victim,
      (mshr_alloc_valid_o && mshr_alloc_o.has_way && !mshr_alloc_o.upgrade) |-> !s3_reserved[mshr_alloc_o.way[WayIndexWidth-1:0]])
  `AU_ASSERT(reserved_never_hit, (s3_valid_q && s3_hit_q) |-> !s3_reserved[s3_hit_way_q])
  `AU_ASSERT(
      merge_alone,
      mshr_merge_valid_o |-> !(mshr_alloc_valid_o || decide_evict_valid || decide_array_valid))
  `AU_ASSERT(array_to_ready_bank, array_req_valid_o |-> array_bank_ready_i[s3_op_q.addr[$clog2
                                  (Banks)-1:0]])
  `AU_ASSERT(device_miss_marked, (mshr_alloc_valid_o && accel_source(s3_op_q.source
                                 )) |-> (mshr_alloc_o.device == (s3_window_q && s3_device_q)))
  `AU_ASSERT(
      device_line_never_shared,
      (s3_valid_q && accel_source(s3_op_q.source
      ) && !s3_error_q && s3_window_q && s3_device_q && s3_hit_q) |-> (s3_states[s3_hit_way_q] != StateS))
  `AU_ASSERT(home_kind_legal, home_s3 |-> (s3_op_q.kind inside {OpHostRead, OpHostWrite}))
  `AU_ASSERT(home_tracker_fits, home_s3 |-> !s3_op_q.tracker[SlotHomeBit])
  `AU_ASSERT(walk_kind_legal, walk_s3 |-> (s3_op_q.kind inside {OpWalkClean, OpWalkFlush}))
  `AU_ASSERT(walk_way_unreserved, walk_tag_write |-> !s3_reserved[walk_tag_way])
  `AU_ASSERT(
      walk_device_no_host_message,
      (walk_evict_valid && s3_way_window_q[walk_tag_way]) |-> (walk_evict.kind == EvictDevice))
  `AU_ASSERT(
      walk_clean_device_only_dirty,
      (walk_tag_write && s3_way_window_q[walk_tag_way] && (s3_op_q.kind == OpWalkClean)) |-> (s3_states[walk_tag_way] == StateM))
  `AU_ASSERT(
      home_decides_alone,
      home_s3 |-> !decide_tag_write && !snoop_tag_write && !decide_evict_valid && !decide_array_valid && !walk_tag_write && !mshr_alloc_valid_o && !mshr_merge_valid_o)
  `AU_ASSERT(one_slot_reader, !(snoop_array_snoop_valid && home_array_snoop_valid))
  `AU_ASSERT(home_slot_tagged, home_slot_valid_i |-> home_slot_i.tracker[SlotHomeBit])
  `AU_ASSERT(host_bias_never_allocated, (mshr_alloc_valid_o && accel_source(s3_op_q.source
                                        ) && s3_window_q && !s3_device_q) |-> !mshr_alloc_o.has_way)
  `AU_ASSERT(
      device_line_no_request,
      (mshr_alloc_valid_o && mshr_alloc_o.device) |-> (!mshr_alloc_o.upgrade && !mshr_alloc_o.to_evict))
  `AU_ASSERT(
      window_line_no_host_eviction,
      (evict_alloc_valid_o && (evict_alloc_o.kind inside {EvictCleanNoData, EvictClean, EvictDirty})) |-> !au_mem_pkg::in_window(
      evict_alloc_o.addr, cfg_i, Cfg.BiasGranules))
  `AU_ASSERT(decide_evict_open, decide_evict_valid |-> evict_open(evict_alloc_ready_i,
                                                                  decide_evict.kind,
                                                                  decide_evict.data_from_array))
  `AU_ASSERT(
      walk_decides_alone,
      walk_s3 |-> !decide_tag_write && !snoop_tag_write && !decide_evict_valid && !decide_array_valid)
  `AU_ASSERT_KNOWN(outputs_valid_known, {result_valid_o, mshr_alloc_valid_o, mshr_merge_valid_o,
                                         evict_alloc_valid_o, array_req_valid_o,
                                         write_done_valid_o, tag_write_ready_o, err_valid_o})
  `AU_ASSERT(
      scrub_host_line_given_up,
      (scrub_s3 && decide_tag_write && (decide_tag_state == StateI) && !s3_way_window_q[decide_tag_way]) |-> (evict_alloc_valid_o && (evict_alloc_o.kind == EvictCleanNoData) && (evict_alloc_o.addr == s3_op_q.addr)))
  `AU_ASSERT(scrub_device_line_silent,
             (scrub_s3 && s3_way_window_q[decide_tag_way]) |-> !evict_alloc_valid_o)
  `AU_COVER(scrub_host_line_evicted, scrub_s3 && evict_alloc_valid_o)
  `AU_COVER(
      scrub_device_line_dropped,
      scrub_s3 && decide_tag_write && (decide_tag_state == StateI) && s3_way_window_q[decide_tag_way])
  `AU_COVER(scrub_without_evict_entry, scrub_s3 && (result_o.reason == WaitEvict))
  `AU_COVER(tag_error_corrected, err_valid_o && err_o.cls == ErrTagCorrected)
  `AU_COVER(tag_error_fatal, err_valid_o && err_o.cls == ErrTagFatal)
  `AU_COVER(fill_write_waits, tag_write_valid_i && !tag_write_ready_o)

endmodule
