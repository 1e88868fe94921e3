// APB front end of the register block

`include "au_assert.svh"

module au_regs_apb
  import au_regs_pkg::*;
(
    input logic pclk_i,
    input logic presetn_i,
    input logic rst_ni,

    // APB slave
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic      [ApbAddrWidth-1:0] paddr_i,
    input  reg_data_t                    pwdata_i,
    input  reg_strb_t                    pstrb_i,
    output logic                         pready_o,
    output reg_data_t                    prdata_o,
    output logic                         pslverr_o,

    // Handshake toward the core
    output logic     req_o,
    output reg_req_t req_data_o,
    input  logic     ack_i,
    input  reg_rsp_t rsp_i
);

  typedef enum logic [1:0] {
    FrontIdle   = 2'd0,
    FrontWait   = 2'd1,
    FrontAnswer = 2'd2
  } front_state_e;

  logic core_reset_caught_n;
  logic core_running;
  logic crossing_rst_n;
  logic ack_sync;
  logic front_req_d, front_req_q;
  logic req_q;
  logic issue;
  logic answer;
  front_state_e state_d, state_q;
  reg_req_t req_data_q;
  logic pready_d, pready_q;
  reg_data_t prdata_q;
  logic pslverr_q;

  // Catch the core reset at once and release it on pclk_i. It takes one stage
  // more than the copy below takes to fall, because the request to the core
  // must stay low until the front end has dropped a request that the reset
  // cut, even when a synchronizer stage resolves late.
  au_sync #(
      .Stages    (3),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_core_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(rst_ni),
      .data_i(1'b1),
      .data_o(core_reset_caught_n)
  );

  // Clear the crossing flops at once only while both resets are asserted, as
  // at power-up. A core reset alone reaches them at pclk_i edges through the
  // copy below, and an APB reset alone must not cut a crossing.
  assign crossing_rst_n = presetn_i || core_reset_caught_n;

  // Copy the caught reset onto pclk_i edges
  au_sync #(
      .Stages    (2),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_core_reset_edge (
      .clk_i (pclk_i),
      .rst_ni(crossing_rst_n),
      .data_i(core_reset_caught_n),
      .data_o(core_running)
  );

  // Synchronize the acknowledge
  au_sync #(
      .Stages    (2),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(crossing_rst_n),
      .data_i(ack_i),
      .data_o(ack_sync)
  );

  // Start a new access, or raise the request again after a core reset dropped it
  assign issue = core_running && !front_req_q && !ack_sync &&
      (((state_q == FrontIdle) && psel_i) || (state_q == FrontWait));
  assign answer = (state_q == FrontWait) && front_req_q && ack_sync;

  always_comb begin
    front_req_d = front_req_q;
    if (!core_running || ack_sync) begin
      front_req_d = 1'b0;
    end else if (issue) begin
      front_req_d = 1'b1;
    end
  end

  always_ff @(posedge pclk_i or negedge crossing_rst_n) begin
    if (!crossing_rst_n) begin
      front_req_q <= 1'b0;
    end else begin
      front_req_q <= front_req_d;
    end
  end

  // Drive the request to the core, held low while the core reset is caught
  always_ff @(posedge pclk_i or negedge core_reset_caught_n) begin
    if (!core_reset_caught_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= front_req_d;
    end
  end

  // Hold the access while it crosses
  always_ff @(posedge pclk_i) begin
    if (issue && (state_q == FrontIdle)) begin
      req_data_q.write <= pwrite_i;
      req_data_q.addr  <= paddr_i[ApbAddrWidth-1:2];
      req_data_q.wdata <= pwdata_i;
      req_data_q.strb  <= pwrite_i ? pstrb_i : '0;
    end
  end

  // Front end state
  always_comb begin
    state_d  = state_q;
    pready_d = 1'b0;
    case (state_q)
      FrontIdle: begin
        if (issue) begin
          state_d = FrontWait;
        end
      end
      FrontWait: begin
        if (answer) begin
          state_d  = FrontAnswer;
          pready_d = 1'b1;
        end
      end
      FrontAnswer: begin
        state_d = FrontIdle;
      end
      default: begin
        state_d = FrontIdle;
      end
    endcase
  end

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      state_q   <= FrontIdle;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      pready_q <= pready_d;
      if (answer) begin
        pslverr_q <= rsp_i.error;
      end
    end
  end

  // Take the answer, which the core holds while it acknowledges
  always_ff @(posedge pclk_i) begin
    if (answer) begin
      prdata_q <= rsp_i.rdata;
    end
  end

  assign req_o = req_q;
  assign req_data_o = req_data_q;
  assign pready_o = pready_q;
  assign prdata_o = prdata_q;
  assign pslverr_o = pslverr_q;

  // Assertions
  `AU_ASSERT_CLK(apb_enable_needs_select, penable_i |-> psel_i, pclk_i, presetn_i)
  `AU_ASSERT_CLK(apb_control_known, !$isunknown({psel_i, penable_i}), pclk_i, presetn_i)
  `AU_ASSERT_CLK(apb_request_known, psel_i |-> !$isunknown({pwrite_i, paddr_i}), pclk_i, presetn_i)
  `AU_ASSERT_CLK(apb_ready_in_access, pready_o |-> (psel_i && penable_i), pclk_i, presetn_i)
  `AU_ASSERT_CLK(apb_ready_one_cycle, pready_o |=> !pready_o, pclk_i, presetn_i)
  // The synchronized core reset is unknown until the first APB clock edge, so
  // the crossing checks are also held off by the reset inputs themselves.
  `AU_ASSERT_CLK(crossing_payload_stable, (req_q && $past(req_q)) |-> $stable(req_data_q), pclk_i,
                 rst_ni && core_reset_caught_n)
  `AU_ASSERT_CLK(request_falls_after_ack,
                 (front_req_q && !front_req_d) |-> (ack_sync || !core_running), pclk_i,
                 (presetn_i || core_reset_caught_n) && (presetn_i || rst_ni))
  `AU_ASSERT_CLK(request_follows_front, req_q |-> front_req_q, pclk_i,
                 rst_ni && core_reset_caught_n)
  `AU_ASSERT_CLK(state_known, !$isunknown(state_q), pclk_i, presetn_i)
  `AU_ASSERT_CLK(ready_after_answer, pready_o |-> $past(answer), pclk_i, presetn_i)

endmodule
