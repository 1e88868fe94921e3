// Eviction buffer line ownership harness

module evict_line_fv
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_evict_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic cfg_clean_evict_i,
    input line_addr_t lookup_addr_i,
    input logic alloc_valid_i,
    input logic alloc_claimed_i,
    input logic [WalkRankBits-1:0] alloc_rank_i,
    input evict_alloc_t alloc_i,
    input walk_claims_t claims_i,
    input logic claims_device_i,
    input logic snoop_valid_i,
    input evict_snoop_t snoop_i,
    input logic victim_valid_i,
    input victim_data_t victim_i,
    input logic merge_valid_i,
    input evict_merge_t merge_i,
    input logic req_ready_i,
    input logic [0:0] go_valid_i,
    input evict_go_t [0:0] go_i,
    input logic data_ready_i,
    input logic mem_req_ready_i,
    input logic mem_rsp_valid_i,
    input au_mem_pkg::mem_wr_rsp_t mem_rsp_i,
    input logic block_valid_i,
    input line_addr_t block_base_i,
    input line_addr_t block_mask_i
);

  function automatic au_cfg_t formal_cfg();
    au_cfg_t cfg;
    cfg = AuCfgSmall;
    cfg.NumEvicts = 3;
    cfg.EvictDmReserve = 1;
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = formal_cfg();
  localparam int unsigned Entries = Cfg.NumEvicts;

  evict_lookup_t lookup_o;
  evict_ready_t alloc_ready_o;
  evict_id_t alloc_id_o;
  logic snoop_ready_o;
  logic snoop_answer_valid_o;
  evict_answer_t snoop_answer_o;
  logic snoop_answer_data_wait_o;
  logic [Entries-1:0] snoop_data_wake_o;
  logic req_valid_o;
  d2h_req_t req_o;
  logic [ Entries-1:0] expect_go_o;
  logic data_valid_o;
  d2h_data_t data_o;
  logic mem_req_valid_o;
  au_mem_pkg::mem_req_t mem_req_o;
  logic mem_rsp_ready_o;
  logic in_granule_o;
  logic write_done_valid_o;
  write_done_t write_done_o;
  logic release_valid_o;
  line_addr_t release_addr_o;
  logic err_valid_o;
  err_event_t err_o;

  au_evict #(
      .Cfg(Cfg)
  ) u_evict (
      .*
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // S3 allocates only when the answer for its kind allows, from bit k of
  // claimed_* for a claimed walk step of rank k, which never carries write
  // data, and from evict_open for every other allocation. Only a step of a
  // flip's walk (claims_device_i) takes claimed_device. The rank and the
  // flip flag are free.
  logic alloc_allowed;
  assign alloc_allowed = alloc_claimed_i ?
      ((alloc_i.kind == EvictDevice && claims_device_i) ?
           alloc_ready_o.claimed_device[alloc_rank_i] :
           alloc_ready_o.claimed_host[alloc_rank_i]) :
      evict_open(alloc_ready_o, alloc_i.kind, alloc_i.data_from_array);

  always_comb begin
    if (rst_ni && alloc_valid_i) begin
      assume (alloc_allowed);
      if (alloc_claimed_i) assume (alloc_i.data_from_array || alloc_i.kind == EvictCleanNoData);
    end
  end

  // One entry per line, and S3 allocates only a line that no entry holds
  au_fv_line_table #(
      .Entries(Entries),
      .IdWidth($bits(lookup_o.id))
  ) u_line_table (
      .rst_ni       (rst_ni),
      .valid_i      (u_evict.valid_q),
      .addr_i       (u_evict.addr_q),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_i(alloc_allowed),
      .alloc_addr_i (alloc_i.addr),
      .alloc_index_i(u_evict.free_index),
      .lookup_addr_i(lookup_addr_i),
      .lookup_hit_i (lookup_o.hit),
      .lookup_id_i  (lookup_o.id)
  );

  // The data array, the MSHR file, the host and memory answer only an entry
  // that waits for them, and S3 hands over only snoops that hit, one at a time
  logic victim_waiting;
  logic merge_waiting;
  assign victim_waiting = u_evict.valid_q[u_evict.victim_index] &&
      u_evict.entry_q[u_evict.victim_index].data_wait &&
      u_evict.entry_q[u_evict.victim_index].from_victim;
  assign merge_waiting = u_evict.valid_q[merge_i.id[1:0]] &&
      u_evict.entry_q[merge_i.id[1:0]].data_wait &&
      (u_evict.entry_q[merge_i.id[1:0]].kind == EvictWriteOut);

  always_comb begin
    if (rst_ni) begin
      if (alloc_valid_i && (alloc_i.kind == EvictDevice)) begin
        assume (alloc_i.data_from_array || u_evict.alloc_writes_data);
      end
      if (victim_valid_i) begin
        assume (victim_i.id < Entries);
        assume (victim_waiting);
      end
      if (merge_valid_i) begin
        assume (merge_i.id < Entries);
        assume (merge_waiting);
      end
      if (go_valid_i[0]) begin
        assume (go_i[0].id < Entries);
        assume (u_evict.valid_q[go_i[0].id[1:0]] && u_evict.entry_q[go_i[0].id[1:0]].req_sent);
      end
      if (snoop_valid_i) begin
        assume (snoop_ready_o);
        assume (snoop_i.kind inside {OpSnpData, OpSnpInv, OpSnpCur});
      end
      if (mem_rsp_valid_i) begin
        assume (mem_rsp_i.tag < Entries);
        assume (u_evict.valid_q[mem_rsp_i.tag[1:0]]);
        assume (u_evict.entry_q[mem_rsp_i.tag[1:0]].memory_busy);
      end
    end
  end

  // Entries an allocation must leave to the claims ahead of it: k for a
  // claim of rank k, every claim for an allocation without one. A
  // device-memory line uses the reserve only as a step of a flip's walk,
  // or without a claim while no command's claim is held, because a
  // command's claims may be for host-memory lines.
  int unsigned claims_ahead;
  int unsigned reserve_kept;
  logic device_uses_reserve;
  assign claims_ahead = alloc_claimed_i ? int'(alloc_rank_i) : $countones(claims_i);
  assign device_uses_reserve = claims_device_i || (!alloc_claimed_i && (claims_i == '0));
  assign reserve_kept = (alloc_i.kind == EvictDevice && device_uses_reserve) ? 0 :
      Cfg.EvictDmReserve;

  // Properties: an allocation that the answer allows finds a free entry,
  // leaves the reserve to device lines and to a command's claims, leaves an
  // entry to every claim ahead of it, and never meets a merge on the
  // write-data RAM
  always_comb begin
    if (rst_ni) begin
      assert (u_evict.free_count_q == Entries - $countones(u_evict.valid_q));
      if (alloc_valid_i) begin
        assert (u_evict.free_valid);
        if (alloc_i.kind != EvictDevice) assert (u_evict.free_count_q > Cfg.EvictDmReserve);
        assert (u_evict.free_count_q > reserve_kept + claims_ahead);
        if (u_evict.merge_valid_q) assert (!u_evict.alloc_writes_data);
      end
    end
  end

endmodule
