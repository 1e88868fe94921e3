// Read reorder buffer and R channel

`include "au_assert.svh"

module au_axi_rob
  import au_pkg::*;
  import au_axi_burst_pkg::*;
#(
    parameter int unsigned Slots = 64,
    parameter int unsigned DataWidth = 512,
    localparam int unsigned SlotIndexWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot allocation
    output logic                        spare_valid_o,
    output logic   [SlotIndexWidth-1:0] spare_slot_o,
    input  logic                        alloc_valid_i,
    input  visit_t                      alloc_visit_i,

    // Line returns
    input logic         read_return_valid_i,
    input read_return_t read_return_i,

    // Read data channel
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,
    output axi_id_t                 s_axi_rid_o,
    output logic    [DataWidth-1:0] s_axi_rdata_o,
    output logic    [          1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o
);

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned Chunks = LineBytes / BeatBytes;
  localparam int unsigned ChunkWidth = (Chunks > 1) ? $clog2(Chunks) : 1;

  typedef logic [SlotIndexWidth-1:0] index_t;

  // Line being cut into beats
  typedef struct packed {
    index_t     slot;
    visit_t     visit;
    logic       error;
    line_data_t data;
  } line_t;

  // Slot state
  logic [Slots-1:0] busy;
  index_t spare_slot;
  logic [Slots-1:0] arrived_d, arrived_q;
  logic [Slots-1:0] error_d, error_q;
  visit_t [Slots-1:0] visit_q;
  logic [Slots-1:0] head;
  logic [Slots-1:0] ready;

  // Return and bypass
  index_t return_slot;
  logic bypass;
  logic ram_write;

  // RAM read stage
  logic ram_issue;
  index_t ram_issue_slot;
  logic ram_stage_valid_d, ram_stage_valid_q;
  index_t ram_stage_slot_q;
  line_data_t ram_rdata;
  logic [Slots-1:0] ready_grant;

  // Beat former
  line_t incoming;
  logic take_new;
  logic output_free;
  logic current_last;
  logic current_valid_d, current_valid_q;
  line_t current_d, current_q;
  line_t  source;
  logic   emit;
  logic   emit_done;
  logic   release_valid;
  index_t release_index;

  // R register
  logic rvalid_d, rvalid_q;
  axi_id_t rid_d, rid_q;
  logic [DataWidth-1:0] rdata_d, rdata_q;
  logic [1:0] rresp_d, rresp_q;
  logic rlast_d, rlast_q;

  assign return_slot = index_t'(read_return_i.slot);

  // Slots and per-ID order
  au_axi_slots #(
      .Entries(Slots)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .spare_valid_o  (spare_valid_o),
      .spare_index_o  (spare_slot),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_id_i     (alloc_visit_i.id),
      .release_valid_i(release_valid),
      .release_index_i(release_index),
      .free_valid_i   (emit_done),
      .free_index_i   (source.slot),
      .busy_o         (busy),
      .head_o         (head)
  );

  assign spare_slot_o = spare_slot;
  assign ready = head & arrived_q;

  // Choose a ready line to read
  au_rr_arb #(
      .Inputs(Slots)
  ) u_ready_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ready),
      .advance_i    (ram_issue),
      .grant_o      (ready_grant),
      .grant_index_o(ram_issue_slot)
  );

  // Reorder storage
  au_ram_1r1w #(
      .Depth(Slots),
      .Width(LineBits)
  ) u_ram (
      .clk_i  (clk_i),
      .write_i(ram_write),
      .waddr_i(return_slot),
      .wdata_i(read_return_i.data),
      .wmask_i('1),
      .read_i (ram_issue),
      .raddr_i(ram_issue_slot),
      .rdata_o(ram_rdata)
  );

  // Select the next line for the beat former
  always_comb begin
    incoming.slot  = ram_stage_valid_q ? ram_stage_slot_q : return_slot;
    incoming.visit = visit_q[incoming.slot];
    incoming.error = ram_stage_valid_q ? error_q[ram_stage_slot_q] : read_return_i.error;
    incoming.data  = ram_stage_valid_q ? ram_rdata : read_return_i.data;
  end

  assign output_free = !rvalid_q || s_axi_rready_i;
  assign current_last = current_q.visit.beats == beat_count_t'(1);

  // A returning line that is next in order for its ID and finds the former
  // idle skips the RAM, so the first beat is registered in the same cycle.
  assign take_new = (ram_stage_valid_q || (read_return_valid_i && head[return_slot])) &&
      (!current_valid_q || (output_free && current_last));
  assign bypass = take_new && !ram_stage_valid_q;
  assign ram_write = read_return_valid_i && !bypass;

  // Issue a RAM read when the stage will be free
  assign ram_issue = (|ready) && !bypass && (!ram_stage_valid_q || take_new);
  assign release_valid = bypass || ram_issue;
  assign release_index = bypass ? return_slot : ram_issue_slot;

  always_comb begin
    ram_stage_valid_d = ram_stage_valid_q;
    if (take_new) begin
      ram_stage_valid_d = 1'b0;
    end
    if (ram_issue) begin
      ram_stage_valid_d = 1'b1;
    end
  end

  // Form one beat per cycle
  assign source = current_valid_q ? current_q : incoming;
  assign emit = output_free && (current_valid_q || take_new);
  assign emit_done = emit && (source.visit.beats == beat_count_t'(1));

  always_comb begin
    logic [ChunkWidth-1:0] chunk;

    rvalid_d = rvalid_q && !s_axi_rready_i;
    rid_d = rid_q;
    rdata_d = rdata_q;
    rresp_d = rresp_q;
    rlast_d = rlast_q;
    current_valid_d = current_valid_q;
    current_d = current_q;

    chunk = (Chunks > 1) ? ChunkWidth'(source.visit.offset >> $clog2(BeatBytes)) : '0;

    if (emit) begin
      rvalid_d = 1'b1;
      rid_d = source.visit.id;
      rdata_d = source.visit.decerr ? '0 : source.data[32'(chunk)*DataWidth+:DataWidth];
      rresp_d = source.visit.decerr ? RespDecErr : (source.error ? RespSlvErr : RespOkay);
      rlast_d = source.visit.last && (source.visit.beats == beat_count_t'(1));
      current_valid_d = !emit_done;
      current_d = source;
      current_d.visit.beats = source.visit.beats - beat_count_t'(1);
      current_d.visit.offset = next_offset(source.visit.offset, source.visit.size,
                                           source.visit.fixed, source.visit.wrap_mask);
    end

    // Park a new line that arrives while the output is busy
    if (take_new && (current_valid_q || !output_free)) begin
      current_valid_d = 1'b1;
      current_d = incoming;
    end
  end

  // Slot bookkeeping
  always_comb begin
    arrived_d = arrived_q;
    error_d   = error_q;

    if (alloc_valid_i) begin
      arrived_d[spare_slot] = alloc_visit_i.decerr;
      error_d[spare_slot]   = 1'b0;
    end
    if (read_return_valid_i) begin
      arrived_d[return_slot] = 1'b1;
      error_d[return_slot]   = read_return_i.error;
    end
    if (release_valid) begin
      arrived_d[release_index] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      error_q <= '0;
      ram_stage_valid_q <= 1'b0;
      ram_stage_slot_q <= '0;
      current_valid_q <= 1'b0;
      rvalid_q <= 1'b0;
      rid_q <= '0;
      rresp_q <= '0;
      rlast_q <= 1'b0;
    end else begin
      arrived_q <= arrived_d;
      error_q <= error_d;
      ram_stage_valid_q <= ram_stage_valid_d;
      if (ram_issue) begin
        ram_stage_slot_q <= ram_issue_slot;
      end
      current_valid_q <= current_valid_d;
      rvalid_q <= rvalid_d;
      rid_q <= rid_d;
      rresp_q <= rresp_d;
      rlast_q <= rlast_d;
    end
  end

  // Data path registers, qualified by the valid bits above
  always_ff @(posedge clk_i) begin
    current_q <= current_d;
    rdata_q   <= rdata_d;
    if (alloc_valid_i) begin
      visit_q[spare_slot] <= alloc_visit_i;
    end
  end

  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rid_o = rid_q;
  assign s_axi_rdata_o = rdata_q;
  assign s_axi_rresp_o = rresp_q;
  assign s_axi_rlast_o = rlast_q;

  // Assertions
  `AU_ASSERT_INIT(slots_fit, (Slots >= 1) && (Slots <= MaxSlots))
  `AU_ASSERT_INIT(beat_divides_line, (DataWidth >= 8) && (LineBytes % BeatBytes == 0))
  `AU_ASSERT_KNOWN(return_known, read_return_valid_i)
  `AU_ASSERT(return_to_busy_slot, read_return_valid_i |-> busy[return_slot])
  `AU_ASSERT(return_slot_in_range, read_return_valid_i |-> (32'(return_slot) < Slots))
  `AU_ASSERT(return_once, read_return_valid_i |-> !arrived_q[return_slot])
  `AU_ASSERT(return_not_decerr, read_return_valid_i |-> !visit_q[return_slot].decerr)
  `AU_ASSERT(free_busy_slot, emit_done |-> busy[source.slot])
  `AU_ASSERT(ram_grant_onehot, $onehot0(ready_grant))
  `AU_ASSERT_STABLE_VALID(r_stable, s_axi_rvalid_o, s_axi_rready_i, {s_axi_rid_o, s_axi_rdata_o,
                                                                     s_axi_rresp_o, s_axi_rlast_o})
  `AU_ASSERT_KNOWN(rvalid_known, s_axi_rvalid_o)
  `AU_ASSERT_KNOWN(rready_known, s_axi_rready_i)

endmodule
