// Snoop decision in S3

`include "au_assert.svh"

module au_snoop_decide
  import au_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned Banks = Cfg.NumBanks,
    localparam int unsigned SetBits = $clog2(Cfg.NumSets),
    localparam int unsigned TagBits = LineAddrWidth - SetBits,
    localparam int unsigned WayIndexWidth = $clog2(Ways)
) (
    // Snoop in S3 and what S1 and S2 found
    input logic                                           valid_i,
    input pipe_op_t                                       op_i,
    input mshr_lookup_t                                   mshr_i,
    input evict_lookup_t                                  evict_i,
    input logic                                           hit_i,
    input logic          [WayIndexWidth-1:0]              hit_way_i,
    input logic                                           error_i,
    input mesi_e         [         Ways-1:0]              states_i,
    input logic          [         Ways-1:0]              poisons_i,
    input logic          [         Ways-1:0][TagBits-1:0] tags_i,

    // Resources answered in this cycle
    input logic [Banks-1:0] bank_snoop_ready_i,
    input logic             evict_snoop_ready_i,

    // Decision toward the snoop engine
    output logic          result_valid_o,
    output snoop_result_t result_o,

    // Requests of the decision
    output logic         array_snoop_valid_o,
    output array_snoop_t array_snoop_o,
    output logic         evict_snoop_valid_o,
    output evict_snoop_t evict_snoop_o,
    output logic         mshr_snoop_valid_o,

    // Tag update for S4
    output logic                      tag_write_o,
    output logic  [WayIndexWidth-1:0] tag_way_o,
    output mesi_e                     tag_state_o,
    output logic                      tag_poison_o
);

  logic [WayIndexWidth-1:0] mshr_way;
  logic mshr_line_held;
  logic [WayIndexWidth-1:0] way;
  mesi_e found;
  logic bank_ok;
  logic take;
  logic downgrade;

  snoop_action_e action;
  logic plan_tag_write;

  assign mshr_way = mshr_i.way[WayIndexWidth-1:0];
  assign bank_ok = bank_snoop_ready_i[op_i.addr[$clog2(Banks)-1:0]];
  assign take = (op_i.kind == OpSnpInv);
  assign downgrade = (op_i.kind == OpSnpData);

  // An upgrade in place still holds its line in S in the reserved way
  assign mshr_line_held = !mshr_i.no_way && (states_i[mshr_way] != StateI) &&
      (tags_i[mshr_way] == op_i.addr[LineAddrWidth-1:SetBits]);

  // Find the state the snoop answers from, in the order of the owners
  always_comb begin
    action = SnoopAnswer;
    found = StateI;
    way = hit_way_i;
    if (error_i) begin
      // S4 writes the corrected set and the snoop runs again
      action = SnoopRetry;
    end else if (mshr_i.hit) begin
      if (mshr_i.has_go) begin
        action = SnoopWait;
      end else if (mshr_line_held) begin
        // Before its GO the MSHR does not own the line
        found = states_i[mshr_way];
        way   = mshr_way;
      end
    end else if (evict_i.hit) begin
      action = evict_snoop_ready_i ? SnoopToEvict : SnoopStageWait;
    end else if (hit_i) begin
      found = states_i[hit_way_i];
      if (found == StateM) begin
        action = bank_ok ? SnoopArrayData : SnoopRetry;
      end
    end
  end

  // Tag update: SnpInv drops the line, SnpData leaves S, SnpCur changes nothing
  always_comb begin
    plan_tag_write = 1'b0;
    tag_state_o = StateI;
    if ((action == SnoopAnswer || action == SnoopArrayData) && (found != StateI)) begin
      if (take) begin
        plan_tag_write = 1'b1;
        tag_state_o = StateI;
      end else if (downgrade && (found != StateS)) begin
        plan_tag_write = 1'b1;
        tag_state_o = StateS;
      end
    end
  end

  assign tag_write_o = valid_i && plan_tag_write;
  assign tag_way_o = way;
  assign tag_poison_o = poisons_i[way];

  // Outputs
  assign result_valid_o = valid_i;
  assign result_o = '{tracker: op_i.tracker, action: action, state: found};

  assign array_snoop_valid_o = valid_i && (action == SnoopArrayData);
  assign array_snoop_o = '{
          addr: op_i.addr,
          way: way_t'(hit_way_i),
          poisoned: poisons_i[hit_way_i],
          tracker: op_i.tracker
      };

  assign evict_snoop_valid_o = valid_i && (action == SnoopToEvict);
  assign evict_snoop_o = '{
          id: evict_i.id,
          addr: op_i.addr,
          kind: op_i.kind,
          tracker: op_i.tracker
      };

  assign mshr_snoop_valid_o = valid_i && (action == SnoopWait);

  // Assertions. The checks on the decision are clocked in the tag pipeline,
  // so that they hold off while the stage registers are in reset.
  `AU_ASSERT_INIT(banks_power_of_two, (Banks >= 1) && ((Banks & (Banks - 1)) == 0))

endmodule
