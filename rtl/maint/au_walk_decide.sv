// Walk step S3 decision

`include "au_assert.svh"

module au_walk_decide
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned Banks = Cfg.NumBanks,
    localparam int unsigned SetBits = $clog2(Cfg.NumSets),
    localparam int unsigned TagBits = LineAddrWidth - SetBits,
    localparam int unsigned WayIndexWidth = $clog2(Ways)
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk range and the raw tags of the set in S2
    input walk_range_t                            range_i,
    input logic        [SetBits-1:0]              s2_set_i,
    input logic        [   Ways-1:0][TagBits-1:0] s2_tags_i,

    // Set held for a waiting step, and the hold seen by the operation in S3
    input  logic       hold_i,
    input  line_addr_t hold_addr_i,
    output logic       set_held_o,

    // Claims of steps that wait for an eviction entry, and the step in S2
    input walk_claims_t claims_i,
    input walk_ranks_t  ranks_i,
    input slot_t        s2_slot_i,

    // Walk step in S3 and what S1 and S2 found
    input logic                                          valid_i,
    input pipe_op_t                                      op_i,
    input mshr_lookup_t                                  mshr_i,
    input logic                                          hit_i,
    input logic         [WayIndexWidth-1:0]              hit_way_i,
    input logic                                          error_i,
    input mesi_e        [         Ways-1:0]              states_i,
    input logic         [         Ways-1:0]              poisons_i,
    input logic         [         Ways-1:0][TagBits-1:0] tags_i,
    input logic         [         Ways-1:0]              way_window_i,

    // Resources answered in this cycle
    input evict_ready_t             evict_alloc_ready_i,
    input evict_id_t                evict_alloc_id_i,
    input logic         [Banks-1:0] bank_ready_i,

    // Decision
    output pipe_result_t                     result_o,
    output logic                             evict_alloc_valid_o,
    output evict_alloc_t                     evict_alloc_o,
    output logic                             array_req_valid_o,
    output array_req_t                       array_req_o,
    output logic                             tag_write_o,
    output logic         [WayIndexWidth-1:0] tag_way_o,
    output mesi_e                            tag_state_o,
    output logic                             wb_valid_o,
    output line_addr_t                       wb_addr_o
);

  logic [Ways-1:0] in_range_d, in_range_q;
  logic by_set_q;
  logic blocked_q;
  logic set_held_q;
  logic claimed_d, claimed_q;
  logic [WalkRankBits-1:0] rank_d, rank_q;
  logic flush;
  logic [SetBits-1:0] set;
  logic [Ways-1:0] reserved;
  logic [Ways-1:0] granule_reserved;
  logic [Ways-1:0] needs_work;
  logic [Ways-1:0] set_work;
  logic set_found;
  logic [WayIndexWidth-1:0] set_way;
  logic [Ways-1:0] others;
  logic found;
  logic [WayIndexWidth-1:0] way;
  mesi_e state;
  logic device;
  logic leaves;
  line_addr_t line;
  logic wait_mshr;
  logic reads_data;
  logic evict_ready;
  logic bank_ok;
  logic resources_ok;
  logic act;

  // Compare the ways of the S2 set with the range, one stage ahead. The
  // walker holds its range from its request until every step is done, so the
  // registered result always belongs to the step in S3.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      in_range_d[w] = ({s2_tags_i[w], s2_set_i} >= range_i.base) &&
          ({s2_tags_i[w], s2_set_i} <= range_i.last);
    end
  end

  // Read the claim of the step in S2. A step's claim changes only with its
  // own result, so it cannot change while the step is in the pipeline.
  always_comb begin
    claimed_d = 1'b0;
    rank_d = '0;
    for (int step = 0; step < WalkSteps; step++) begin
      if (s2_slot_i == slot_t'(step)) begin
        claimed_d = claims_i[step];
        rank_d = ranks_i[step];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_range_q <= '0;
      by_set_q   <= 1'b0;
      blocked_q  <= 1'b0;
      set_held_q <= 1'b0;
      claimed_q  <= 1'b0;
      rank_q     <= '0;
    end else begin
      in_range_q <= in_range_d;
      by_set_q   <= range_i.by_set;
      blocked_q  <= range_i.blocked;
      set_held_q <= hold_i && (hold_addr_i[SetBits-1:0] == s2_set_i);
      claimed_q  <= claimed_d;
      rank_q     <= rank_d;
    end
  end

  assign set_held_o = set_held_q;

  assign flush = (op_i.kind == OpWalkFlush);
  assign set = op_i.addr[SetBits-1:0];
  assign reserved = mshr_i.reserved_ways[Ways-1:0];
  assign granule_reserved = mshr_i.granule_ways[Ways-1:0];
  assign bank_ok = bank_ready_i[op_i.addr[$clog2(Banks)-1:0]];

  // Ways that hold a line the walk must handle: modified for a clean, valid
  // for a flush
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      needs_work[w] = !reserved[w] && (states_i[w] != StateI) && (flush || (states_i[w] == StateM));
      set_work[w] = needs_work[w] && in_range_q[w];
    end
  end

  au_prio_enc #(
      .Width(Ways)
  ) u_first (
      .request_i(set_work),
      .valid_o  (set_found),
      .index_o  (set_way)
  );

  always_comb begin
    others = set_work;
    others[set_way] = 1'b0;
  end

  // A line step handles its own line, a set step the first matching way. A
  // miss in flight on the line, or on any way of the set, makes the step wait.
  // A set step of a flip waits only for misses to its own granule, because
  // waiting for a host-memory miss would make the flip wait for the host. The
  // way of any other miss is filled with a line outside the granule, and the
  // line it displaces has already been dropped or handed to the eviction
  // buffer, which the flip waits for after its walk.
  always_comb begin
    if (by_set_q) begin
      wait_mshr = blocked_q ? (granule_reserved != '0) : (reserved != '0);
      found = set_found;
      way = set_way;
    end else begin
      wait_mshr = mshr_i.hit;
      found = hit_i && needs_work[hit_way_i];
      way = hit_way_i;
    end
  end

  assign state = states_i[way];
  assign device = way_window_i[way];
  assign line = {tags_i[way], set};

  // Dirty lines and E lines read their data, the latter for a CleanEvict. A
  // line of the window is a device-bias line: only a dirty one leaves, to
  // memory, and a clean one is dropped without a message.
  assign leaves = !device || (state == StateM);
  assign reads_data = (state == StateM) || ((state == StateE) && !device);
  // A step with a claim may take an entry kept from the others, once the
  // older claims are served. A command's step leaves the device-memory
  // reserve whatever its line, because an older claim may be for a
  // host-memory line, and only a flip's walk takes the reserve. A walk step
  // never carries write data.
  always_comb begin
    if (claimed_q) begin
      evict_ready = (device && blocked_q) ? evict_alloc_ready_i.claimed_device[rank_q] :
          evict_alloc_ready_i.claimed_host[rank_q];
    end else begin
      evict_ready = device ? evict_alloc_ready_i.device : evict_alloc_ready_i.host;
    end
  end

  assign resources_ok = (!leaves || evict_ready) && (!reads_data || bank_ok);
  assign act = valid_i && !error_i && !wait_mshr && found && resources_ok;

  // Hand the line to the eviction buffer and invalidate the way. A clean
  // keeps a device-bias line in E, as its copy in memory is now current.
  always_comb begin
    evict_alloc_o = '0;
    evict_alloc_o.addr = line;
    evict_alloc_o.kind = device ? EvictDevice : (state == StateM) ? EvictDirty :
        (state == StateE) ? EvictClean : EvictCleanNoData;
    evict_alloc_o.mask = device ? '1 : '0;
    evict_alloc_o.data_from_array = reads_data;
    evict_alloc_o.poison = poisons_i[way];
    array_req_o = '0;
    array_req_o.kind = ArrayVictim;
    array_req_o.addr = line;
    array_req_o.way = way_t'(way);
    array_req_o.poisoned = poisons_i[way];
    array_req_o.evict = evict_alloc_id_i;
  end

  assign evict_alloc_valid_o = act && leaves;
  assign array_req_valid_o = act && reads_data;
  assign tag_write_o = act;
  assign tag_way_o = way;
  assign tag_state_o = (device && !flush) ? StateE : StateI;
  assign wb_valid_o = act && leaves;
  assign wb_addr_o = line;

  // Outcome: done, again at once for more ways, or again later for a resource
  always_comb begin
    result_o = '0;
    result_o.op = op_i;
    result_o.op.way = way_t'(way);
    result_o.outcome = OutcomeDone;
    result_o.reason = WaitNone;
    if (error_i) begin
      result_o.outcome = OutcomeRetry;
    end else if (wait_mshr) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitMshr;
    end else if (found && leaves && !evict_ready) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitEvict;
    end else if (found && !resources_ok) begin
      result_o.outcome = OutcomeRetry;
      result_o.reason  = WaitBank;
    end else if (by_set_q && found && (others != '0)) begin
      result_o.outcome = OutcomeRetry;
    end
  end

  // Assertions. The checks on the decision are clocked in the tag pipeline,
  // so that they hold off while the stage registers are in reset.
  `AU_ASSERT_INIT(walk_banks_power_of_two, (Banks >= 1) && ((Banks & (Banks - 1)) == 0))
  `AU_ASSERT(
      claimed_step_in_rank,
      (evict_alloc_valid_o && claimed_q) |-> ((device && blocked_q) ? evict_alloc_ready_i.claimed_device[rank_q] : evict_alloc_ready_i.claimed_host[rank_q]))
  `AU_ASSERT(
      unclaimed_step_open,
      (evict_alloc_valid_o && !claimed_q) |-> (device ? evict_alloc_ready_i.device : evict_alloc_ready_i.host))

endmodule
