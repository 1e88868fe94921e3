// Per-ID order harness

module axi_order_fv
  import au_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          alloc_valid_i,
    input logic alloc_index_i,
    input axi_id_t       alloc_id_i,
    input logic          release_valid_i,
    input logic release_index_i
);

  localparam int unsigned Entries = 2;

  logic [Entries-1:0] head;

  au_axi_order #(
      .Entries(Entries)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_index_i  (alloc_index_i),
      .alloc_id_i     (alloc_id_i),
      .release_valid_i(release_valid_i),
      .release_index_i(release_index_i),
      .head_o         (head)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb assume (rst_ni == !first_q);

  // Entries in use, their IDs and which of them came first
  logic [Entries-1:0] live_q;
  axi_id_t [Entries-1:0] id_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q  <= '0;
      older_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (release_valid_i) older_q[entry][release_index_i] <= 1'b0;
      end
      if (release_valid_i) live_q[release_index_i] <= 1'b0;
      if (alloc_valid_i) begin
        live_q[alloc_index_i] <= 1'b1;
        id_q[alloc_index_i] <= alloc_id_i;
        older_q[alloc_index_i] <= live_q & ~(release_valid_i ? (Entries'(1) << release_index_i) : '0);
      end
    end
  end

  // The slot owner allocates a free entry and releases a head
  always_comb begin
    if (rst_ni) begin
      assume (!alloc_valid_i || !live_q[alloc_index_i]);
      assume (!release_valid_i || head[release_index_i]);
    end
  end

  // Each live entry is a head exactly when no older live entry has its ID
  logic [Entries-1:0] expected_head;
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      expected_head[entry] = live_q[entry];
      for (int other = 0; other < Entries; other++) begin
        if (older_q[entry][other] && live_q[other] && (id_q[other] == id_q[entry])) begin
          expected_head[entry] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) assert (head == expected_head);
  end

  // Tie the harness to the tracker's lists, so that induction closes. An
  // entry the harness has released stays live in the tracker until its
  // registered release is applied. Every live entry is a head or follows
  // exactly one live entry of its ID, and the tail table names the youngest
  // live entry of each ID in use.
  localparam int unsigned Ids = 2 ** AxiIdWidth;
  localparam int unsigned IndexWidth = $clog2(Entries);

  logic [Entries-1:0] leaving;
  logic [Entries-1:0][Entries-1:0] follows;
  logic [Entries-1:0] has_before;
  logic [Ids-1:0] id_in_use;
  always_comb begin
    leaving = '0;
    if (u_order.release_valid_q) leaving[u_order.release_index_q] = 1'b1;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int other = 0; other < Entries; other++) begin
        follows[entry][other] = u_order.live_q[other] && u_order.has_next_q[other] &&
            (u_order.next_q[other] == IndexWidth'(entry));
      end
      has_before[entry] = (follows[entry] != '0);
    end
    id_in_use = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (u_order.live_q[entry]) id_in_use[u_order.id_q[entry]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_order.live_q == (live_q | leaving));
      assert ((live_q & leaving) == '0);
      if (u_order.release_valid_q) assert (u_order.head_q[u_order.release_index_q]);
      assert ((u_order.head_q & ~u_order.live_q) == '0);
      assert (u_order.tail_valid_q == id_in_use);
      for (int entry = 0; entry < Entries; entry++) begin
        if (u_order.live_q[entry]) begin
          assert (u_order.head_q[entry] == !has_before[entry]);
          assert (u_order.live_q[u_order.tail_q[u_order.id_q[entry]]]);
          assert (u_order.id_q[u_order.tail_q[u_order.id_q[entry]]] == u_order.id_q[entry]);
          assert (!u_order.has_next_q[u_order.tail_q[u_order.id_q[entry]]]);
          if (u_order.has_next_q[entry]) begin
            assert (u_order.next_q[entry] != IndexWidth'(entry));
            assert (u_order.live_q[u_order.next_q[entry]]);
            assert (u_order.id_q[u_order.next_q[entry]] == u_order.id_q[entry]);
          end
        end else begin
          assert (!u_order.has_next_q[entry]);
        end
        if (live_q[entry]) begin
          assert (u_order.id_q[entry] == id_q[entry]);
          assert ((older_q[entry] & ~live_q) == '0);
          assert (!older_q[entry][entry]);
        end
        for (int other = 0; other < Entries; other++) begin
          if ((other != entry) && u_order.live_q[entry] && u_order.live_q[other] &&
              (u_order.id_q[other] == u_order.id_q[entry])) begin
            assert (follows[entry][other] != follows[other][entry]);
          end
          if ((other != entry) && live_q[entry] && live_q[other] &&
              (id_q[other] == id_q[entry])) begin
            assert (older_q[entry][other] == follows[entry][other]);
          end
        end
      end
    end
  end

endmodule
