// Register block definitions

package au_regs_pkg;

  // APB geometry
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = ApbDataWidth / 8;
  localparam int unsigned WordAddrWidth = ApbAddrWidth - 2;

  typedef logic [WordAddrWidth-1:0] reg_addr_t;
  typedef logic [ApbDataWidth-1:0] reg_data_t;
  typedef logic [ApbStrbWidth-1:0] reg_strb_t;

  // Access handed from the APB front end to the core
  typedef struct packed {
    logic      write;
    reg_addr_t addr;
    reg_data_t wdata;
    reg_strb_t strb;
  } reg_req_t;

  // Answer handed back
  typedef struct packed {
    logic      error;
    reg_data_t rdata;
  } reg_rsp_t;

  // Byte offsets
  localparam logic [ApbAddrWidth-1:0] OffsetId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] OffsetGeometry = 12'h004;
  localparam logic [ApbAddrWidth-1:0] OffsetResources = 12'h008;
  localparam logic [ApbAddrWidth-1:0] OffsetWidths = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] OffsetBiasGranules = 12'h010;
  localparam logic [ApbAddrWidth-1:0] OffsetCacheCtrl = 12'h100;
  localparam logic [ApbAddrWidth-1:0] OffsetDmBaseLo = 12'h104;
  localparam logic [ApbAddrWidth-1:0] OffsetDmBaseHi = 12'h108;
  localparam logic [ApbAddrWidth-1:0] OffsetDmSize = 12'h10C;
  localparam logic [ApbAddrWidth-1:0] OffsetDmInterleave = 12'h110;
  localparam logic [ApbAddrWidth-1:0] OffsetBiasGranule = 12'h114;
  localparam logic [ApbAddrWidth-1:0] OffsetFlipReq = 12'h200;
  localparam logic [ApbAddrWidth-1:0] OffsetFlipStatus = 12'h204;
  localparam logic [ApbAddrWidth-1:0] OffsetBiasQuery = 12'h208;
  localparam logic [ApbAddrWidth-1:0] OffsetMaintBaseLo = 12'h300;
  localparam logic [ApbAddrWidth-1:0] OffsetMaintBaseHi = 12'h304;
  localparam logic [ApbAddrWidth-1:0] OffsetMaintLinesLo = 12'h308;
  localparam logic [ApbAddrWidth-1:0] OffsetMaintLinesHi = 12'h30C;
  localparam logic [ApbAddrWidth-1:0] OffsetMaintCmd = 12'h310;
  localparam logic [ApbAddrWidth-1:0] OffsetMaintStatus = 12'h314;
  localparam logic [ApbAddrWidth-1:0] OffsetWalkStats = 12'h318;
  localparam logic [ApbAddrWidth-1:0] OffsetErrStatus = 12'h400;
  localparam logic [ApbAddrWidth-1:0] OffsetErrAddrLo = 12'h404;
  localparam logic [ApbAddrWidth-1:0] OffsetErrAddrHi = 12'h408;
  localparam logic [ApbAddrWidth-1:0] OffsetErrInfo = 12'h40C;
  localparam logic [ApbAddrWidth-1:0] OffsetErrCount = 12'h440;
  localparam logic [ApbAddrWidth-1:0] OffsetIrqStatus = 12'h500;
  localparam logic [ApbAddrWidth-1:0] OffsetIrqEnable = 12'h504;

  // Word address of a byte offset
  function automatic reg_addr_t word_of(logic [ApbAddrWidth-1:0] offset);
    return offset[ApbAddrWidth-1:2];
  endfunction

  // Identification
  localparam logic [15:0] BlockId = 16'hA0DC;
  localparam logic [15:0] MapVersion = 16'h0100;

  // Field positions
  localparam int unsigned DmBaseLowBit = 21;
  localparam int unsigned DmBaseLoBits = 32 - DmBaseLowBit;
  localparam int unsigned AddrHiBits = 20;
  localparam int unsigned DmSizeBits = 20;
  localparam int unsigned InterleaveBits = 4;
  localparam int unsigned GranuleShiftBits = 3;
  localparam int unsigned GranuleShiftMax = 5;
  localparam int unsigned LineLoBits = 32 - 6;
  localparam int unsigned LinesHiBits = 14;
  localparam int unsigned StartBit = 31;
  localparam int unsigned FlipToDeviceBit = 16;
  localparam int unsigned MaintWholeBit = 4;
  localparam int unsigned QueryPendingBit = 29;
  localparam int unsigned QueryValidBit = 30;
  localparam int unsigned QueryDeviceBit = 31;
  localparam int unsigned WalkRetriesLowBit = 16;
  localparam int unsigned WalkClearBit = 31;

  // Granules in the largest window
  localparam int unsigned WindowGranuleBits = DmSizeBits + GranuleShiftMax;

  // Error log
  localparam int unsigned ErrClasses = 16;
  localparam int unsigned ErrCountBits = 16;
  localparam int unsigned ErrSourceBits = 4;
  typedef logic [ErrCountBits-1:0] err_count_t;

  // Interrupt status bits above the error classes
  localparam int unsigned IrqMaintDone = 16;
  localparam int unsigned IrqFlipDone = 17;
  localparam int unsigned IrqFlipCancelled = 18;
  localparam int unsigned IrqBits = 19;
  typedef logic [IrqBits-1:0] irq_bits_t;
  localparam irq_bits_t IrqMask = {{(IrqBits - 1) {1'b1}}, 1'b0};

endpackage
