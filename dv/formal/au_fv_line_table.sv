// Line table ownership checks

module au_fv_line_table
  import au_pkg::*;
#(
    parameter int unsigned Entries = 2,
    parameter int unsigned IdWidth = 1,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic                        rst_ni,
    input logic       [   Entries-1:0] valid_i,
    input line_addr_t [   Entries-1:0] addr_i,
    input logic                        alloc_valid_i,
    input logic                        alloc_ready_i,
    input line_addr_t                  alloc_addr_i,
    input logic       [IndexWidth-1:0] alloc_index_i,
    input line_addr_t                  lookup_addr_i,
    input logic                        lookup_hit_i,
    input logic       [   IdWidth-1:0] lookup_id_i
);

  // Entries that hold the allocated and the looked-up line
  logic [Entries-1:0] holds_alloc_line;
  logic [Entries-1:0] holds_lookup_line;
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      holds_alloc_line[entry]  = valid_i[entry] && (addr_i[entry] == alloc_addr_i);
      holds_lookup_line[entry] = valid_i[entry] && (addr_i[entry] == lookup_addr_i);
    end
  end

  // S3 allocates only a line that no entry holds, as its S1 lookup missed
  // and the arbiter kept the set's other operations out of S1 to S3
  always_comb begin
    if (rst_ni && alloc_valid_i) assume (holds_alloc_line == '0);
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      if (alloc_valid_i && alloc_ready_i) assert (!valid_i[alloc_index_i]);
      assert ((holds_lookup_line & (holds_lookup_line - 1'b1)) == '0);
      assert (lookup_hit_i == (holds_lookup_line != '0));
      if (lookup_hit_i) begin
        assert ((lookup_id_i < Entries) && holds_lookup_line[lookup_id_i[IndexWidth-1:0]]);
      end
      for (int entry = 0; entry < Entries; entry++) begin
        for (int other = entry + 1; other < Entries; other++) begin
          assert (!(valid_i[entry] && valid_i[other] && (addr_i[entry] == addr_i[other])));
        end
      end
    end
  end

endmodule
