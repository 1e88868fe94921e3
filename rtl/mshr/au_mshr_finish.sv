// MSHR finish queue and tag stage

`include "au_assert.svh"

module au_mshr_finish
  import au_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault,
    localparam int unsigned Entries = Cfg.NumMshrs,
    localparam int unsigned IdBits = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries, and the fields of each new one for the RAM copy
    input entry_t    [Entries-1:0] entry_i,
    input logic                    info_write_i,
    input logic      [ IdBits-1:0] info_index_i,
    input tag_info_t               info_i,

    // Finished entries and upgrade steps, and the runner's write in flight
    input logic              finish_push_i,
    input logic [IdBits-1:0] finish_id_i,
    input logic              write_busy_i,
    input logic [IdBits-1:0] write_id_i,

    // Tag writes, and the pending one of the next cycle for the arbiter's copy
    output logic       tag_write_valid_o,
    input  logic       tag_write_ready_i,
    output tag_write_t tag_write_o,
    output logic       fill_next_valid_o,
    output line_addr_t fill_next_addr_o,

    // Entry in the tag stage, its upgrade step and its release
    output logic      [IdBits-1:0] t_id_o,
    output entry_t                 t_entry_o,
    output evict_id_t              t_evict_o,
    output logic                   step_done_o,
    output logic                   free_fire_o
);

  typedef logic [IdBits-1:0] index_t;

  logic finish_valid;
  index_t finish_head;
  tag_info_t t_info;
  logic t_valid_q;
  index_t t_id_q;
  entry_t t_entry;
  entry_t finish_entry;
  logic t_load;
  logic t_write_valid_d, t_write_valid_q;
  tag_write_t t_write_d, t_write_q;
  logic t_done;

  // Finished entries and upgrade steps wait here for the tag write port
  au_mshr_id_queue #(
      .Depth  (Entries),
      .Pushes (1),
      .IdWidth(IdBits)
  ) u_finish_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(finish_push_i),
      .push_id_i   (finish_id_i),
      .pop_valid_o (finish_valid),
      .pop_ready_i (t_load),
      .pop_id_o    (finish_head),
      .next_valid_o(),
      .next_id_o   (),
      .count_o     ()
  );

  // Copy of the line and eviction entry, read when the tag stage loads
  au_mshr_info_ram #(
      .T      (tag_info_t),
      .Entries(Entries)
  ) u_tag_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(info_write_i),
      .waddr_i(info_index_i),
      .wdata_i(info_i),
      .read_i (finish_valid && (!t_valid_q || t_done)),
      .raddr_i(finish_head),
      .rdata_o(t_info)
  );

  // A failed upgrade keeps the array as it is, and a line without a way has
  // nothing to write
  function automatic logic write_needed(entry_t tag_entry);
    return tag_entry.has_way && (tag_entry.step || !(tag_entry.error && tag_entry.installed));
  endfunction

  function automatic tag_write_t tag_write_of(entry_t tag_entry);
    tag_write_t write;
    write.addr = tag_entry.addr;
    write.way = tag_entry.way;
    write.poison = tag_entry.poison && !tag_entry.error;
    if (tag_entry.step) begin
      write.state = StateS;
    end else if (tag_entry.error) begin
      write.state = StateI;
    end else if (tag_entry.dirty) begin
      write.state = StateM;
    end else begin
      write.state = tag_entry.state;
    end
    return write;
  endfunction

  // Tag stage. The write is registered from the head of the finish queue, so
  // it leaves the MSHR file from flops. The arbiter loads its copy of the
  // pending fill from the same next value, so it sees the write in every cycle
  // in which the tag pipeline can take it.
  assign finish_entry = entry_i[finish_head];
  always_comb begin
    t_entry = entry_i[t_id_q];
    t_entry.addr = t_info.addr;
  end
  assign t_done = t_valid_q && (!t_write_valid_q || tag_write_ready_i);
  assign t_load = !t_valid_q || t_done;
  assign t_write_valid_d = t_load ? (finish_valid && write_needed(finish_entry)) : t_write_valid_q;
  assign t_write_d = t_load ? tag_write_of(finish_entry) : t_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      t_id_q <= '0;
      t_write_valid_q <= 1'b0;
      t_write_q <= '0;
    end else begin
      t_write_valid_q <= t_write_valid_d;
      t_write_q <= t_write_d;
      if (t_load) begin
        t_valid_q <= finish_valid;
        t_id_q <= finish_head;
      end
    end
  end

  // Outputs
  assign tag_write_valid_o = t_write_valid_q;
  assign tag_write_o = t_write_q;
  assign fill_next_valid_o = t_write_valid_d;
  assign fill_next_addr_o = t_write_d.addr;
  assign t_id_o = t_id_q;
  assign t_entry_o = t_entry;
  assign t_evict_o = t_info.evict;
  assign step_done_o = t_done && t_entry.step;
  assign free_fire_o = t_done && !t_entry.step;

  // Assertions
  `AU_ASSERT_KNOWN(outputs_known, {tag_write_valid_o, step_done_o, free_fire_o})
  `AU_ASSERT_STABLE_VALID(tag_write_stable, tag_write_valid_o, tag_write_ready_i, tag_write_o)
  `AU_ASSERT(memory_read_answered_before_free,
             free_fire_o |-> !(t_entry.device && t_entry.sent && !t_entry.data))
  `AU_ASSERT(tag_write_needed, t_valid_q |-> (t_write_valid_q == write_needed(t_entry)))
  `AU_ASSERT(tag_write_registered, t_write_valid_q |-> (t_valid_q && (t_write_q == tag_write_of(
                                   t_entry))))
  `AU_ASSERT(tag_write_after_fills, tag_write_valid_o |-> !(write_busy_i && (write_id_i == t_id_q)))

endmodule
