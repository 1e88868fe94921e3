// Read address channel and line split

`include "au_assert.svh"

module au_axi_rd_req
  import au_pkg::*;
  import au_axi_burst_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned SlotIndexWidth = 6,
    parameter int unsigned DataWidth = 512
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Read address channel
    input  logic                       s_axi_arvalid_i,
    output logic                       s_axi_arready_o,
    input  axi_id_t                    s_axi_arid_i,
    input  logic    [AxiAddrWidth-1:0] s_axi_araddr_i,
    input  logic    [             7:0] s_axi_arlen_i,
    input  logic    [             2:0] s_axi_arsize_i,
    input  logic    [             1:0] s_axi_arburst_i,
    input  logic    [             3:0] s_axi_arcache_i,

    // Reorder slot allocation
    input  logic                        spare_valid_i,
    input  logic   [SlotIndexWidth-1:0] spare_slot_i,
    output logic                        alloc_valid_o,
    output visit_t                      alloc_visit_o,

    // Line operations
    output logic     op_valid_o,
    input  logic     op_ready_i,
    output line_op_t op_o
);

  // Address skid
  logic skid_valid_d, skid_valid_q;
  burst_t skid_d, skid_q;
  burst_t incoming;
  logic   ar_fire;

  // Rest of the current burst
  logic rest_valid_d, rest_valid_q;
  burst_t rest_d, rest_q;

  // Visit presented to the arbiter
  logic visit_valid_d, visit_valid_q;
  line_op_t op_d, op_q;

  // Split step
  burst_t candidate;
  logic candidate_valid;
  logic from_rest;
  logic from_skid;
  logic visit_free;
  logic form;
  beat_count_t beats;

  assign incoming = decode_burst(
      s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i, s_axi_arcache_i
  );

  // Accept an address only while a slot and the skid are free
  assign s_axi_arready_o = enable_i && !skid_valid_q && spare_valid_i;
  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;

  // Oldest pending burst first
  always_comb begin
    from_rest = rest_valid_q;
    from_skid = !rest_valid_q && skid_valid_q;
    candidate_valid = rest_valid_q || skid_valid_q || ar_fire;
    if (rest_valid_q) begin
      candidate = rest_q;
    end else if (skid_valid_q) begin
      candidate = skid_q;
    end else begin
      candidate = incoming;
    end
  end

  assign visit_free = !visit_valid_q || op_ready_i;
  assign form = candidate_valid && visit_free && spare_valid_i;
  assign beats = visit_beats(candidate);

  assign alloc_valid_o = form;
  assign alloc_visit_o = make_visit(candidate, beats);

  always_comb begin
    skid_valid_d = skid_valid_q;
    skid_d = skid_q;
    rest_valid_d = rest_valid_q;
    rest_d = rest_q;
    visit_valid_d = visit_valid_q && !op_ready_i;
    op_d = op_q;

    // Park an address that cannot be split this cycle
    if (form && from_skid) begin
      skid_valid_d = 1'b0;
    end
    if (ar_fire && !(form && !from_rest && !from_skid)) begin
      skid_valid_d = 1'b1;
      skid_d = incoming;
    end

    // Cut the next line off the burst
    if (form) begin
      rest_valid_d = (beats != candidate.beats);
      rest_d = advance_burst(candidate, beats);
      visit_valid_d = !candidate.decerr;
      op_d.write = 1'b0;
      op_d.full = 1'b0;
      op_d.policy = candidate.policy;
      op_d.addr = candidate.line;
      op_d.port = port_id_t'(PortIndex);
      op_d.slot = slot_t'(spare_slot_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q  <= 1'b0;
      rest_valid_q  <= 1'b0;
      visit_valid_q <= 1'b0;
    end else begin
      skid_valid_q  <= skid_valid_d;
      rest_valid_q  <= rest_valid_d;
      visit_valid_q <= visit_valid_d;
    end
  end

  // Payloads, qualified by the valid bits above
  always_ff @(posedge clk_i) begin
    skid_q <= skid_d;
    rest_q <= rest_d;
    op_q   <= op_d;
  end

  assign op_valid_o = visit_valid_q;
  assign op_o = op_q;

  // Assertions
  `AU_ASSERT_INIT(slot_fits, SlotIndexWidth <= SlotWidth)
  `AU_ASSERT_KNOWN(ar_control_known, {s_axi_arvalid_i, op_ready_i})
  `AU_ASSERT_STABLE_VALID(op_stable, op_valid_o, op_ready_i, op_o)
  `AU_ASSERT(ar_burst_not_reserved, ar_fire |-> (s_axi_arburst_i != BurstReserved))
  `AU_ASSERT(ar_size_fits_port, ar_fire |-> ((32'd8 << s_axi_arsize_i) <= DataWidth))
  `AU_ASSERT(
      ar_wrap_length,
      ar_fire && (s_axi_arburst_i == BurstWrap) |-> (s_axi_arlen_i inside {8'd1, 8'd3, 8'd7, 8'd15}))
  `AU_ASSERT(
      ar_wrap_aligned,
      ar_fire && (s_axi_arburst_i == BurstWrap) |-> ((s_axi_araddr_i & ((64'd1 << s_axi_arsize_i) - 64'd1)) == '0))
  `AU_ASSERT(
      ar_no_4k_crossing,
      ar_fire && (s_axi_arburst_i == BurstIncr) |-> (({1'b0, s_axi_araddr_i[11:0]} & ~((13'd1 << s_axi_arsize_i) - 13'd1)) + (({5'd0, s_axi_arlen_i} + 13'd1) << s_axi_arsize_i) <= 13'd4096))
  `AU_ASSERT(visit_nonempty, form |-> (beats != '0))

endmodule
