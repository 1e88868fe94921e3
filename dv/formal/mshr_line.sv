// MSHR line ownership harness

module mshr_line_fv
  import au_pkg::*;
  import au_cxl_pkg::*;
  import au_mshr_pkg::*;
#(
    parameter bit GoMismatch = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input line_addr_t lookup_addr_i,
    input logic alloc_valid_i,
    input mshr_alloc_t alloc_i,
    input logic merge_valid_i,
    input mshr_id_t merge_id_i,
    input mshr_op_t merge_i,
    input logic snoop_valid_i,
    input mshr_id_t snoop_id_i,
    input line_addr_t snoop_addr_i,
    input logic req_ready_i,
    input logic [0:0] go_valid_i,
    input mshr_go_t [0:0] go_i,
    input logic data_valid_i,
    input mshr_data_t data_i,
    input logic fill_ready_i,
    input logic [0:0] wbuf_read_ready_i,
    input line_data_t [0:0] wbuf_data_i,
    input line_mask_t [0:0] wbuf_mask_i,
    input logic tag_write_ready_i,
    input logic mem_req_ready_i,
    input logic mem_rsp_valid_i,
    input au_mem_pkg::mem_rd_rsp_t mem_rsp_i,
    input logic block_valid_i,
    input line_addr_t block_base_i,
    input line_addr_t block_mask_i
);

  function automatic au_cfg_t formal_cfg();
    au_cfg_t cfg;
    cfg = AuCfgSmall;
    cfg.NumMshrs = 2;
    cfg.MshrMerges = 2;
    return cfg;
  endfunction

  localparam au_cfg_t Cfg = formal_cfg();
  localparam int unsigned Entries = Cfg.NumMshrs;

  mshr_lookup_t lookup_o;
  logic alloc_ready_o;
  logic merge_accept_o;
  logic req_valid_o;
  d2h_req_t req_o;
  logic data_ready_o;
  logic [Entries-1:0] expect_go_o;
  logic [Entries-1:0] expect_data_o;
  logic fill_valid_o;
  fill_req_t fill_o;
  logic wbuf_read_valid_o;
  port_id_t wbuf_read_port_o;
  slot_t wbuf_read_slot_o;
  logic tag_write_valid_o;
  tag_write_t tag_write_o;
  logic fill_next_valid_o;
  line_addr_t fill_next_addr_o;
  logic mem_req_valid_o;
  au_mem_pkg::mem_req_t mem_req_o;
  logic mem_rsp_ready_o;
  logic in_granule_o;
  logic evict_merge_valid_o;
  evict_merge_t evict_merge_o;
  logic write_done_valid_o;
  write_done_t write_done_o;
  logic release_valid_o;
  line_addr_t release_addr_o;
  logic err_valid_o;
  err_event_t err_o;

  au_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .*
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // One entry per line, and the pipeline allocates only a line that no entry holds
  logic [Entries-1:0] entry_valid;
  line_addr_t [Entries-1:0] entry_addr;
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_valid[entry] = u_mshr.entry_q[entry].valid;
      entry_addr[entry]  = u_mshr.entry_q[entry].addr;
    end
  end

  au_fv_line_table #(
      .Entries(Entries),
      .IdWidth($bits(lookup_o.id))
  ) u_line_table (
      .rst_ni       (rst_ni),
      .valid_i      (entry_valid),
      .addr_i       (entry_addr),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_i(alloc_ready_o),
      .alloc_addr_i (alloc_i.addr),
      .alloc_index_i(u_mshr.alloc_index),
      .lookup_addr_i(lookup_addr_i),
      .lookup_hit_i (lookup_o.hit),
      .lookup_id_i  (lookup_o.id)
  );

  // The host agent, the memory master and S3 answer only what an entry
  // waits for: a GO or data for an entry that expects it, a memory read
  // response for a device read in flight, and a merge into a live entry not
  // held by a snoop, never in the cycle of a snoop; a device-bias miss is a
  // plain allocation
  always_comb begin
    if (rst_ni) begin
      if (go_valid_i[0]) assume (expect_go_o[u_mshr.go_index[0]]);
      if (u_mshr.data_fire) assume (expect_data_o[u_mshr.data_index]);
      if (u_mshr.memory_fire) begin
        assume (u_mshr.entry_q[u_mshr.memory_rsp_index].valid);
        assume (u_mshr.entry_q[u_mshr.memory_rsp_index].device);
        assume (u_mshr.entry_q[u_mshr.memory_rsp_index].sent);
        assume (!u_mshr.entry_q[u_mshr.memory_rsp_index].data);
      end
      if (u_mshr.merge_fire) begin
        assume (u_mshr.entry_q[u_mshr.merge_index].valid);
        assume (!u_mshr.entry_q[u_mshr.merge_index].snooped);
      end
      assume (!(snoop_valid_i && merge_valid_i));

      // A GO-Err comes instead of data, never with it. A GO whose kind or
      // state does not fit the request is a host protocol error, and it is
      // left out unless GoMismatch is set.
      if (go_valid_i[0] && (go_i[0].kind == GoError)) begin
        assume (!u_mshr.entry_q[u_mshr.go_index[0]].data);
        assume (!(u_mshr.data_fire && (u_mshr.data_index == u_mshr.go_index[0])));
      end
      if (go_valid_i[0] && !GoMismatch) assume ((go_i[0].kind == GoError) || u_mshr.go_granted[0]);
      if (alloc_valid_i && alloc_i.device) assume (!(alloc_i.upgrade || alloc_i.to_evict));
    end
  end

  // Places an entry id can be in, for the invariants below
  localparam int unsigned IdBits = $clog2(Entries);
  typedef logic [IdBits-1:0] index_t;

  function automatic int unsigned slot_hits(index_t [Entries-1:0] slots, int unsigned head,
                                            int unsigned count, index_t id);
    int unsigned hits;
    hits = 0;
    for (int place = 0; place < Entries; place++) begin
      if ((place < count) && (slots[(head+place)%Entries] == id)) hits++;
    end
    return hits;
  endfunction

  index_t [Entries-1:0] free_slots;
  index_t [Entries-1:0] send_slots;
  index_t [Entries-1:0] memory_slots;
  index_t [Entries-1:0] run_slots;
  index_t [Entries-1:0] finish_slots;
  index_t [1:0] data_slots;
  always_comb begin
    for (int place = 0; place < Entries; place++) begin
      free_slots[place] = u_mshr.u_alloc.u_free_list.storage_q[place];
      send_slots[place] = u_mshr.u_send.u_send_queue.storage_q[place];
      memory_slots[place] = u_mshr.u_send.u_memory_queue.storage_q[place];
      run_slots[place] = u_mshr.u_run_queue.storage_q[place];
      finish_slots[place] = u_mshr.u_finish.u_finish_queue.storage_q[place];
    end
    for (int place = 0; place < 2; place++) begin
      data_slots[place] = index_t'(u_mshr.u_data.u_data_fifo.storage_q[place].id);
    end
  end

  int unsigned in_free[Entries];
  int unsigned in_send[Entries];
  int unsigned in_memory[Entries];
  int unsigned in_run[Entries];
  int unsigned in_finish[Entries];
  int unsigned in_data[Entries];
  int unsigned places[Entries];
  logic [Entries-1:0] in_queue_register;
  logic [Entries-1:0] in_stage_b;
  logic [Entries-1:0] in_stage_c;
  logic [Entries-1:0] in_stage_t;
  logic [Entries-1:0] in_requeue;
  logic [Entries-1:0] in_delivered;
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      in_free[entry] = slot_hits(free_slots, 32'(u_mshr.u_alloc.u_free_list.read_pointer_q),
                                 32'(u_mshr.u_alloc.u_free_list.count_q), index_t'(entry));
      in_send[entry] = slot_hits(send_slots, 32'(u_mshr.u_send.u_send_queue.head_q),
                                 32'(u_mshr.u_send.u_send_queue.count_q), index_t'(entry));
      in_memory[entry] = slot_hits(memory_slots, 32'(u_mshr.u_send.u_memory_queue.head_q),
                                   32'(u_mshr.u_send.u_memory_queue.count_q), index_t'(entry));
      in_run[entry] = slot_hits(run_slots, 32'(u_mshr.u_run_queue.head_q),
                                32'(u_mshr.u_run_queue.count_q), index_t'(entry));
      in_finish[entry] = slot_hits(finish_slots, 32'(u_mshr.u_finish.u_finish_queue.head_q),
                                   32'(u_mshr.u_finish.u_finish_queue.count_q), index_t'(entry));
      in_data[entry] = 0;
      for (int place = 0; place < 2; place++) begin
        if ((place < 32'(u_mshr.u_data.u_data_fifo.count_q)) &&
            (data_slots[(32'(u_mshr.u_data.u_data_fifo.read_pointer_q) + place) % 2] ==
             index_t'(entry))) begin
          in_data[entry]++;
        end
      end
      in_queue_register[entry] = u_mshr.u_alloc.queue_valid_q &&
          (u_mshr.u_alloc.queue_index_q == index_t'(entry));
      in_stage_b[entry] = u_mshr.u_runner.b_valid_q && (u_mshr.u_runner.b_id_q == index_t'(entry));
      in_stage_c[entry] = u_mshr.u_runner.c_valid_q && (u_mshr.u_runner.c_id_q == index_t'(entry));
      in_stage_t[entry] = u_mshr.u_finish.t_valid_q && (u_mshr.u_finish.t_id_q == index_t'(entry));
      in_requeue[entry] = u_mshr.requeue_valid_q &&
          (u_mshr.requeue_index_q == index_t'(entry));
      in_delivered[entry] = u_mshr.delivered_valid_q &&
          (u_mshr.delivered_index_q == index_t'(entry));
      places[entry] = 32'(in_queue_register[entry]) + in_send[entry] + in_memory[entry] +
          32'(in_delivered[entry]) + 32'(in_requeue[entry]) + in_run[entry] +
          32'(in_stage_b[entry]) + 32'(in_stage_c[entry]) + in_finish[entry] +
          32'(in_stage_t[entry]);
    end
  end

  // Tie the queues, stages and free list to the entries, so that induction
  // closes. An id is either free or valid, and a valid entry waits in at
  // most one queue or stage, which its flags agree with.
  always_comb begin
    if (rst_ni) begin
      assert (32'(u_mshr.u_alloc.fresh_q) <= Entries);
      assert (32'(u_mshr.u_alloc.u_free_list.count_q) <= Entries);
      assert (32'(u_mshr.u_alloc.u_free_list.write_pointer_q) ==
              (32'(u_mshr.u_alloc.u_free_list.read_pointer_q) +
               32'(u_mshr.u_alloc.u_free_list.count_q)) % Entries);
      assert (32'(u_mshr.u_data.u_data_fifo.count_q) <= 2);
      assert (32'(u_mshr.u_data.u_data_fifo.write_pointer_q) ==
              (32'(u_mshr.u_data.u_data_fifo.read_pointer_q) +
               32'(u_mshr.u_data.u_data_fifo.count_q)) % 2);
      if (u_mshr.u_data.u_data_fifo.count_q == 2'd2) begin
        assert (u_mshr.u_data.last_push_q ==
                data_slots[(32'(u_mshr.u_data.u_data_fifo.read_pointer_q) + 1) % 2]);
      end
      assert (32'(u_mshr.u_send.u_send_queue.count_q) <= Entries);
      assert (32'(u_mshr.u_send.u_send_queue.tail_q) ==
              (32'(u_mshr.u_send.u_send_queue.head_q) +
               32'(u_mshr.u_send.u_send_queue.count_q)) % Entries);
      assert (32'(u_mshr.u_send.u_memory_queue.count_q) <= Entries);
      assert (32'(u_mshr.u_send.u_memory_queue.tail_q) ==
              (32'(u_mshr.u_send.u_memory_queue.head_q) +
               32'(u_mshr.u_send.u_memory_queue.count_q)) % Entries);
      assert (32'(u_mshr.u_run_queue.count_q) <= Entries);
      assert (32'(u_mshr.u_run_queue.tail_q) ==
              (32'(u_mshr.u_run_queue.head_q) + 32'(u_mshr.u_run_queue.count_q)) % Entries);
      assert (32'(u_mshr.u_finish.u_finish_queue.count_q) <= Entries);
      assert (32'(u_mshr.u_finish.u_finish_queue.tail_q) ==
              (32'(u_mshr.u_finish.u_finish_queue.head_q) +
               32'(u_mshr.u_finish.u_finish_queue.count_q)) % Entries);

      for (int entry = 0; entry < Entries; entry++) begin
        if (!u_mshr.entry_q[entry].valid) begin
          assert (u_mshr.entry_q[entry] == '0);
          assert (places[entry] == 0);
          assert (in_data[entry] == 0);
          assert (in_free[entry] == 32'(entry < 32'(u_mshr.u_alloc.fresh_q)));
        end else begin
          assert (entry < 32'(u_mshr.u_alloc.fresh_q));
          assert (in_free[entry] == 0);
          assert (places[entry] <= 1);
          assert (in_data[entry] <= 1);

          // Flags that hold in every phase
          if (u_mshr.entry_q[entry].filled) assert (u_mshr.entry_q[entry].data);
          if (u_mshr.entry_q[entry].data_owed) assert (u_mshr.entry_q[entry].error);
          if (u_mshr.entry_q[entry].protocol) assert (u_mshr.entry_q[entry].error);
          if (u_mshr.entry_q[entry].error) assert (u_mshr.entry_q[entry].go);
          if (u_mshr.entry_q[entry].step) assert (!u_mshr.entry_q[entry].error);
          if (u_mshr.entry_q[entry].go && !u_mshr.entry_q[entry].device) begin
            assert (u_mshr.entry_q[entry].sent);
          end
          if (u_mshr.entry_q[entry].device) begin
            assert (u_mshr.entry_q[entry].go == u_mshr.entry_q[entry].data);
          end

          // Data in the FIFO
          if (in_data[entry] != 0) begin
            assert (u_mshr.entry_q[entry].data && !u_mshr.entry_q[entry].filled);
            assert (places[entry] == 0);
            if (!u_mshr.entry_q[entry].device) begin
              assert (expects_data(u_mshr.entry_q[entry].kind));
            end
          end else if (u_mshr.entry_q[entry].data && !u_mshr.entry_q[entry].filled) begin
            assert (u_mshr.entry_q[entry].go);
            assert (u_mshr.entry_q[entry].error || !expects_data(u_mshr.entry_q[entry].kind));
          end

          // Queue and stage phases
          if (in_queue_register[entry] || (in_send[entry] != 0) || (in_memory[entry] != 0)) begin
            assert (!u_mshr.entry_q[entry].sent && !u_mshr.entry_q[entry].go);
            assert (!u_mshr.entry_q[entry].data && !u_mshr.entry_q[entry].filled);
            assert (!u_mshr.entry_q[entry].closing && !u_mshr.entry_q[entry].step);
          end
          if (in_queue_register[entry]) begin
            assert (u_mshr.entry_q[entry].device == u_mshr.u_alloc.queue_device_q);
          end
          if (in_memory[entry] != 0) assert (u_mshr.entry_q[entry].device);
          if (in_delivered[entry] || in_requeue[entry] || (in_run[entry] != 0) ||
              in_stage_b[entry] || in_stage_c[entry]) begin
            assert (u_mshr.entry_q[entry].go);
            assert (!u_mshr.entry_q[entry].closing && !u_mshr.entry_q[entry].step);
          end
          assert (((in_finish[entry] != 0) || in_stage_t[entry]) ==
                  (u_mshr.entry_q[entry].closing || u_mshr.entry_q[entry].step));
          if ((in_finish[entry] != 0) || in_stage_t[entry]) begin
            assert (u_mshr.entry_q[entry].go);
            assert (u_mshr.entry_q[entry].closing != u_mshr.entry_q[entry].step);
          end
          if ((places[entry] != 0) && u_mshr.entry_q[entry].go) begin
            assert (u_mshr.entry_q[entry].filled || !expects_data(u_mshr.entry_q[entry].kind) ||
                    (u_mshr.entry_q[entry].error &&
                     !(u_mshr.entry_q[entry].data_owed && !u_mshr.entry_q[entry].data)));
          end

          // Without a queue or stage an entry waits for its GO, its memory
          // read or its data
          if (places[entry] == 0) begin
            if (!u_mshr.entry_q[entry].go) begin
              assert (u_mshr.entry_q[entry].sent);
            end else if (u_mshr.entry_q[entry].error) begin
              assert ((in_data[entry] != 0) || u_mshr.entry_q[entry].data_owed);
            end else begin
              assert (!u_mshr.entry_q[entry].filled);
              assert ((in_data[entry] != 0) || (!u_mshr.entry_q[entry].data &&
                      expects_data(u_mshr.entry_q[entry].kind)));
            end
          end
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // Data leaves the FIFO only into the live entry that took it. No data
      // of an entry failed by its GO reaches the fill path, also in the GO's
      // own cycle, and a data request held from the cycle before has its GO.
      if (u_mshr.pop_valid) begin
        assert (u_mshr.pop_entry.valid && u_mshr.pop_entry.data && !u_mshr.pop_entry.filled);
      end
      if (u_mshr.data_fill_fire) assert (!(u_mshr.pop_entry.error || u_mshr.pop_go_failed));
      if (u_mshr.u_runner.locked_q && u_mshr.u_runner.lock_data_q) assert (u_mshr.pop_entry.go);

      // The one-hot selects of the FIFO head and of runner stages B and C
      // name the ids those stages hold, and nothing while they are empty
      if (u_mshr.pop_valid) begin
        assert (u_mshr.u_data.head_select_q == (Entries'(1) << u_mshr.pop_index));
      end else begin
        assert (u_mshr.u_data.head_select_q == '0);
      end
      if (u_mshr.u_runner.b_valid_q) begin
        assert (u_mshr.u_runner.b_select_q == (Entries'(1) << u_mshr.u_runner.b_id_q));
      end else begin
        assert (u_mshr.u_runner.b_select_q == '0);
      end
      if (u_mshr.u_runner.c_valid_q) begin
        assert (u_mshr.u_runner.c_select_q == (Entries'(1) << u_mshr.u_runner.c_id_q));
      end else begin
        assert (u_mshr.u_runner.c_select_q == '0);
      end

      // A GO never queues the entry whose data leaves the FIFO in its cycle,
      // which the data push does instead
      if (u_mshr.go_push[0]) begin
        assert (!(u_mshr.pop_fire && (u_mshr.pop_index == u_mshr.go_index[0])));
      end
    end
  end

endmodule
