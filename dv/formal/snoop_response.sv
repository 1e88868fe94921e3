// Snoop tracker response harness

module snoop_response_fv
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_snoop_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          req_valid_i,
    input h2d_req_t      req_i,
    input logic          rsp_ready_i,
    input logic          data_ready_i,
    input logic          op_ready_i,
    input logic          result_valid_i,
    input snoop_result_t result_i,
    input evict_id_t     result_evict_i,
    input logic          tag_write_valid_i,
    input line_addr_t    tag_write_addr_i,
    input logic          mshr_release_valid_i,
    input line_addr_t    mshr_release_addr_i,
    input logic          evict_answer_valid_i,
    input evict_answer_t evict_answer_i,
    input logic          evict_answer_data_wait_i,
    input logic          stage_ready_i,
    input logic [AuCfgSmall.NumEvicts-1:0] evict_data_wake_i,
    input logic [AuCfgSmall.NumBanks-1:0] slot_free_i,
    input logic          array_valid_i,
    input snoop_return_t array_i
);

  function automatic au_cfg_t formal_cfg();
    au_cfg_t cfg;
    cfg = AuCfgSmall;
    cfg.H2dReqCredits = 3;
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = formal_cfg();
  localparam int unsigned Entries = Cfg.H2dReqCredits;
  localparam int unsigned Evicts = Cfg.NumEvicts;
  localparam int unsigned Banks = Cfg.NumBanks;

  logic req_ready;
  logic done;
  logic rsp_valid;
  d2h_rsp_t rsp;
  logic data_valid;
  d2h_data_t data;
  logic op_valid;
  pipe_op_t op;
  logic array_ready;
  logic stage_valid;
  evict_snoop_t stage;
  logic err_valid;
  err_event_t err;

  au_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready),
      .req_i               (req_i),
      .done_o              (done),
      .rsp_valid_o         (rsp_valid),
      .rsp_ready_i         (rsp_ready_i),
      .rsp_o               (rsp),
      .data_valid_o        (data_valid),
      .data_ready_i        (data_ready_i),
      .data_o              (data),
      .op_valid_o          (op_valid),
      .op_ready_i          (op_ready_i),
      .op_o                (op),
      .result_valid_i      (result_valid_i),
      .result_i            (result_i),
      .result_evict_i      (result_evict_i),
      .tag_write_valid_i   (tag_write_valid_i),
      .tag_write_addr_i    (tag_write_addr_i),
      .mshr_release_valid_i(mshr_release_valid_i),
      .mshr_release_addr_i (mshr_release_addr_i),
      .evict_answer_valid_i(evict_answer_valid_i),
      .stage_valid_o       (stage_valid),
      .stage_ready_i       (stage_ready_i),
      .stage_o             (stage),
      .evict_answer_i      (evict_answer_i),
      .evict_answer_data_wait_i(evict_answer_data_wait_i),
      .evict_data_wake_i   (evict_data_wake_i),
      .slot_free_i         (slot_free_i),
      .array_valid_i       (array_valid_i),
      .array_ready_o       (array_ready),
      .array_i             (array_i),
      .err_valid_o         (err_valid),
      .err_o               (err)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // Snoops the host has sent and not yet seen answered in full
  logic [Entries-1:0] live_q;
  line_addr_t [Entries-1:0] addr_q;
  uqid_t [Entries-1:0] uqid_q;
  logic [Entries-1:0] rsp_sent_q;
  logic [Entries-1:0] data_sent_q;
  logic [Entries-1:0] forward_q;
  logic [Entries-1:0] issued_q;
  logic [1:0] alloc_index;
  logic [1:0] rsp_index;
  logic [1:0] data_index;
  logic [1:0] done_index;
  logic alloc;
  logic rsp_fire;
  logic data_fire;

  assign alloc = req_valid_i && req_ready;
  assign rsp_fire = rsp_valid && rsp_ready_i;
  assign data_fire = data_valid && data_ready_i;
  assign alloc_index = u_snoop.free_index;
  assign rsp_index = u_snoop.rsp_id_q;
  assign data_index = u_snoop.data_id_q;
  assign done_index = u_snoop.done_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      rsp_sent_q <= '0;
      data_sent_q <= '0;
      issued_q <= '0;
    end else begin
      if (result_valid_i) issued_q[result_i.tracker[1:0]] <= 1'b0;
      if (op_valid && op_ready_i) issued_q[op.tracker[1:0]] <= 1'b1;
      if (rsp_fire) begin
        rsp_sent_q[rsp_index] <= 1'b1;
        forward_q[rsp_index] <= forwards(rsp.opcode);
      end
      if (data_fire) data_sent_q[data_index] <= 1'b1;
      if (done) begin
        live_q[done_index] <= 1'b0;
        rsp_sent_q[done_index] <= 1'b0;
        data_sent_q[done_index] <= 1'b0;
      end
      if (alloc) begin
        live_q[alloc_index] <= 1'b1;
        addr_q[alloc_index] <= req_i.addr;
        uqid_q[alloc_index] <= req_i.uqid;
        rsp_sent_q[alloc_index] <= 1'b0;
        data_sent_q[alloc_index] <= 1'b0;
      end
    end
  end

  // Host and pipeline rules. The host sends a snoop only with a credit and
  // never to a line whose snoop it has not seen answered; the pipeline
  // decides each issued snoop once, and reads a modified line out of the
  // data array rather than answering from its state; the eviction buffer and
  // the data array answer only the trackers that asked them.
  logic [Entries-1:0] answered;
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      answered[entry] = rsp_sent_q[entry] && (data_sent_q[entry] || !forward_q[entry]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (req_valid_i) begin
        assume (req_ready);
        for (int entry = 0; entry < Entries; entry++) begin
          assume (!(live_q[entry] && !answered[entry] && (addr_q[entry] == req_i.addr)));
        end
      end
      if (result_valid_i) begin
        assume (result_i.tracker < Entries);
        assume (issued_q[result_i.tracker[1:0]]);
        assume (!(op_valid && op_ready_i && (op.tracker == result_i.tracker)));
        if (result_i.action == SnoopAnswer) assume (result_i.state != StateM);
        if (result_i.action == SnoopArrayData) assume (result_i.state == StateM);
      end
      if (evict_answer_valid_i) begin
        assume (evict_answer_i.tracker < Entries);
        assume (u_snoop.track_q[evict_answer_i.tracker[1:0]].phase == TrackEvict);
      end
      if (array_valid_i) begin
        assume (array_i.tracker < Entries);
        assume (u_snoop.track_q[array_i.tracker[1:0]].data_wait);
      end
    end
  end

  // Stage line entries, oldest first
  int unsigned stage_waiting;
  always_comb begin
    stage_waiting = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      stage_waiting += 32'(u_snoop.track_q[entry].phase == TrackStage);
    end
  end

  function automatic logic [1:0] stage_slot(int place);
    int unsigned pointer;
    pointer = (32'(u_snoop.u_stage_line.read_pointer_q) + 32'(place)) % Entries;
    return 2'(u_snoop.u_stage_line.storage_q[pointer]);
  endfunction

  // Properties
  always_comb begin
    if (rst_ni) begin
      if (rsp_fire) begin
        assert (live_q[rsp_index] && !rsp_sent_q[rsp_index]);
        assert (rsp.uqid == uqid_q[rsp_index]);
      end
      if (data_fire) begin
        assert (live_q[data_index] && !data_sent_q[data_index]);
        assert (rsp_sent_q[data_index] ? forward_q[data_index] : 1'b1);
        assert (data.uqid == uqid_q[data_index]);
      end
      if (done) begin
        assert (live_q[done_index]);
        assert (answered[done_index]);
        assert (forward_q[done_index] == data_sent_q[done_index]);
      end
      if (alloc) assert (!live_q[alloc_index]);

      // Tie the host's view to the trackers, so that induction closes
      if (u_snoop.rsp_valid_q) begin
        assert (rsp_index < Entries);
        assert (u_snoop.track_q[rsp_index].rsp_pending);
        assert (rsp.uqid == u_snoop.track_q[rsp_index].uqid);
        assert (rsp.opcode == u_snoop.track_q[rsp_index].rsp);
      end
      if (u_snoop.data_valid_q) begin
        assert (data_index < Entries);
        assert (u_snoop.track_q[data_index].data_pending);
        assert (data.uqid == u_snoop.track_q[data_index].uqid);
      end
      // Tie the stage line to the trackers that wait in it
      assert (32'(u_snoop.u_stage_line.count_q) == stage_waiting);
      assert (32'(u_snoop.u_stage_line.read_pointer_q) < Entries);
      assert (32'(u_snoop.u_stage_line.write_pointer_q) < Entries);
      assert (32'(u_snoop.u_stage_line.write_pointer_q) ==
              (32'(u_snoop.u_stage_line.read_pointer_q) + 32'(u_snoop.u_stage_line.count_q)) %
              Entries);
      for (int place = 0; place < Entries; place++) begin
        if (place < 32'(u_snoop.u_stage_line.count_q)) begin
          assert (32'(stage_slot(place)) < Entries);
          assert (u_snoop.track_q[stage_slot(place)].phase == TrackStage);
          for (int other = place + 1; other < Entries; other++) begin
            if (other < 32'(u_snoop.u_stage_line.count_q)) begin
              assert (stage_slot(place) != stage_slot(other));
            end
          end
        end
      end

      for (int entry = 0; entry < Entries; entry++) begin
        assert (live_q[entry] == (u_snoop.track_q[entry].phase != TrackFree));
        assert (issued_q[entry] == (u_snoop.track_q[entry].phase == TrackIssued));
        if (live_q[entry]) begin
          assert (u_snoop.track_q[entry].addr == addr_q[entry]);
          assert (u_snoop.track_q[entry].uqid == uqid_q[entry]);
        end
        assert (rsp_sent_q[entry] == (live_q[entry] &&
            (u_snoop.track_q[entry].phase == TrackReply) && !u_snoop.track_q[entry].rsp_pending));
        if (u_snoop.track_q[entry].phase != TrackReply) begin
          assert (!u_snoop.track_q[entry].rsp_pending);
          assert (!u_snoop.track_q[entry].data_wait);
          assert (!u_snoop.track_q[entry].data_pending);
          assert (!data_sent_q[entry]);
        end else begin
          if (rsp_sent_q[entry]) assert (forward_q[entry] == forwards(u_snoop.track_q[entry].rsp));
          if (forwards(u_snoop.track_q[entry].rsp)) begin
            assert ($countones({u_snoop.track_q[entry].data_wait,
                                u_snoop.track_q[entry].data_pending, data_sent_q[entry]}) == 1);
          end else begin
            assert (!u_snoop.track_q[entry].data_wait);
            assert (!u_snoop.track_q[entry].data_pending);
            assert (!data_sent_q[entry]);
          end
        end
      end
      for (int entry = 0; entry < Entries; entry++) begin
        for (int other = entry + 1; other < Entries; other++) begin
          assert (!(live_q[entry] && !answered[entry] && live_q[other] && !answered[other] &&
                    (addr_q[entry] == addr_q[other])));
        end
      end
    end
  end

endmodule
