// Eviction buffer device-memory writes

`include "au_assert.svh"

module au_evict_memory
  import au_pkg::*;
  import au_mem_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumEvicts,
    localparam int unsigned IdWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries whose line can be written, and the shared data RAM read port
    input  logic       [Entries-1:0] due_i,
    input  logic       [Entries-1:0] from_victim_i,
    input  logic       [Entries-1:0] poison_i,
    input  line_addr_t [Entries-1:0] addr_i,
    input  line_mask_t [Entries-1:0] mask_i,
    input  logic                     port_free_i,
    input  logic                     send_waiting_i,
    output logic                     read_o,
    output logic       [IdWidth-1:0] read_index_o,
    input  line_data_t               victim_rdata_i,
    input  line_data_t               write_rdata_i,

    // Cache-path memory master
    output logic        mem_req_valid_o,
    input  logic        mem_req_ready_i,
    output mem_req_t    mem_req_o,
    input  logic        mem_rsp_valid_i,
    output logic        mem_rsp_ready_o,
    input  mem_wr_rsp_t mem_rsp_i,

    // Entry events
    output logic               taken_o,
    output logic [IdWidth-1:0] taken_index_o,
    output logic               done_o,
    output logic [IdWidth-1:0] done_index_o,
    output logic               done_error_o
);

  logic [Entries-1:0] due;
  logic [Entries-1:0] grant;
  logic [IdWidth-1:0] pick;
  logic turn_q;
  logic read_q;
  logic [IdWidth-1:0] read_index_q;
  logic from_victim_q;
  logic req_valid_q;
  logic [IdWidth-1:0] req_index_q;
  mem_req_t req_q;
  logic req_accept;

  // Pick a due entry round-robin, leaving out the one on its way to the port
  always_comb begin
    due = due_i;
    if (req_valid_q) begin
      due[req_index_q] = 1'b0;
    end
  end

  au_rr_arb #(
      .Inputs(Entries)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (due),
      .advance_i    (read_o),
      .grant_o      (grant),
      .grant_index_o(pick)
  );

  // Read the RAM when the data port leaves it free. Pulled D2H data and
  // memory writes take turns, so neither waits behind the other for long.
  assign req_accept = req_valid_q && mem_req_ready_i;
  assign read_o = (|due) && port_free_i && !read_q && (!req_valid_q || req_accept) &&
                  (turn_q || !send_waiting_i);
  assign read_index_o = pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      read_q <= read_o;
      if (read_o) begin
        turn_q <= 1'b0;
      end else if ((|due) && send_waiting_i && port_free_i) begin
        turn_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_o) begin
      read_index_q  <= pick;
      from_victim_q <= from_victim_i[pick];
    end
  end

  // Hold the line in the request register until the memory port takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (read_q) begin
      req_valid_q <= 1'b1;
    end else if (req_accept) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      req_index_q <= read_index_q;
      req_q.write <= 1'b1;
      req_q.addr <= addr_i[read_index_q];
      req_q.tag <= mem_client_tag_t'(read_index_q);
      req_q.poison <= poison_i[read_index_q];
      req_q.mask <= mask_i[read_index_q];
      req_q.data <= from_victim_q ? victim_rdata_i : write_rdata_i;
    end
  end

  assign mem_req_valid_o = req_valid_q;
  assign mem_req_o = req_q;
  assign taken_o = req_accept;
  assign taken_index_o = req_index_q;

  // Write responses are taken at once
  assign mem_rsp_ready_o = 1'b1;
  assign done_o = mem_rsp_valid_i;
  assign done_index_o = IdWidth'(mem_rsp_i.tag);
  assign done_error_o = mem_rsp_i.error;

  // Assertions
  `AU_ASSERT_KNOWN(control_known, {read_o, mem_req_valid_o, mem_rsp_valid_i})
  `AU_ASSERT_STABLE_VALID(mem_req_stable, mem_req_valid_o, mem_req_ready_i, mem_req_o)
  `AU_ASSERT_ONEHOT0(grant_one, grant)
  `AU_ASSERT(read_when_free, read_o |-> port_free_i)
  `AU_ASSERT(read_due_entry, read_o |-> due[pick])
  `AU_ASSERT(capture_has_room, read_q |-> !req_valid_q)
  `AU_ASSERT(response_in_range, mem_rsp_valid_i |-> (mem_rsp_i.tag < mem_client_tag_t'(Entries)))

endmodule
