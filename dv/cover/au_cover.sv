// Test plan cover points

// Snoop against the line's state as S3 decides it
module au_cover_snoop_state
  import au_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     valid_i,
    input op_kind_e kind_i,
    input logic     error_i,
    input logic     mshr_hit_i,
    input logic     mshr_has_go_i,
    input logic     line_held_i,
    input logic     evict_hit_i,
    input logic     hit_i,
    input mesi_e    found_i
);

  logic array;
  logic before_go;
  logic after_go;
  logic upgrade;
  logic data;
  logic inv;
  logic cur;

  assign array = valid_i && !error_i && !mshr_hit_i && !evict_hit_i;
  assign before_go = valid_i && !error_i && mshr_hit_i && !mshr_has_go_i && !line_held_i;
  assign after_go = valid_i && !error_i && mshr_hit_i && mshr_has_go_i;
  assign upgrade = valid_i && !error_i && mshr_hit_i && !mshr_has_go_i && line_held_i;
  assign data = (kind_i == OpSnpData);
  assign inv = (kind_i == OpSnpInv);
  assign cur = (kind_i == OpSnpCur);

  // Stable states in the array
  snp_data_state_i_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && data && !hit_i);
  snp_data_state_s_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && data && hit_i && found_i == StateS);
  snp_data_state_e_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && data && hit_i && found_i == StateE);
  snp_data_state_m_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && data && hit_i && found_i == StateM);
  snp_inv_state_i_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && inv && !hit_i);
  snp_inv_state_s_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && inv && hit_i && found_i == StateS);
  snp_inv_state_e_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && inv && hit_i && found_i == StateE);
  snp_inv_state_m_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && inv && hit_i && found_i == StateM);
  snp_cur_state_i_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && cur && !hit_i);
  snp_cur_state_s_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && cur && hit_i && found_i == StateS);
  snp_cur_state_e_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && cur && hit_i && found_i == StateE);
  snp_cur_state_m_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      array && cur && hit_i && found_i == StateM);

  // Misses in flight and upgrades in place
  snp_data_mshr_before_go_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      before_go && data);
  snp_data_mshr_after_go_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      after_go && data);
  snp_data_upgrade_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      upgrade && data);
  snp_inv_mshr_before_go_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      before_go && inv);
  snp_inv_mshr_after_go_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      after_go && inv);
  snp_inv_upgrade_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      upgrade && inv);
  snp_cur_mshr_before_go_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      before_go && cur);
  snp_cur_mshr_after_go_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      after_go && cur);
  snp_cur_upgrade_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      upgrade && cur);

endmodule

// Snoop against each kind of eviction entry, and a full buffer
module au_cover_evict
  import au_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         snoop_valid_i,
    input logic         snoop_match_i,
    input op_kind_e     snoop_kind_i,
    input evict_kind_e  entry_kind_i,
    input evict_ready_t alloc_ready_i
);

  logic data;
  logic inv;
  logic cur;

  assign data = snoop_valid_i && snoop_match_i && (snoop_kind_i == OpSnpData);
  assign inv = snoop_valid_i && snoop_match_i && (snoop_kind_i == OpSnpInv);
  assign cur = snoop_valid_i && snoop_match_i && (snoop_kind_i == OpSnpCur);

  snp_data_clean_evict_no_data_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      data && entry_kind_i == EvictCleanNoData);
  snp_data_clean_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      data && entry_kind_i == EvictClean);
  snp_data_dirty_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      data && entry_kind_i == EvictDirty);
  snp_data_itomwr_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      data && entry_kind_i == EvictItoMWr);
  snp_inv_clean_evict_no_data_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      inv && entry_kind_i == EvictCleanNoData);
  snp_inv_clean_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      inv && entry_kind_i == EvictClean);
  snp_inv_dirty_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      inv && entry_kind_i == EvictDirty);
  snp_inv_itomwr_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      inv && entry_kind_i == EvictItoMWr);
  snp_cur_clean_evict_no_data_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      cur && entry_kind_i == EvictCleanNoData);
  snp_cur_clean_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      cur && entry_kind_i == EvictClean);
  snp_cur_dirty_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      cur && entry_kind_i == EvictDirty);
  snp_cur_itomwr_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      cur && entry_kind_i == EvictItoMWr);

  // Full for host lines, claimed or not
  evict_buffer_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_ready_i.claimed_host[0]);

endmodule

// Merge list and MSHR file
module au_cover_mshr (
    input logic clk_i,
    input logic rst_ni,
    input logic merge_last_i,
    input logic alloc_ready_i,
    input logic alloc_upgrade_i
);

  merge_list_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      merge_last_i);
  mshr_file_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_ready_i);
  mshr_upgrade_alloc_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_upgrade_i);

endmodule

// Replay queue, and an operation blocked on a granule woken by the flip end
module au_cover_replay #(
    parameter int unsigned Slots = 16
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                [Slots-1:0] valid_i,
    input logic                [Slots-1:0] busy_i,
    input au_pkg::wait_reason_e [Slots-1:0] reason_i,
    input logic                            flip_end_i
);

  logic [Slots-1:0] granule_wait;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      granule_wait[slot] = valid_i[slot] && !busy_i[slot] &&
          (reason_i[slot] == au_pkg::WaitGranule);
    end
  end

  replay_queue_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i == '1);
  granule_wait_woken_by_flip_end_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      flip_end_i && (|granule_wait));

endmodule

// Bank queue
module au_cover_bank_queue (
    input logic clk_i,
    input logic rst_ni,
    input logic full_i
);

  bank_queue_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);

endmodule

// Flip paths
module au_cover_flip (
    input logic clk_i,
    input logic rst_ni,
    input logic ending_i,
    input logic to_device_i,
    input logic software_i,
    input logic cancel_i
);

  flip_to_host_by_home_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ending_i && !to_device_i && !software_i);
  flip_to_host_by_software_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ending_i && !to_device_i && software_i);
  flip_to_device_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ending_i && to_device_i && !cancel_i);
  flip_to_device_cancelled_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ending_i && to_device_i && cancel_i);

endmodule

// M2S opcodes against the granule's bias, as the bias lookup answers
module au_cover_dm_home
  import au_dm_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        answer_i,
    input logic        device_i,
    input track_kind_e kind_i,
    input logic        caching_i,
    input logic        full_i
);

  logic host;
  logic device;

  assign host = answer_i && !device_i;
  assign device = answer_i && device_i;

  m2s_mem_rd_host_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && kind_i == TrackRead && !caching_i);
  m2s_mem_rd_caching_host_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && kind_i == TrackRead && caching_i);
  m2s_mem_inv_host_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && kind_i == TrackInv);
  m2s_mem_wr_host_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && kind_i == TrackWrite && full_i);
  m2s_mem_wr_ptl_host_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && kind_i == TrackWrite && !full_i);
  m2s_mem_rd_device_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      device && kind_i == TrackRead && !caching_i);
  m2s_mem_rd_caching_device_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      device && kind_i == TrackRead && caching_i);
  m2s_mem_inv_device_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      device && kind_i == TrackInv);
  m2s_mem_wr_device_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      device && kind_i == TrackWrite && full_i);
  m2s_mem_wr_ptl_device_bias_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      device && kind_i == TrackWrite && !full_i);

endmodule

// Error classes logged, and a saturated counter
module au_cover_errlog
  import au_pkg::*;
  import au_regs_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic       [  ErrSources-1:0]     err_valid_i,
    input err_event_t [  ErrSources-1:0]     err_i,
    input err_count_t [  ErrClasses-1:0]     count_i
);

  logic [ErrClasses-1:0] logged;
  logic saturated;

  always_comb begin
    logged = '0;
    saturated = 1'b0;
    for (int source = 0; source < ErrSources; source++) begin
      if (err_valid_i[source]) begin
        logged[err_i[source].cls] = 1'b1;
      end
    end
    for (int cls = 0; cls < ErrClasses; cls++) begin
      saturated |= (count_i[cls] == '1);
    end
  end

  err_tag_corrected_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrTagCorrected]);
  err_tag_fatal_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrTagFatal]);
  err_data_corrected_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrDataCorrected]);
  err_data_uncorrectable_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrDataUncorrectable]);
  err_victim_poisoned_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrVictimPoisoned]);
  err_poisoned_fill_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrPoisonedFill]);
  err_go_error_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrGoError]);
  err_protocol_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrProtocol]);
  err_memory_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      logged[ErrMemory]);
  err_counter_saturated_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      saturated);

endmodule

// Maintenance commands
module au_cover_maint
  import au_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       take_i,
    input maint_cmd_t cmd_i
);

  maint_clean_range_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && cmd_i.op == MaintClean && !cmd_i.whole);
  maint_clean_whole_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && cmd_i.op == MaintClean && cmd_i.whole);
  maint_invalidate_range_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && cmd_i.op == MaintInvalidate && !cmd_i.whole);
  maint_invalidate_whole_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && cmd_i.op == MaintInvalidate && cmd_i.whole);
  maint_clean_invalidate_range_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && cmd_i.op == MaintCleanInvalidate && !cmd_i.whole);
  maint_clean_invalidate_whole_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && cmd_i.op == MaintCleanInvalidate && cmd_i.whole);

endmodule

// Messages at the block's channels, policies at its ports, and credits
module au_cover_channels
  import au_pkg::*;
  import au_cxl_pkg::*;
#(
    parameter int unsigned Ports = 1,
    parameter int unsigned ReqLanes = 1,
    parameter int unsigned RspLanes = 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic     [   Ports-1:0] op_valid_i,
    input logic     [   Ports-1:0] op_ready_i,
    input line_op_t [   Ports-1:0] op_i,
    input logic     [ReqLanes-1:0] d2h_req_valid_i,
    input d2h_req_t [ReqLanes-1:0] d2h_req_i,
    input logic                    d2h_rsp_valid_i,
    input d2h_rsp_t                d2h_rsp_i,
    input logic                    d2h_data_valid_i,
    input logic     [RspLanes-1:0] h2d_rsp_valid_i,
    input h2d_rsp_t [RspLanes-1:0] h2d_rsp_i,
    input logic                    h2d_req_valid_i,
    input logic                    h2d_data_valid_i,
    input logic                    m2s_req_valid_i,
    input logic                    m2s_rwd_valid_i,
    input logic                    s2m_ndr_valid_i,
    input logic                    s2m_drs_valid_i,
    input logic                    d2h_req_empty_i,
    input logic                    d2h_rsp_empty_i,
    input logic                    d2h_data_empty_i,
    input logic                    s2m_ndr_empty_i,
    input logic                    s2m_drs_empty_i
);

  logic [15:0] req_seen;
  logic [7:0] rsp_seen;
  logic [3:0] go_seen;
  logic [3:0] go_state_seen;
  logic [3:0] read_policy;
  logic [3:0] write_policy;
  logic d2h_req_moves;
  logic h2d_moves;

  always_comb begin
    req_seen = '0;
    go_seen = '0;
    go_state_seen = '0;
    rsp_seen = '0;
    read_policy = '0;
    write_policy = '0;
    for (int lane = 0; lane < ReqLanes; lane++) begin
      if (d2h_req_valid_i[lane]) begin
        req_seen[d2h_req_i[lane].opcode] = 1'b1;
      end
    end
    for (int lane = 0; lane < RspLanes; lane++) begin
      if (h2d_rsp_valid_i[lane]) begin
        go_seen[h2d_rsp_i[lane].opcode] = 1'b1;
        if (h2d_rsp_i[lane].opcode == H2dGo) begin
          go_state_seen[h2d_rsp_i[lane].state] = 1'b1;
        end
      end
    end
    if (d2h_rsp_valid_i) begin
      rsp_seen[d2h_rsp_i.opcode] = 1'b1;
    end
    for (int port = 0; port < Ports; port++) begin
      if (op_valid_i[port] && op_ready_i[port]) begin
        if (op_i[port].write) begin
          write_policy[op_i[port].policy] = 1'b1;
        end else begin
          read_policy[op_i[port].policy] = 1'b1;
        end
      end
    end
  end

  assign d2h_req_moves = |d2h_req_valid_i;
  assign h2d_moves = h2d_req_valid_i || (|h2d_rsp_valid_i) || h2d_data_valid_i;

  // D2H requests
  d2h_rd_curr_c: cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen[D2hRdCurr]);
  d2h_rd_shared_c: cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen[D2hRdShared]);
  d2h_rd_own_c: cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen[D2hRdOwn]);
  d2h_rd_own_no_data_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_seen[D2hRdOwnNoData]);
  d2h_itomwr_c: cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen[D2hItoMWr]);
  d2h_clean_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_seen[D2hCleanEvict]);
  d2h_clean_evict_no_data_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_seen[D2hCleanEvictNoData]);
  d2h_dirty_evict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_seen[D2hDirtyEvict]);

  // GO types and granted states
  go_state_i_c: cover property (@(posedge clk_i) disable iff (!rst_ni) go_state_seen[StateI]);
  go_state_s_c: cover property (@(posedge clk_i) disable iff (!rst_ni) go_state_seen[StateS]);
  go_state_e_c: cover property (@(posedge clk_i) disable iff (!rst_ni) go_state_seen[StateE]);
  go_state_m_c: cover property (@(posedge clk_i) disable iff (!rst_ni) go_state_seen[StateM]);
  go_write_pull_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      go_seen[H2dGoWritePull]);
  go_write_pull_drop_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      go_seen[H2dGoWritePullDrop]);
  go_err_c: cover property (@(posedge clk_i) disable iff (!rst_ni) go_seen[H2dGoErr]);

  // Snoop responses
  rsp_i_hit_i_c: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_seen[RspIHitI]);
  rsp_v_hit_v_c: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_seen[RspVHitV]);
  rsp_i_hit_se_c: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_seen[RspIHitSE]);
  rsp_s_hit_se_c: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_seen[RspSHitSE]);
  rsp_s_fwd_m_c: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_seen[RspSFwdM]);
  rsp_i_fwd_m_c: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_seen[RspIFwdM]);
  rsp_v_fwd_v_c: cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_seen[RspVFwdV]);

  // AxCACHE policies
  read_write_back_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_policy[PolicyWriteBack]);
  read_streaming_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_policy[PolicyStreaming]);
  read_direct_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_policy[PolicyDirect]);
  write_write_back_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_policy[PolicyWriteBack]);
  write_streaming_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_policy[PolicyStreaming]);
  write_direct_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_policy[PolicyDirect]);

  // Credit channels of the block at zero while another moves
  d2h_req_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      d2h_req_empty_i && (d2h_rsp_valid_i || d2h_data_valid_i || h2d_moves));
  d2h_rsp_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      d2h_rsp_empty_i && (d2h_req_moves || d2h_data_valid_i || h2d_moves));
  d2h_data_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      d2h_data_empty_i && (d2h_req_moves || d2h_rsp_valid_i || h2d_moves));
  s2m_ndr_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2m_ndr_empty_i && (s2m_drs_valid_i || m2s_req_valid_i || m2s_rwd_valid_i ||
                          d2h_req_moves));
  s2m_drs_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2m_drs_empty_i && (s2m_ndr_valid_i || m2s_req_valid_i || m2s_rwd_valid_i ||
                          d2h_req_moves));

endmodule

// Credit channels of the host at zero while another moves
module au_cover_host_credits #(
    parameter int unsigned ReqLanes = 1,
    parameter int unsigned RspLanes = 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input int unsigned         h2d_req_credits_i,
    input int unsigned         h2d_rsp_credits_i,
    input int unsigned         h2d_data_credits_i,
    input logic [ReqLanes-1:0] d2h_req_valid_i,
    input logic                d2h_rsp_valid_i,
    input logic                d2h_data_valid_i,
    input logic                h2d_req_valid_i,
    input logic [RspLanes-1:0] h2d_rsp_valid_i,
    input logic                h2d_data_valid_i
);

  logic moves_d2h;

  assign moves_d2h = (|d2h_req_valid_i) || d2h_rsp_valid_i || d2h_data_valid_i;

  h2d_req_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      h2d_req_credits_i == 0 && (moves_d2h || (|h2d_rsp_valid_i) || h2d_data_valid_i));
  h2d_rsp_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      h2d_rsp_credits_i == 0 && (moves_d2h || h2d_req_valid_i || h2d_data_valid_i));
  h2d_data_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      h2d_data_credits_i == 0 && (moves_d2h || h2d_req_valid_i || (|h2d_rsp_valid_i)));

endmodule

module au_cover_m2s_credits (
    input logic        clk_i,
    input logic        rst_ni,
    input int unsigned req_credits_i,
    input int unsigned rwd_credits_i,
    input logic        m2s_req_valid_i,
    input logic        m2s_rwd_valid_i,
    input logic        s2m_ndr_valid_i,
    input logic        s2m_drs_valid_i
);

  m2s_req_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_credits_i == 0 && (m2s_rwd_valid_i || s2m_ndr_valid_i || s2m_drs_valid_i));
  m2s_rwd_no_credit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rwd_credits_i == 0 && (m2s_req_valid_i || s2m_ndr_valid_i || s2m_drs_valid_i));

endmodule

// Bind the cover points into the units and the channel models
bind au_tag_pipe au_cover_snoop_state u_cover_snoop_state (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (u_snoop_decide.valid_i),
    .kind_i       (u_snoop_decide.op_i.kind),
    .error_i      (u_snoop_decide.error_i),
    .mshr_hit_i   (u_snoop_decide.mshr_i.hit),
    .mshr_has_go_i(u_snoop_decide.mshr_i.has_go),
    .line_held_i  (u_snoop_decide.mshr_line_held),
    .evict_hit_i  (u_snoop_decide.evict_i.hit),
    .hit_i        (u_snoop_decide.hit_i),
    .found_i      (u_snoop_decide.found)
);

bind au_evict au_cover_evict u_cover_evict (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .snoop_valid_i(snoop_valid_q),
    .snoop_match_i(snoop_match),
    .snoop_kind_i (snoop_q.kind),
    .entry_kind_i (entry_q[snoop_index].kind),
    .alloc_ready_i(alloc_ready_o)
);

bind au_mshr au_cover_mshr u_cover_mshr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .merge_last_i   (merge_fire && (32'(u_alloc.merge_position) == Cfg.MshrMerges - 1)),
    .alloc_ready_i  (alloc_ready_o),
    .alloc_upgrade_i(alloc_fire && alloc_i.upgrade)
);

bind au_req_replay au_cover_replay #(
    .Slots(Slots)
) u_cover_replay (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (valid_q),
    .busy_i    (busy_q),
    .reason_i  (reason_q),
    .flip_end_i(flip_end_valid_i)
);

bind au_data_queue au_cover_bank_queue u_cover_bank_queue (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .full_i(count_q == FullCount)
);

bind au_bias_flip au_cover_flip u_cover_flip (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ending_i   (state_q == FlipEnd),
    .to_device_i(to_device_q),
    .software_i (software_q),
    .cancel_i   (cancel_q)
);

bind au_dm_home au_cover_dm_home u_cover_dm_home (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .answer_i (answer_valid && !outside_q[answer_tracker]),
    .device_i (home_lookup_device_i),
    .kind_i   (kind_q[answer_tracker]),
    .caching_i(caching_q[answer_tracker]),
    .full_i   (mask_q[answer_tracker] == '1)
);

bind au_regs_errlog au_cover_errlog u_cover_errlog (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .err_valid_i(err_valid_i),
    .err_i      (err_i),
    .count_i    (count_q)
);

bind au_maint au_cover_maint u_cover_maint (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .take_i(cmd_valid_i && cmd_ready_o),
    .cmd_i (cmd_i)
);

bind au_dcoh au_cover_channels #(
    .Ports   (Ports),
    .ReqLanes(ReqLanes),
    .RspLanes(RspLanes)
) u_cover_channels (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .op_valid_i      (port_op_valid),
    .op_ready_i      (port_op_ready),
    .op_i            (port_op),
    .d2h_req_valid_i (d2h_req_valid_o),
    .d2h_req_i       (d2h_req_o),
    .d2h_rsp_valid_i (d2h_rsp_valid_o),
    .d2h_rsp_i       (d2h_rsp_o),
    .d2h_data_valid_i(d2h_data_valid_o),
    .h2d_rsp_valid_i (h2d_rsp_valid_i),
    .h2d_rsp_i       (h2d_rsp_i),
    .h2d_req_valid_i (h2d_req_valid_i),
    .h2d_data_valid_i(h2d_data_valid_i),
    .m2s_req_valid_i (m2s_req_valid_i),
    .m2s_rwd_valid_i (m2s_rwd_valid_i),
    .s2m_ndr_valid_i (s2m_ndr_valid_o),
    .s2m_drs_valid_i (s2m_drs_valid_o),
    .d2h_req_empty_i (u_host_agent.u_req_credits.available_o == '0),
    .d2h_rsp_empty_i (u_host_agent.u_rsp_credits.available_o == '0),
    .d2h_data_empty_i(u_host_agent.u_data_credits.available_o == '0),
    .s2m_ndr_empty_i (u_dm_home.u_send.u_ndr_credits.available_o == '0),
    .s2m_drs_empty_i (u_dm_home.u_send.u_drs_credits.available_o == '0)
);

bind au_tb_cxl au_cover_host_credits #(
    .ReqLanes(ReqLanes),
    .RspLanes(RspLanes)
) u_cover_host_credits (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .h2d_req_credits_i (h2d_req_credits),
    .h2d_rsp_credits_i (h2d_rsp_credits),
    .h2d_data_credits_i(h2d_data_credits),
    .d2h_req_valid_i   (d2h_req_valid_i),
    .d2h_rsp_valid_i   (d2h_rsp_valid_i),
    .d2h_data_valid_i  (d2h_data_valid_i),
    .h2d_req_valid_i   (h2d_req_valid_o),
    .h2d_rsp_valid_i   (h2d_rsp_valid_o),
    .h2d_data_valid_i  (h2d_data_valid_o)
);

bind au_tb_m2s au_cover_m2s_credits u_cover_m2s_credits (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_credits_i  (req_credits),
    .rwd_credits_i  (rwd_credits),
    .m2s_req_valid_i(m2s_req_valid_o),
    .m2s_rwd_valid_i(m2s_rwd_valid_o),
    .s2m_ndr_valid_i(s2m_ndr_valid_i),
    .s2m_drs_valid_i(s2m_drs_valid_i)
);
