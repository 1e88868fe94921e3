// Accelerator port burst decode

package au_axi_burst_pkg;

  import au_pkg::*;

  localparam int unsigned OffsetWidth = LineOffsetBits;
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned WrapLineWidth = 4;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  // AXI burst types
  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr = 2'b01,
    BurstWrap = 2'b10,
    BurstReserved = 2'b11
  } burst_e;

  // Part of a burst not yet split into line visits
  typedef struct packed {
    axi_id_t                  id;
    line_addr_t               line;
    offset_t                  offset;
    logic [2:0]               size;
    logic                     fixed;
    logic                     single_visit;
    logic                     line_wrap;
    logic [WrapLineWidth-1:0] line_mask;
    offset_t                  wrap_mask;
    beat_count_t              beats;
    policy_e                  policy;
    logic                     decerr;
  } burst_t;

  // One run of beats inside one line
  typedef struct packed {
    axi_id_t     id;
    offset_t     offset;
    logic [2:0]  size;
    logic        fixed;
    offset_t     wrap_mask;
    beat_count_t beats;
    logic        last;
    logic        decerr;
  } visit_t;

  // Decode AxCACHE into the allocation policy
  function automatic policy_e decode_policy(logic [3:0] cache);
    if (!cache[1]) begin
      return PolicyDirect;
    end
    if (cache[3] || cache[2]) begin
      return PolicyWriteBack;
    end
    return PolicyStreaming;
  endfunction

  // Decode an address channel beat
  function automatic burst_t decode_burst(axi_id_t id, logic [AxiAddrWidth-1:0] addr,
                                          logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                          logic [3:0] cache);
    burst_t result;
    logic [14:0] total_bytes;

    total_bytes = ({7'd0, len} + 15'd1) << size;

    result.id = id;
    result.decerr = |addr[AxiAddrWidth-1:PaWidth];
    result.line = addr[PaWidth-1:OffsetWidth];
    result.offset = addr[OffsetWidth-1:0];
    result.size = size;
    result.fixed = (burst == BurstFixed);
    result.single_visit = result.fixed || result.decerr;
    result.line_wrap = 1'b0;
    result.line_mask = '0;
    result.wrap_mask = '1;
    result.beats = beat_count_t'({1'b0, len} + 9'd1);
    result.policy = decode_policy(cache);

    // Wrap inside one line or across a group of lines
    if (burst == BurstWrap) begin
      if (total_bytes <= 15'(LineBytes)) begin
        result.wrap_mask = offset_t'(total_bytes - 15'd1);
        result.single_visit = 1'b1;
      end else begin
        result.line_wrap = 1'b1;
        result.line_mask = WrapLineWidth'((total_bytes >> OffsetWidth) - 15'd1);
      end
    end
    return result;
  endfunction

  // Beats of the burst that fall in its current line
  function automatic beat_count_t visit_beats(burst_t burst);
    logic [OffsetWidth:0] room;

    if (burst.single_visit) begin
      return burst.beats;
    end
    room = (7'(LineBytes) - {1'b0, burst.offset}) + ((7'd1 << burst.size) - 7'd1);
    room = room >> burst.size;
    return ({2'b0, room} < burst.beats) ? {2'b0, room} : burst.beats;
  endfunction

  // Line after the current one in burst order
  function automatic line_addr_t next_line(burst_t burst);
    line_addr_t incremented;

    incremented = burst.line + line_addr_t'(1);
    if (!burst.line_wrap) begin
      return incremented;
    end
    return {
      burst.line[LineAddrWidth-1:WrapLineWidth],
      (burst.line[WrapLineWidth-1:0] & ~burst.line_mask) | (incremented[WrapLineWidth-1:0] & burst.line_mask)
    };
  endfunction

  // Line visit and the rest of the burst after it
  function automatic visit_t make_visit(burst_t burst, beat_count_t beats);
    visit_t visit;

    visit.id = burst.id;
    visit.offset = burst.offset;
    visit.size = burst.size;
    visit.fixed = burst.fixed;
    visit.wrap_mask = burst.wrap_mask;
    visit.beats = beats;
    visit.last = (beats == burst.beats);
    visit.decerr = burst.decerr;
    return visit;
  endfunction

  function automatic burst_t advance_burst(burst_t burst, beat_count_t beats);
    burst_t result;

    result = burst;
    result.line = next_line(burst);
    result.offset = '0;
    result.beats = burst.beats - beats;
    return result;
  endfunction

  // Address of the next beat inside a line
  function automatic offset_t next_offset(offset_t offset, logic [2:0] size, logic fixed,
                                          offset_t wrap_mask);
    offset_t size_mask;
    offset_t stepped;

    if (fixed) begin
      return offset;
    end
    size_mask = offset_t'((7'd1 << size) - 7'd1);
    stepped   = (offset & ~size_mask) + offset_t'(7'd1 << size);
    return (offset & ~wrap_mask) | (stepped & wrap_mask);
  endfunction

  // Bytes of the line that a beat may carry
  function automatic line_mask_t beat_bytes(offset_t offset, logic [2:0] size);
    line_mask_t result;
    logic [OffsetWidth:0] aligned;
    logic [OffsetWidth:0] upper;

    aligned = {1'b0, offset} & ~((7'd1 << size) - 7'd1);
    upper   = aligned + (7'd1 << size);
    for (int unsigned index = 0; index < LineBytes; index++) begin
      result[index] = (index >= 32'(offset)) && (index < 32'(upper));
    end
    return result;
  endfunction

endpackage
