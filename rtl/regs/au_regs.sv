// Register block

`include "au_assert.svh"

module au_regs
  import au_pkg::*;
  import au_regs_pkg::*;
#(
    parameter au_cfg_t Cfg = AuCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // APB slave
    input  logic                         pclk_i,
    input  logic                         presetn_i,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic      [ApbAddrWidth-1:0] paddr_i,
    input  reg_data_t                    pwdata_i,
    input  reg_strb_t                    pstrb_i,
    input  logic      [             2:0] pprot_i,
    output logic                         pready_o,
    output reg_data_t                    prdata_o,
    output logic                         pslverr_o,

    // Configuration
    output csr_cfg_t csr_o,

    // Software bias flips
    output logic         flip_req_valid_o,
    input  logic         flip_req_ready_i,
    output flip_req_t    flip_req_o,
    input  flip_status_t flip_status_i,

    // Bias queries
    output logic        bias_query_valid_o,
    input  logic        bias_query_ready_i,
    output granule_id_t bias_query_o,
    input  logic        bias_answer_valid_i,
    input  logic        bias_answer_device_i,

    // Maintenance commands
    output logic          maint_cmd_valid_o,
    input  logic          maint_cmd_ready_i,
    output maint_cmd_t    maint_cmd_o,
    input  maint_status_t maint_status_i,

    // Walk step figures
    input  walk_stats_t walk_stats_i,
    output logic        walk_stats_clear_o,

    // Error events
    input logic       [ErrSources-1:0] err_valid_i,
    input err_event_t [ErrSources-1:0] err_i,

    output logic irq_o
);

  localparam int unsigned LineLinesBits = LineAddrWidth;
  localparam int unsigned DmBaseBits = PaWidth - DmBaseLowBit;
  localparam int unsigned DmBaseLineZeros = DmBaseLowBit - LineOffsetBits;
  localparam logic [WindowGranuleBits-1:0] TableGranules = WindowGranuleBits'(Cfg.BiasGranules);
  localparam logic [DmBaseBits:0] TopUnit = {1'b1, DmBaseBits'(0)};

  // Build description
  localparam reg_data_t IdValue = {BlockId, MapVersion};
  localparam reg_data_t GeometryValue = {
    5'd0,
    3'(Cfg.NumPorts),
    4'd0,
    4'(Cfg.NumBanks),
    4'd0,
    4'($clog2(Cfg.NumSets)),
    3'd0,
    5'(Cfg.NumWays)
  };
  localparam reg_data_t ResourcesValue = {
    4'd0, 4'(Cfg.MshrMerges), 1'b0, 7'(Cfg.NumEvicts), 7'd0, 9'(Cfg.NumMshrs)
  };
  localparam reg_data_t WidthsValue = {
    9'd0,
    3'(Cfg.H2dRspLanes),
    1'b0,
    3'(Cfg.D2hReqLanes),
    8'(Cfg.MemDataWidth / 8),
    8'(Cfg.PortDataWidth / 8)
  };
  localparam reg_data_t BiasGranulesValue = reg_data_t'(Cfg.BiasGranules);

  // Crossing
  logic req_crossing;
  reg_req_t req_crossing_data;
  logic req_sync;
  logic start;
  logic access_valid_q;
  reg_req_t access_q;
  logic ack_q;
  reg_rsp_t rsp_d, rsp_q;

  // Access decode
  reg_data_t byte_mask;
  reg_data_t clear_bits;
  logic write;
  logic refuse;
  logic mapped;
  reg_data_t read_data;

  // Configuration registers
  logic clean_evict_d, clean_evict_q;
  logic [DmBaseBits-1:0] dm_base_d, dm_base_q;
  logic [DmSizeBits-1:0] dm_size_d, dm_size_q;
  logic [InterleaveBits-1:0] interleave_d, interleave_q;
  logic [GranuleShiftBits-1:0] granule_d, granule_q;
  logic [DmBaseBits:0] units_below_top;
  logic [DmSizeBits-1:0] window_units;
  logic [WindowGranuleBits-1:0] window_granules_q;

  // Bias flips and queries
  granule_id_t flip_granule_d, flip_granule_q;
  logic flip_to_device_d, flip_to_device_q;
  logic flip_valid_d, flip_valid_q;
  flip_req_t flip_req_d, flip_req_q;
  granule_id_t flip_last_granule_d, flip_last_granule_q;
  logic flip_last_cancelled_d, flip_last_cancelled_q;
  granule_id_t query_granule_d, query_granule_q;
  logic query_valid_d, query_valid_q;
  logic query_pending_d, query_pending_q;
  logic query_answered_d, query_answered_q;
  logic query_device_d, query_device_q;

  // Maintenance
  line_addr_t maint_base_d, maint_base_q;
  line_addr_t maint_lines_d, maint_lines_q;
  maint_op_e maint_op_d, maint_op_q;
  logic maint_whole_d, maint_whole_q;
  logic maint_valid_d, maint_valid_q;
  maint_cmd_t maint_cmd_d, maint_cmd_q;
  logic [LineLinesBits:0] maint_end;
  logic maint_range_ok_q;
  logic walk_clear_q;

  // Error log and interrupt
  logic err_clear_valid;
  logic err_clear_overflow;
  logic err_count_clear;
  logic [ErrSourceBits-1:0] err_count_class;
  logic err_record_valid;
  logic err_overflow;
  err_class_e err_record_class;
  logic [ErrSourceBits-1:0] err_record_source;
  line_addr_t err_record_addr;
  logic [15:0] err_record_info;
  err_count_t [ErrClasses-1:0] err_count;
  logic [ErrClasses-1:0] err_class_seen;
  irq_bits_t irq_status_d, irq_status_q;
  irq_bits_t irq_enable_d, irq_enable_q;
  irq_bits_t irq_set;
  logic irq_q;

  // Granules in a window of the given size
  function automatic logic [WindowGranuleBits-1:0] granules_of(logic [DmSizeBits-1:0] size,
                                                               logic [GranuleShiftBits-1:0] shift);
    logic [GranuleShiftBits-1:0] distance;
    distance = GranuleShiftBits'(GranuleShiftMax) - shift;
    return WindowGranuleBits'(size) << distance;
  endfunction

  // Window unit that holds a granule, for the assertions
  function automatic logic [DmBaseBits:0] unit_of(logic [DmBaseBits-1:0] base,
                                                  logic [WindowGranuleBits-1:0] granule,
                                                  logic [GranuleShiftBits-1:0] shift);
    logic [GranuleShiftBits-1:0] distance;
    distance = GranuleShiftBits'(GranuleShiftMax) - shift;
    return {1'b0, base} + (DmBaseBits + 1)'(granule >> distance);
  endfunction

  // Register with the bytes of the write merged in
  function automatic reg_data_t merged(reg_data_t old, reg_data_t wdata, reg_data_t mask);
    return (old & ~mask) | (wdata & mask);
  endfunction

  // APB front end
  au_regs_apb u_apb (
      .pclk_i    (pclk_i),
      .presetn_i (presetn_i),
      .rst_ni    (rst_ni),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .pready_o  (pready_o),
      .prdata_o  (prdata_o),
      .pslverr_o (pslverr_o),
      .req_o     (req_crossing),
      .req_data_o(req_crossing_data),
      .ack_i     (ack_q),
      .rsp_i     (rsp_q)
  );

  // Take a crossing access once the reset sequencer is done
  au_sync #(
      .Stages    (2),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(req_crossing),
      .data_o(req_sync)
  );

  assign start = req_sync && !access_valid_q && !ack_q && init_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
      ack_q <= 1'b0;
    end else begin
      access_valid_q <= start;
      if (access_valid_q) begin
        ack_q <= 1'b1;
      end else if (!req_sync) begin
        ack_q <= 1'b0;
      end
    end
  end

  // The front end holds the payload stable while its request is up
  always_ff @(posedge clk_i) begin
    if (start) begin
      access_q <= req_crossing_data;
    end
    if (access_valid_q) begin
      rsp_q <= rsp_d;
    end
  end

  // Decode the access
  always_comb begin
    for (int unsigned lane = 0; lane < ApbStrbWidth; lane++) begin
      byte_mask[lane*8+:8] = {8{access_q.strb[lane]}};
    end
  end

  assign write = access_valid_q && access_q.write;
  assign clear_bits = access_q.wdata & byte_mask;

  // Read data and the map
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    case (access_q.addr)
      word_of(OffsetId): read_data = IdValue;
      word_of(OffsetGeometry): read_data = GeometryValue;
      word_of(OffsetResources): read_data = ResourcesValue;
      word_of(OffsetWidths): read_data = WidthsValue;
      word_of(OffsetBiasGranules): read_data = BiasGranulesValue;
      word_of(OffsetCacheCtrl): read_data[0] = clean_evict_q;
      word_of(OffsetDmBaseLo): read_data[31:DmBaseLowBit] = dm_base_q[DmBaseLoBits-1:0];
      word_of(OffsetDmBaseHi): read_data[AddrHiBits-1:0] = dm_base_q[DmBaseBits-1:DmBaseLoBits];
      word_of(OffsetDmSize): read_data[DmSizeBits-1:0] = dm_size_q;
      word_of(OffsetDmInterleave): read_data[InterleaveBits-1:0] = interleave_q;
      word_of(OffsetBiasGranule): read_data[GranuleShiftBits-1:0] = granule_q;
      word_of(
          OffsetFlipReq
      ): begin
        read_data[GranuleIdWidth-1:0] = flip_granule_q;
        read_data[FlipToDeviceBit] = flip_to_device_q;
      end
      word_of(
          OffsetFlipStatus
      ): begin
        read_data[0] = flip_valid_q;
        read_data[1] = flip_status_i.busy;
        read_data[2] = flip_last_cancelled_q;
        read_data[31:16] = flip_last_granule_q;
      end
      word_of(
          OffsetBiasQuery
      ): begin
        read_data[GranuleIdWidth-1:0] = query_granule_q;
        read_data[QueryPendingBit] = query_pending_q;
        read_data[QueryValidBit] = query_answered_q;
        read_data[QueryDeviceBit] = query_device_q;
      end
      word_of(OffsetMaintBaseLo): read_data[31:LineOffsetBits] = maint_base_q[LineLoBits-1:0];
      word_of(
          OffsetMaintBaseHi
      ):
      read_data[AddrHiBits-1:0] = maint_base_q[LineAddrWidth-1:LineLoBits];
      word_of(OffsetMaintLinesLo): read_data = maint_lines_q[31:0];
      word_of(OffsetMaintLinesHi): read_data[LinesHiBits-1:0] = maint_lines_q[LineAddrWidth-1:32];
      word_of(
          OffsetMaintCmd
      ): begin
        read_data[1:0] = maint_op_q;
        read_data[MaintWholeBit] = maint_whole_q;
      end
      word_of(
          OffsetMaintStatus
      ): begin
        read_data[0] = maint_valid_q;
        read_data[1] = maint_status_i.busy;
      end
      word_of(
          OffsetWalkStats
      ): begin
        read_data[WalkWaitBits-1:0] = walk_stats_i.longest_wait;
        read_data[WalkRetriesLowBit+:WalkRetryBits] = walk_stats_i.busy_retries;
      end
      word_of(
          OffsetErrStatus
      ): begin
        read_data[0] = err_record_valid;
        read_data[1] = err_overflow;
        read_data[7:4] = err_record_class;
        read_data[11:8] = err_record_source;
      end
      word_of(OffsetErrAddrLo): read_data[31:LineOffsetBits] = err_record_addr[LineLoBits-1:0];
      word_of(
          OffsetErrAddrHi
      ):
      read_data[AddrHiBits-1:0] = err_record_addr[LineAddrWidth-1:LineLoBits];
      word_of(OffsetErrInfo): read_data[15:0] = err_record_info;
      word_of(OffsetIrqStatus): read_data[IrqBits-1:0] = irq_status_q;
      word_of(OffsetIrqEnable): read_data[IrqBits-1:0] = irq_enable_q;
      default: begin
        if ((access_q.addr[WordAddrWidth-1:4] == word_of(
                OffsetErrCount
            ) [WordAddrWidth-1:4]) && (access_q.addr[3:0] != '0)) begin
          read_data[ErrCountBits-1:0] = err_count[access_q.addr[3:0]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Error log clears
  assign err_clear_valid = write && (access_q.addr == word_of(OffsetErrStatus)) && clear_bits[0];
  assign err_clear_overflow = write && (access_q.addr == word_of(OffsetErrStatus)) && clear_bits[1];
  assign err_count_clear = write && mapped && (access_q.addr[WordAddrWidth-1:4] == word_of(
      OffsetErrCount
  ) [WordAddrWidth-1:4]);
  assign err_count_class = access_q.addr[3:0];

  // Walk figures clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_clear_q <= 1'b0;
    end else begin
      walk_clear_q <= write && (access_q.addr == word_of(OffsetWalkStats)) &&
          clear_bits[WalkClearBit];
    end
  end

  // Interrupt sources
  always_comb begin
    irq_set = '0;
    irq_set[ErrClasses-1:1] = err_class_seen[ErrClasses-1:1];
    irq_set[IrqMaintDone] = maint_status_i.done;
    irq_set[IrqFlipDone] = flip_status_i.done;
    irq_set[IrqFlipCancelled] = flip_status_i.cancelled;
  end

  // Window units below 2^52
  assign units_below_top = TopUnit - {1'b0, dm_base_q};
  assign window_units = (units_below_top < (DmBaseBits + 1)'(dm_size_q)) ?
      DmSizeBits'(units_below_top) : dm_size_q;

  // Windowed range checks, kept one cycle behind the registers they read
  assign maint_end = {1'b0, maint_base_q} + {1'b0, maint_lines_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_granules_q <= '0;
      maint_range_ok_q  <= 1'b0;
    end else begin
      window_granules_q <= granules_of(window_units, granule_q);
      maint_range_ok_q <= (maint_lines_q != '0) &&
          (!maint_end[LineLinesBits] || (maint_end[LineLinesBits-1:0] == '0));
    end
  end

  // Register writes and events
  always_comb begin
    reg_data_t value;

    clean_evict_d = clean_evict_q;
    dm_base_d = dm_base_q;
    dm_size_d = dm_size_q;
    interleave_d = interleave_q;
    granule_d = granule_q;
    flip_granule_d = flip_granule_q;
    flip_to_device_d = flip_to_device_q;
    flip_valid_d = flip_valid_q;
    flip_req_d = flip_req_q;
    flip_last_granule_d = flip_last_granule_q;
    flip_last_cancelled_d = flip_last_cancelled_q;
    query_granule_d = query_granule_q;
    query_valid_d = query_valid_q;
    query_pending_d = query_pending_q;
    query_answered_d = query_answered_q;
    query_device_d = query_device_q;
    maint_base_d = maint_base_q;
    maint_lines_d = maint_lines_q;
    maint_op_d = maint_op_q;
    maint_whole_d = maint_whole_q;
    maint_valid_d = maint_valid_q;
    maint_cmd_d = maint_cmd_q;
    irq_enable_d = irq_enable_q;
    irq_status_d = irq_status_q | irq_set;
    refuse = 1'b0;
    value = '0;

    // Hand-offs to the engines
    if (flip_valid_q && flip_req_ready_i) begin
      flip_valid_d = 1'b0;
    end
    if (maint_valid_q && maint_cmd_ready_i) begin
      maint_valid_d = 1'b0;
    end
    if (query_valid_q && bias_query_ready_i) begin
      query_valid_d = 1'b0;
    end

    // Reports from the engines
    if (flip_status_i.done || flip_status_i.cancelled) begin
      flip_last_granule_d   = flip_status_i.granule;
      flip_last_cancelled_d = flip_status_i.cancelled;
    end
    if (bias_answer_valid_i) begin
      query_pending_d  = 1'b0;
      query_answered_d = 1'b1;
      query_device_d   = bias_answer_device_i;
    end

    // Software writes
    if (write) begin
      case (access_q.addr)
        word_of(
            OffsetCacheCtrl
        ): begin
          value = merged(reg_data_t'(clean_evict_q), access_q.wdata, byte_mask);
          clean_evict_d = value[0];
        end
        word_of(
            OffsetDmBaseLo
        ): begin
          value =
              merged({dm_base_q[DmBaseLoBits-1:0], DmBaseLowBit'(0)}, access_q.wdata, byte_mask);
          dm_base_d[DmBaseLoBits-1:0] = value[31:DmBaseLowBit];
        end
        word_of(
            OffsetDmBaseHi
        ): begin
          value =
              merged(reg_data_t'(dm_base_q[DmBaseBits-1:DmBaseLoBits]), access_q.wdata, byte_mask);
          dm_base_d[DmBaseBits-1:DmBaseLoBits] = value[AddrHiBits-1:0];
        end
        word_of(
            OffsetDmSize
        ): begin
          value = merged(reg_data_t'(dm_size_q), access_q.wdata, byte_mask);
          if (granules_of(value[DmSizeBits-1:0], granule_q) > TableGranules) begin
            refuse = 1'b1;
          end else begin
            dm_size_d = value[DmSizeBits-1:0];
          end
        end
        word_of(
            OffsetDmInterleave
        ): begin
          value = merged(reg_data_t'(interleave_q), access_q.wdata, byte_mask);
          interleave_d = value[InterleaveBits-1:0];
        end
        word_of(
            OffsetBiasGranule
        ): begin
          value = merged(reg_data_t'(granule_q), access_q.wdata, byte_mask);
          if ((value[GranuleShiftBits-1:0] > GranuleShiftBits'(GranuleShiftMax)) || (granules_of(
                  dm_size_q, value[GranuleShiftBits-1:0]
              ) > TableGranules)) begin
            refuse = 1'b1;
          end else begin
            granule_d = value[GranuleShiftBits-1:0];
          end
        end
        word_of(
            OffsetFlipReq
        ): begin
          value = merged({15'd0, flip_to_device_q, flip_granule_q}, access_q.wdata, byte_mask);
          if (value[StartBit] && (flip_valid_q || (dm_size_q == '0) ||
                                  (WindowGranuleBits'(value[GranuleIdWidth-1:0]) >=
                                   window_granules_q))) begin
            refuse = 1'b1;
          end else begin
            flip_granule_d   = value[GranuleIdWidth-1:0];
            flip_to_device_d = value[FlipToDeviceBit];
            if (value[StartBit]) begin
              flip_valid_d = 1'b1;
              flip_req_d.granule = value[GranuleIdWidth-1:0];
              flip_req_d.to_device = value[FlipToDeviceBit];
            end
          end
        end
        word_of(
            OffsetBiasQuery
        ): begin
          value = merged(reg_data_t'(query_granule_q), access_q.wdata, byte_mask);
          if (|access_q.strb[1:0]) begin
            if (query_pending_q || (WindowGranuleBits'(value[GranuleIdWidth-1:0]) >=
                                    window_granules_q)) begin
              refuse = 1'b1;
            end else begin
              query_granule_d  = value[GranuleIdWidth-1:0];
              query_valid_d    = 1'b1;
              query_pending_d  = 1'b1;
              query_answered_d = 1'b0;
            end
          end
        end
        word_of(
            OffsetMaintBaseLo
        ): begin
          value = merged({maint_base_q[LineLoBits-1:0], 6'd0}, access_q.wdata, byte_mask);
          maint_base_d[LineLoBits-1:0] = value[31:LineOffsetBits];
        end
        word_of(
            OffsetMaintBaseHi
        ): begin
          value = merged(reg_data_t'(maint_base_q[LineAddrWidth-1:LineLoBits]), access_q.wdata,
                         byte_mask);
          maint_base_d[LineAddrWidth-1:LineLoBits] = value[AddrHiBits-1:0];
        end
        word_of(
            OffsetMaintLinesLo
        ): begin
          value = merged(maint_lines_q[31:0], access_q.wdata, byte_mask);
          maint_lines_d[31:0] = value;
        end
        word_of(
            OffsetMaintLinesHi
        ): begin
          value = merged(reg_data_t'(maint_lines_q[LineAddrWidth-1:32]), access_q.wdata, byte_mask);
          maint_lines_d[LineAddrWidth-1:32] = value[LinesHiBits-1:0];
        end
        word_of(
            OffsetMaintCmd
        ): begin
          value = merged({27'd0, maint_whole_q, 2'd0, maint_op_q}, access_q.wdata, byte_mask);
          if (value[StartBit] && (maint_valid_q || (value[1:0] == MaintNone) ||
                                  (!value[MaintWholeBit] && !maint_range_ok_q))) begin
            refuse = 1'b1;
          end else begin
            maint_op_d = maint_op_e'(value[1:0]);
            maint_whole_d = value[MaintWholeBit];
            if (value[StartBit]) begin
              maint_valid_d = 1'b1;
              maint_cmd_d.op = maint_op_e'(value[1:0]);
              maint_cmd_d.whole = value[MaintWholeBit];
              maint_cmd_d.base = maint_base_q;
              maint_cmd_d.lines = maint_lines_q;
            end
          end
        end
        word_of(
            OffsetIrqStatus
        ): begin
          irq_status_d = (irq_status_q & ~clear_bits[IrqBits-1:0]) | irq_set;
        end
        word_of(
            OffsetIrqEnable
        ): begin
          value = merged(reg_data_t'(irq_enable_q), access_q.wdata, byte_mask);
          irq_enable_d = value[IrqBits-1:0] & IrqMask;
        end
        default: begin
        end
      endcase
    end
    irq_status_d = irq_status_d & IrqMask;
  end

  // Answer of the access
  assign rsp_d = '{error: !mapped || refuse, rdata: access_q.write ? '0 : read_data};

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_evict_q <= 1'b0;
      dm_base_q <= '0;
      dm_size_q <= '0;
      interleave_q <= '0;
      granule_q <= '0;
      flip_granule_q <= '0;
      flip_to_device_q <= 1'b0;
      flip_valid_q <= 1'b0;
      flip_req_q <= '0;
      flip_last_granule_q <= '0;
      flip_last_cancelled_q <= 1'b0;
      query_granule_q <= '0;
      query_valid_q <= 1'b0;
      query_pending_q <= 1'b0;
      query_answered_q <= 1'b0;
      query_device_q <= 1'b0;
      maint_base_q <= '0;
      maint_lines_q <= '0;
      maint_op_q <= MaintNone;
      maint_whole_q <= 1'b0;
      maint_valid_q <= 1'b0;
      maint_cmd_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      clean_evict_q <= clean_evict_d;
      dm_base_q <= dm_base_d;
      dm_size_q <= dm_size_d;
      interleave_q <= interleave_d;
      granule_q <= granule_d;
      flip_granule_q <= flip_granule_d;
      flip_to_device_q <= flip_to_device_d;
      flip_valid_q <= flip_valid_d;
      flip_req_q <= flip_req_d;
      flip_last_granule_q <= flip_last_granule_d;
      flip_last_cancelled_q <= flip_last_cancelled_d;
      query_granule_q <= query_granule_d;
      query_valid_q <= query_valid_d;
      query_pending_q <= query_pending_d;
      query_answered_q <= query_answered_d;
      query_device_q <= query_device_d;
      maint_base_q <= maint_base_d;
      maint_lines_q <= maint_lines_d;
      maint_op_q <= maint_op_d;
      maint_whole_q <= maint_whole_d;
      maint_valid_q <= maint_valid_d;
      maint_cmd_q <= maint_cmd_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Error log
  au_regs_errlog u_errlog (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .err_valid_i        (err_valid_i),
      .err_i              (err_i),
      .clear_valid_i      (err_clear_valid),
      .clear_overflow_i   (err_clear_overflow),
      .count_clear_i      (err_count_clear),
      .count_clear_class_i(err_count_class),
      .count_clear_mask_i (clear_bits[ErrCountBits-1:0]),
      .record_valid_o     (err_record_valid),
      .overflow_o         (err_overflow),
      .record_class_o     (err_record_class),
      .record_source_o    (err_record_source),
      .record_addr_o      (err_record_addr),
      .record_info_o      (err_record_info),
      .count_o            (err_count),
      .class_seen_o       (err_class_seen)
  );

  // Outputs
  assign csr_o = '{
          clean_evict: clean_evict_q,
          dm_base: {dm_base_q, DmBaseLineZeros'(0)},
          dm_size: dm_size_q,
          interleave: interleave_q,
          granule: granule_q
      };
  assign flip_req_valid_o = flip_valid_q;
  assign flip_req_o = flip_req_q;
  assign bias_query_valid_o = query_valid_q;
  assign bias_query_o = query_granule_q;
  assign maint_cmd_valid_o = maint_valid_q;
  assign maint_cmd_o = maint_cmd_q;
  assign walk_stats_clear_o = walk_clear_q;
  assign irq_o = irq_q;

  // Assertions
  `AU_ASSERT_INIT(table_fits, (Cfg.BiasGranules >= 1) && (Cfg.BiasGranules <= MaxGranules))
  `AU_ASSERT_KNOWN(engine_inputs_known, {init_done_i, flip_req_ready_i, bias_query_ready_i,
                                         bias_answer_valid_i, maint_cmd_ready_i, flip_status_i.done,
                                         flip_status_i.cancelled, maint_status_i.done})
  `AU_ASSERT_KNOWN(outputs_known, {flip_req_valid_o, bias_query_valid_o, maint_cmd_valid_o, irq_o})
  `AU_ASSERT_STABLE_VALID(flip_req_stable, flip_req_valid_o, flip_req_ready_i, flip_req_o)
  `AU_ASSERT_STABLE_VALID(query_stable, bias_query_valid_o, bias_query_ready_i, bias_query_o)
  `AU_ASSERT_STABLE_VALID(maint_cmd_stable, maint_cmd_valid_o, maint_cmd_ready_i, maint_cmd_o)
  `AU_ASSERT(flip_report_single, !(flip_status_i.done && flip_status_i.cancelled))
  `AU_ASSERT(answer_only_when_asked, bias_answer_valid_i |-> query_pending_q)
  `AU_ASSERT(granule_in_range, granule_q <= GranuleShiftBits'(GranuleShiftMax))
  `AU_ASSERT(window_fits_table, granules_of(dm_size_q, granule_q) <= TableGranules)
  `AU_ASSERT(window_below_top, (window_granules_q != '0) |-> (unit_of($past(dm_base_q),
                                                                      window_granules_q - 1'b1,
                                                                      $past(granule_q)) < TopUnit))
  `AU_ASSERT(maint_command_valid, maint_cmd_valid_o |-> (maint_cmd_o.op != MaintNone))
  `AU_ASSERT(access_after_init, access_valid_q |-> init_done_i)
  `AU_ASSERT(ack_holds_answer, (ack_q && $past(ack_q)) |-> $stable(rsp_q))
  `AU_ASSERT(walk_clear_pulse, walk_stats_clear_o |=> !walk_stats_clear_o)
  `AU_ASSERT(irq_needs_enable, irq_o |-> $past(|(irq_status_q & irq_enable_q)))

endmodule
