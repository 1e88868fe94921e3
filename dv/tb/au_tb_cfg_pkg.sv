// Testbench build configuration

package au_tb_cfg_pkg;

  // Grid point from the build script: ways, sets, ports, port width, MSHRs
`ifdef AU_TB_GRID
  localparam au_pkg::au_cfg_t TbCfg = '{
      NumWays: `AU_TB_WAYS,
      NumSets: `AU_TB_SETS,
      NumPorts: `AU_TB_PORTS,
      PortDataWidth: `AU_TB_DATA,
      NumMshrs: `AU_TB_MSHRS,
      MshrMerges: 8,
      NumEvicts: 8,
      EvictDmReserve: 2,
      NumBanks: 4,
      RobSlots: `AU_TB_MSHRS,
      WbufSlots: 32,
      ReplaySlots: 16,
      D2hReqLanes: 1,
      H2dRspLanes: 1,
      MemDataWidth: `AU_TB_DATA,
      H2dReqCredits: 8,
      H2dRspCredits: 16,
      H2dDataCredits: 16,
      M2sReqCredits: 16,
      M2sRwdCredits: 8,
      HomeTrackers: 32,
      TxMaxCredits: 64,
      BiasGranules: 1024,
      MemWriteSlots: 8,
      MemCacheReadSlots: 64,
      MemHostReadSlots: 32
  };
`else
  localparam au_pkg::au_cfg_t TbCfg = au_pkg::AuCfgDefault;
`endif

endpackage
