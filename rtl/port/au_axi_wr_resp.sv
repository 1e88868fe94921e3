// Write response tracking and B channel

`include "au_assert.svh"

module au_axi_wr_resp
  import au_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned DoneSources = 3,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry allocation at AW
    output logic                     spare_valid_o,
    output logic    [IndexWidth-1:0] spare_index_o,
    input  logic                     alloc_valid_i,
    input  axi_id_t                  alloc_id_i,
    input  logic                     alloc_decerr_i,

    // Line operations issued for a burst
    input logic                  issue_valid_i,
    input logic                  issue_count_i,
    input logic                  issue_last_i,
    input logic [IndexWidth-1:0] issue_index_i,

    // Line completions
    input logic [DoneSources-1:0]                 done_valid_i,
    input logic [DoneSources-1:0][IndexWidth-1:0] done_index_i,
    input logic [DoneSources-1:0]                 done_error_i,

    // Write response channel
    output logic    s_axi_bvalid_o,
    input  logic    s_axi_bready_i,
    output axi_id_t s_axi_bid_o,
    output logic [1:0] s_axi_bresp_o
);

  localparam int unsigned CountWidth = $clog2(Entries + 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  logic [Entries-1:0] busy;
  logic [Entries-1:0] closed_d, closed_q;
  logic [Entries-1:0] error_d, error_q;
  logic [Entries-1:0] decerr_q;
  count_t [Entries-1:0] pending_d, pending_q;
  axi_id_t [Entries-1:0] id_q;

  index_t spare_index;

  logic [Entries-1:0] head;
  logic [Entries-1:0] complete;
  logic [Entries-1:0] complete_grant;
  index_t complete_index;
  logic respond;

  logic bvalid_d, bvalid_q;
  axi_id_t bid_q;
  logic [1:0] bresp_q;

  // Entries and per-ID order
  au_axi_slots #(
      .Entries(Entries)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .spare_valid_o  (spare_valid_o),
      .spare_index_o  (spare_index),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_id_i     (alloc_id_i),
      .release_valid_i(respond),
      .release_index_i(complete_index),
      .free_valid_i   (respond),
      .free_index_i   (complete_index),
      .busy_o         (busy),
      .head_o         (head)
  );

  assign spare_index_o = spare_index;

  // Bursts whose every line has completed
  for (genvar entry = 0; entry < Entries; entry++) begin : g_complete
    assign complete[entry] = busy[entry] && closed_q[entry] && (pending_q[entry] == '0);
  end

  au_rr_arb #(
      .Inputs(Entries)
  ) u_complete_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (complete & head),
      .advance_i    (respond),
      .grant_o      (complete_grant),
      .grant_index_o(complete_index)
  );

  assign respond = (|(complete & head)) && (!bvalid_q || s_axi_bready_i);

  // Entry bookkeeping
  always_comb begin
    closed_d  = closed_q;
    error_d   = error_q;
    pending_d = pending_q;

    if (alloc_valid_i) begin
      closed_d[spare_index]  = 1'b0;
      error_d[spare_index]   = 1'b0;
      pending_d[spare_index] = '0;
    end

    // Count issued lines up and completed lines down
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      count_t decrement;
      decrement = '0;
      for (int unsigned source = 0; source < DoneSources; source++) begin
        if (done_valid_i[source] && (done_index_i[source] == index_t'(entry))) begin
          decrement = decrement + count_t'(1);
          if (done_error_i[source]) begin
            error_d[entry] = 1'b1;
          end
        end
      end
      if (issue_valid_i && issue_count_i && (issue_index_i == index_t'(entry))) begin
        pending_d[entry] = pending_d[entry] + count_t'(1);
      end
      pending_d[entry] = pending_d[entry] - decrement;
    end

    if (issue_valid_i && issue_last_i) begin
      closed_d[issue_index_i] = 1'b1;
    end
  end

  assign bvalid_d = respond || (bvalid_q && !s_axi_bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      error_q <= '0;
      pending_q <= '0;
      bvalid_q <= 1'b0;
      bid_q <= '0;
      bresp_q <= '0;
    end else begin
      closed_q  <= closed_d;
      error_q   <= error_d;
      pending_q <= pending_d;
      bvalid_q  <= bvalid_d;
      if (respond) begin
        bid_q <= id_q[complete_index];
        bresp_q <= decerr_q[complete_index] ? RespDecErr :
            (error_q[complete_index] ? RespSlvErr : RespOkay);
      end
    end
  end

  // Burst attributes, qualified by busy
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      id_q[spare_index] <= alloc_id_i;
      decerr_q[spare_index] <= alloc_decerr_i;
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bid_o = bid_q;
  assign s_axi_bresp_o = bresp_q;

  // Assertions
  `AU_ASSERT_INIT(entries_fit, (Entries >= 1) && (Entries <= MaxSlots))
  `AU_ASSERT_KNOWN(control_known, {alloc_valid_i, issue_valid_i, done_valid_i, s_axi_bready_i})
  `AU_ASSERT(issue_to_open_entry,
             issue_valid_i |-> (busy[issue_index_i] && !closed_q[issue_index_i]))
  `AU_ASSERT(b_grant_onehot, $onehot0(complete_grant))
  `AU_ASSERT_STABLE_VALID(b_stable, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `AU_ASSERT_KNOWN(bvalid_known, s_axi_bvalid_o)

  for (genvar source = 0; source < DoneSources; source++) begin : g_done_check
    `AU_ASSERT(done_to_open_line,
               done_valid_i[source] |->
               (busy[done_index_i[source]] && (pending_q[done_index_i[source]] != '0)))
  end

endmodule
