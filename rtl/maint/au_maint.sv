// Maintenance engine

`include "au_assert.svh"

module au_maint
  import au_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commands from the register block
    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  maint_cmd_t    cmd_i,
    output maint_status_t status_o,

    // Walker client
    output logic      walk_req_valid_o,
    input  logic      walk_req_ready_i,
    output walk_req_t walk_req_o,
    input  logic      walk_done_i
);

  typedef enum logic [1:0] {
    MaintIdle,
    MaintSetup,
    MaintRequest,
    MaintWalk
  } maint_state_e;

  localparam line_addr_t AllLines = '1;

  maint_state_e state_d, state_q;
  maint_cmd_t cmd_d, cmd_q;
  walk_req_t walk_d, walk_q;
  logic done_d, done_q;
  logic [LineAddrWidth:0] end_sum;
  logic cmd_fire;
  logic cmd_empty;

  assign cmd_ready_o = (state_q == MaintIdle);
  assign cmd_fire = cmd_valid_i && cmd_ready_o;

  // Clip a range that runs past the top of the address space
  assign end_sum = {1'b0, cmd_q.base} + {1'b0, cmd_q.lines} - 1'b1;
  assign cmd_empty = (cmd_q.op == MaintNone) || (!cmd_q.whole && (cmd_q.lines == '0));

  always_comb begin
    state_d = state_q;
    cmd_d   = cmd_q;
    walk_d  = walk_q;
    done_d  = 1'b0;

    case (state_q)
      MaintIdle: begin
        if (cmd_fire) begin
          state_d = MaintSetup;
          cmd_d   = cmd_i;
        end
      end

      // Clean keeps lines, both invalidates write back dirty lines and drop them
      MaintSetup: begin
        walk_d.kind = (cmd_q.op == MaintClean) ? OpWalkClean : OpWalkFlush;
        if (cmd_q.whole) begin
          walk_d.base = '0;
          walk_d.last = AllLines;
        end else begin
          walk_d.base = cmd_q.base;
          walk_d.last = end_sum[LineAddrWidth] ? AllLines : end_sum[LineAddrWidth-1:0];
        end
        if (cmd_empty) begin
          state_d = MaintIdle;
          done_d  = 1'b1;
        end else begin
          state_d = MaintRequest;
        end
      end

      MaintRequest: begin
        if (walk_req_ready_i) begin
          state_d = MaintWalk;
        end
      end

      MaintWalk: begin
        if (walk_done_i) begin
          state_d = MaintIdle;
          done_d  = 1'b1;
        end
      end

      default: state_d = MaintIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MaintIdle;
      cmd_q   <= '0;
      walk_q  <= '0;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      cmd_q   <= cmd_d;
      walk_q  <= walk_d;
      done_q  <= done_d;
    end
  end

  assign walk_req_valid_o = (state_q == MaintRequest);
  assign walk_req_o = walk_q;
  assign status_o.busy = (state_q != MaintIdle);
  assign status_o.done = done_q;

  // Assertions
  `AU_ASSERT_KNOWN(known_outputs, {cmd_ready_o, walk_req_valid_o, status_o})
  `AU_ASSERT_STABLE_VALID(walk_request_stable, walk_req_valid_o, walk_req_ready_i, walk_req_o)
  `AU_ASSERT(done_only_when_walking, walk_done_i |-> (state_q == MaintWalk))
  `AU_ASSERT(range_ordered, walk_req_valid_o |-> (walk_req_o.last >= walk_req_o.base))

endmodule
