// Device cache shared definitions

package au_pkg;

  // Fixed geometry
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineBits = 8 * LineBytes;
  localparam int unsigned LineOffsetBits = 6;
  localparam int unsigned WordBits = 64;
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned WordsPerLine = LineBits / WordBits;
  localparam int unsigned PaWidth = 52;
  localparam int unsigned LineAddrWidth = PaWidth - LineOffsetBits;
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned MemIdWidth = 8;

  // Upper bounds of fields that cross unit boundaries
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned MaxWays = 16;
  localparam int unsigned MaxMshrs = 256;
  localparam int unsigned MaxEvicts = 64;
  localparam int unsigned MaxSlots = 256;
  localparam int unsigned MaxBanks = 8;
  localparam int unsigned MaxReplay = 64;
  localparam int unsigned MaxTrackers = 128;
  localparam int unsigned MaxGranules = 65536;

  localparam int unsigned PortIdWidth = $clog2(MaxPorts);
  localparam int unsigned WayWidth = $clog2(MaxWays);
  localparam int unsigned MshrIdWidth = $clog2(MaxMshrs);
  localparam int unsigned EvictIdWidth = $clog2(MaxEvicts);
  localparam int unsigned SlotWidth = $clog2(MaxSlots);
  localparam int unsigned ReplayIdWidth = $clog2(MaxReplay);
  localparam int unsigned TrackerIdWidth = $clog2(MaxTrackers);
  localparam int unsigned GranuleIdWidth = $clog2(MaxGranules);

  // Build configuration
  typedef struct packed {
    int unsigned NumWays;
    int unsigned NumSets;
    int unsigned NumPorts;
    int unsigned PortDataWidth;
    int unsigned NumMshrs;
    int unsigned MshrMerges;
    int unsigned NumEvicts;
    int unsigned EvictDmReserve;
    int unsigned NumBanks;
    int unsigned RobSlots;
    int unsigned WbufSlots;
    int unsigned ReplaySlots;
    int unsigned D2hReqLanes;
    int unsigned H2dRspLanes;
    int unsigned MemDataWidth;
    int unsigned H2dReqCredits;
    int unsigned H2dRspCredits;
    int unsigned H2dDataCredits;
    int unsigned M2sReqCredits;
    int unsigned M2sRwdCredits;
    int unsigned HomeTrackers;
    int unsigned TxMaxCredits;
    int unsigned BiasGranules;
    int unsigned MemWriteSlots;
    int unsigned MemCacheReadSlots;
    int unsigned MemHostReadSlots;
  } au_cfg_t;

  localparam au_cfg_t AuCfgLarge = '{
      NumWays: 16,
      NumSets: 2048,
      NumPorts: 4,
      PortDataWidth: 512,
      NumMshrs: 192,
      MshrMerges: 8,
      NumEvicts: 32,
      EvictDmReserve: 2,
      NumBanks: 8,
      RobSlots: 192,
      WbufSlots: 64,
      ReplaySlots: 16,
      D2hReqLanes: 2,
      H2dRspLanes: 2,
      MemDataWidth: 512,
      H2dReqCredits: 8,
      H2dRspCredits: 16,
      H2dDataCredits: 16,
      M2sReqCredits: 16,
      M2sRwdCredits: 8,
      HomeTrackers: 64,
      TxMaxCredits: 64,
      BiasGranules: 65536,
      MemWriteSlots: 64,
      MemCacheReadSlots: 64,
      MemHostReadSlots: 64
  };

  localparam au_cfg_t AuCfgSmall = '{
      NumWays: 8,
      NumSets: 512,
      NumPorts: 1,
      PortDataWidth: 256,
      NumMshrs: 64,
      MshrMerges: 8,
      NumEvicts: 8,
      EvictDmReserve: 2,
      NumBanks: 4,
      RobSlots: 64,
      WbufSlots: 32,
      ReplaySlots: 16,
      D2hReqLanes: 1,
      H2dRspLanes: 1,
      MemDataWidth: 256,
      H2dReqCredits: 8,
      H2dRspCredits: 16,
      H2dDataCredits: 16,
      M2sReqCredits: 16,
      M2sRwdCredits: 8,
      HomeTrackers: 32,
      TxMaxCredits: 64,
      BiasGranules: 16384,
      MemWriteSlots: 16,
      MemCacheReadSlots: 64,
      MemHostReadSlots: 32
  };

  // Layout build: every unit at the smallest sizes the parameters allow
  localparam au_cfg_t AuCfgPnr = '{
      NumWays: 2,
      NumSets: 64,
      NumPorts: 1,
      PortDataWidth: 256,
      NumMshrs: 4,
      MshrMerges: 2,
      NumEvicts: 4,
      EvictDmReserve: 2,
      NumBanks: 2,
      RobSlots: 8,
      WbufSlots: 8,
      ReplaySlots: 4,
      D2hReqLanes: 1,
      H2dRspLanes: 1,
      MemDataWidth: 256,
      H2dReqCredits: 2,
      H2dRspCredits: 4,
      H2dDataCredits: 4,
      M2sReqCredits: 2,
      M2sRwdCredits: 2,
      HomeTrackers: 4,
      TxMaxCredits: 64,
      BiasGranules: 256,
      MemWriteSlots: 4,
      MemCacheReadSlots: 64,
      MemHostReadSlots: 32
  };

`ifdef AU_BUILD_PNR
  localparam au_cfg_t AuCfgDefault = AuCfgPnr;
`elsif AU_BUILD_SMALL
  localparam au_cfg_t AuCfgDefault = AuCfgSmall;
`else
  localparam au_cfg_t AuCfgDefault = AuCfgLarge;
`endif

  // Basic types
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [PortIdWidth-1:0] port_id_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [MaxWays-1:0] way_mask_t;
  typedef logic [MshrIdWidth-1:0] mshr_id_t;
  typedef logic [EvictIdWidth-1:0] evict_id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [ReplayIdWidth-1:0] replay_id_t;
  typedef logic [TrackerIdWidth-1:0] tracker_id_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [GranuleIdWidth-1:0] granule_id_t;

  // Stable line states held in the tag array
  typedef enum logic [1:0] {
    StateI = 2'd0,
    StateS = 2'd1,
    StateE = 2'd2,
    StateM = 2'd3
  } mesi_e;

  // Allocation policy decoded from AxCACHE
  typedef enum logic [1:0] {
    PolicyWriteBack = 2'd0,
    PolicyStreaming = 2'd1,
    PolicyDirect = 2'd2
  } policy_e;

  // AXI response codes
  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  // Line operation from an accelerator port
  typedef struct packed {
    logic       write;
    logic       full;
    policy_e    policy;
    line_addr_t addr;
    port_id_t   port;
    slot_t      slot;
  } line_op_t;

  // Pipeline sources in priority order
  typedef enum logic [2:0] {
    SrcSnoop  = 3'd0,
    SrcHost   = 3'd1,
    SrcWalk   = 3'd2,
    SrcScrub  = 3'd3,
    SrcReplay = 3'd4,
    SrcPort   = 3'd5
  } op_source_e;

  typedef enum logic [3:0] {
    OpRead = 4'd0,
    OpWrite = 4'd1,
    OpSnpData = 4'd2,
    OpSnpInv = 4'd3,
    OpSnpCur = 4'd4,
    OpHostRead = 4'd5,
    OpHostWrite = 4'd6,
    OpWalkClean = 4'd7,
    OpWalkFlush = 4'd8,
    OpScrub = 4'd9
  } op_kind_e;

  // Operation carried through S0 to S4
  typedef struct packed {
    op_source_e  source;
    op_kind_e    kind;
    policy_e     policy;
    logic        full;
    line_addr_t  addr;
    port_id_t    port;
    slot_t       slot;
    replay_id_t  replay_id;
    tracker_id_t tracker;
    way_t        way;
  } pipe_op_t;

  // Why an operation went to the replay queue
  typedef enum logic [2:0] {
    WaitNone = 3'd0,
    WaitLine = 3'd1,
    WaitMshr = 3'd2,
    WaitEvict = 3'd3,
    WaitBank = 3'd4,
    WaitRetry = 3'd5,
    WaitGranule = 3'd6
  } wait_reason_e;

  typedef enum logic [1:0] {
    OutcomeDone   = 2'd0,
    OutcomeReplay = 2'd1,
    OutcomeRetry  = 2'd2
  } outcome_e;

  // S3 decision, broadcast to the arbiter and the trackers
  typedef struct packed {
    pipe_op_t     op;
    outcome_e     outcome;
    wait_reason_e reason;
  } pipe_result_t;

  // Conflict lookups answered in S1
  typedef struct packed {
    logic      hit;
    mshr_id_t  id;
    logic      can_merge;
    logic      write_merge_ok;
    logic      has_go;
    logic      no_way;
    way_t      way;
    way_mask_t reserved_ways;
    way_mask_t granule_ways;
  } mshr_lookup_t;

  typedef struct packed {
    logic      hit;
    evict_id_t id;
  } evict_lookup_t;

  // D2H request classes the MSHR file issues
  typedef enum logic [1:0] {
    MissRdShared = 2'd0,
    MissRdOwn = 2'd1,
    MissRdOwnNoData = 2'd2,
    MissRdCurr = 2'd3
  } miss_kind_e;

  typedef struct packed {
    logic     write;
    logic     full;
    port_id_t port;
    slot_t    slot;
  } mshr_op_t;

  typedef struct packed {
    line_addr_t addr;
    miss_kind_e kind;
    logic       has_way;
    way_t       way;
    logic       upgrade;
    logic       to_evict;
    evict_id_t  evict;
    logic       device;    // device-bias line, filled from memory
    mshr_op_t   op;
  } mshr_alloc_t;

  // Eviction entry kinds
  typedef enum logic [2:0] {
    EvictCleanNoData = 3'd0,
    EvictClean = 3'd1,
    EvictDirty = 3'd2,
    EvictItoMWr = 3'd3,
    EvictWriteOut = 3'd4,
    EvictDevice = 3'd5
  } evict_kind_e;

  typedef struct packed {
    line_addr_t  addr;
    evict_kind_e kind;
    logic        data_from_array;
    logic        poison;
    port_id_t    port;
    slot_t       slot;
    line_mask_t  mask;
    line_data_t  data;
  } evict_alloc_t;

  typedef struct packed {
    evict_id_t  id;
    logic       poison;
    line_data_t data;
    logic       cancel;
  } evict_merge_t;

  // Walk steps in flight at once, one claim bit each. A step turned back
  // for an eviction entry claims one, entries are kept from every other
  // allocation until each claim is served, and claims are served oldest
  // first: a claim ranks behind every older claim.
  localparam int unsigned WalkSteps = 4;
  localparam int unsigned WalkRankBits = $clog2(WalkSteps);
  typedef logic [WalkSteps-1:0] walk_claims_t;
  typedef logic [WalkSteps-1:0][WalkRankBits-1:0] walk_ranks_t;

  // Eviction entries open to an allocation, by who asks and what it needs.
  // A claim of rank k is answered by bit k of the claimed fields. Every bit
  // comes from registers of the eviction buffer and the walker.
  typedef struct packed {
    logic [WalkSteps-1:0] claimed_host;
    logic [WalkSteps-1:0] claimed_device;
    logic host;
    logic host_data;
    logic device;
    logic device_data;
  } evict_ready_t;

  // Pick the answer for an allocation without a claim
  function automatic logic evict_open(evict_ready_t ready, evict_kind_e kind,
                                      logic data_from_array);
    logic writes_data;
    writes_data = !data_from_array && (kind != EvictCleanNoData);
    if (kind == EvictDevice) begin
      return writes_data ? ready.device_data : ready.device;
    end
    return writes_data ? ready.host_data : ready.host;
  endfunction

  // Data array requests
  typedef enum logic [1:0] {
    ArrayRead   = 2'd0,
    ArrayWrite  = 2'd1,
    ArrayVictim = 2'd2
  } array_kind_e;

  typedef struct packed {
    array_kind_e kind;
    line_addr_t  addr;
    way_t        way;
    logic        poisoned;
    port_id_t    port;
    slot_t       slot;
    evict_id_t   evict;
    line_mask_t  mask;
    line_data_t  data;
  } array_req_t;

  typedef enum logic [1:0] {
    FillLine = 2'd0,
    FillRead = 2'd1,
    FillWrite = 2'd2,
    FillForward = 2'd3
  } fill_kind_e;

  typedef struct packed {
    fill_kind_e kind;
    line_addr_t addr;
    way_t       way;
    logic       forward;
    logic       error;
    logic       poison;
    port_id_t   port;
    slot_t      slot;
    line_mask_t mask;
    line_data_t data;
  } fill_req_t;

  // Completions toward the ports
  typedef struct packed {
    port_id_t   port;
    slot_t      slot;
    logic       error;
    line_data_t data;
  } read_return_t;

  typedef struct packed {
    port_id_t port;
    slot_t    slot;
    logic     error;
  } write_done_t;

  typedef struct packed {
    evict_id_t  id;
    logic       uncorrectable;
    line_data_t data;
  } victim_data_t;

  // Tag update after a fill or an upgrade step
  typedef struct packed {
    line_addr_t addr;
    way_t       way;
    mesi_e      state;
    logic       poison;
  } tag_write_t;

  // Tag correction request after an uncorrectable read
  typedef struct packed {
    line_addr_t addr;
    way_t       way;
  } scrub_t;

  // Host responses routed to one MSHR or eviction entry
  typedef enum logic [1:0] {
    GoGrant = 2'd0,
    GoWritePull = 2'd1,
    GoWritePullDrop = 2'd2,
    GoError = 2'd3
  } go_kind_e;

  typedef struct packed {
    mshr_id_t id;
    go_kind_e kind;
    mesi_e    state;
  } mshr_go_t;

  typedef struct packed {
    mshr_id_t   id;
    logic       poison;
    line_data_t data;
  } mshr_data_t;

  typedef struct packed {
    evict_id_t id;
    go_kind_e kind;
    logic [11:0] uqid;
  } evict_go_t;

  // Snoop decisions at S3
  typedef enum logic [2:0] {
    SnoopAnswer = 3'd0,
    SnoopArrayData = 3'd1,
    SnoopToEvict = 3'd2,
    SnoopWait = 3'd3,
    SnoopRetry = 3'd4,
    SnoopStageWait = 3'd5
  } snoop_action_e;

  typedef struct packed {
    tracker_id_t   tracker;
    snoop_action_e action;
    mesi_e         state;
  } snoop_result_t;

  // Snoop read through a bank's snoop slot, and its line. A read of the
  // device-memory home sets the top tracker bit, which no snoop tracker uses.
  localparam int unsigned SlotHomeBit = TrackerIdWidth - 1;

  typedef struct packed {
    line_addr_t  addr;
    way_t        way;
    logic        poisoned;
    tracker_id_t tracker;
  } array_snoop_t;

  typedef struct packed {
    tracker_id_t tracker;
    logic        poisoned;
    logic        uncorrectable;
    line_data_t  data;
  } snoop_return_t;

  // Snoop handed to an eviction entry, and the entry's answer
  typedef struct packed {
    evict_id_t   id;
    line_addr_t  addr;
    op_kind_e    kind;
    tracker_id_t tracker;
  } evict_snoop_t;

  typedef enum logic [1:0] {
    EvictSnoopRetry = 2'd0,
    EvictSnoopMiss  = 2'd1,
    EvictSnoopClean = 2'd2,
    EvictSnoopDirty = 2'd3
  } evict_snoop_outcome_e;

  typedef struct packed {
    tracker_id_t          tracker;
    evict_snoop_outcome_e outcome;
    logic                 poison;
    line_data_t           data;
  } evict_answer_t;

  // Error events toward the error log
  typedef enum logic [3:0] {
    ErrNone = 4'd0,
    ErrTagCorrected = 4'd1,
    ErrTagFatal = 4'd2,
    ErrDataCorrected = 4'd3,
    ErrDataUncorrectable = 4'd4,
    ErrVictimPoisoned = 4'd5,
    ErrPoisonedFill = 4'd6,
    ErrGoError = 4'd7,
    ErrProtocol = 4'd8,
    ErrMemory = 4'd9
  } err_class_e;

  typedef struct packed {
    err_class_e  cls;
    line_addr_t  addr;
    logic [15:0] info;
  } err_event_t;

  // Error sources, one input of the error log each
  typedef enum logic [3:0] {
    ErrSrcTag = 4'd0,
    ErrSrcArray = 4'd1,
    ErrSrcMshr = 4'd2,
    ErrSrcEvict = 4'd3,
    ErrSrcHost = 4'd4,
    ErrSrcSnoop = 4'd5,
    ErrSrcDmHome = 4'd6,
    ErrSrcMemCache = 4'd7,
    ErrSrcMemHost = 4'd8,
    ErrSrcBias = 4'd9
  } err_source_e;

  localparam int unsigned ErrSources = 10;

  // Register fields read by the core units
  typedef struct packed {
    logic        clean_evict;
    line_addr_t  dm_base;
    logic [19:0] dm_size;
    logic [3:0]  interleave;
    logic [2:0]  granule;
  } csr_cfg_t;

  // Software bias flip request and its report
  typedef struct packed {
    logic        to_device;
    granule_id_t granule;
  } flip_req_t;

  typedef struct packed {
    logic        busy;
    logic        done;
    logic        cancelled;
    granule_id_t granule;
  } flip_status_t;

  // Maintenance commands
  typedef enum logic [1:0] {
    MaintNone = 2'd0,
    MaintClean = 2'd1,
    MaintInvalidate = 2'd2,
    MaintCleanInvalidate = 2'd3
  } maint_op_e;

  typedef struct packed {
    maint_op_e  op;
    logic       whole;
    line_addr_t base;
    line_addr_t lines;
  } maint_cmd_t;

  typedef struct packed {
    logic busy;
    logic done;
  } maint_status_t;

  // Range of the running walk, read by S3. A line belongs to the walk when
  // base <= addr <= last. A blocked range is the granule of a flip, which no
  // new miss can enter.
  typedef struct packed {
    line_addr_t base;
    line_addr_t last;
    logic       by_set;
    logic       blocked;
  } walk_range_t;

  // Walk request from the flip engine or the maintenance engine
  typedef struct packed {
    op_kind_e   kind;
    line_addr_t base;
    line_addr_t last;
    logic       blocked;
  } walk_req_t;

  // Walk step figures since the last clear, each saturating
  localparam int unsigned WalkWaitBits = 16;
  localparam int unsigned WalkRetryBits = 15;

  typedef struct packed {
    logic [WalkRetryBits-1:0] busy_retries;
    logic [WalkWaitBits-1:0]  longest_wait;
  } walk_stats_t;

endpackage
