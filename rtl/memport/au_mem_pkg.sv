// Memory master clients and device address map

package au_mem_pkg;

  import au_pkg::*;

  // Window geometry in lines
  localparam int unsigned WindowUnitLineBits = 15;
  localparam int unsigned WindowUnitWidth = LineAddrWidth - WindowUnitLineBits;
  localparam int unsigned WindowSizeWidth = 20;
  localparam int unsigned GranuleMinLineBits = 10;
  localparam int unsigned GranuleShiftMax = 5;
  localparam int unsigned DeviceLineWidth = WindowSizeWidth + WindowUnitLineBits;
  localparam int unsigned GranuleIndexWidth = WindowSizeWidth + GranuleShiftMax;
  localparam int unsigned InterleaveLineBits = 2;

  // Client tags and the masters' own IDs
  localparam int unsigned MemClientTagWidth = 10;
  localparam int unsigned MemMaxClients = 4;
  localparam int unsigned MemClientWidth = $clog2(MemMaxClients);

  typedef logic [MemClientTagWidth-1:0] mem_client_tag_t;
  typedef logic [MemClientWidth-1:0] mem_client_t;
  typedef logic [DeviceLineWidth-1:0] device_line_t;
  typedef logic [AxiAddrWidth-1:0] mem_addr_t;

  // Cache-path clients
  typedef enum logic [MemClientWidth-1:0] {
    MemClientMshr   = 2'd0,
    MemClientEvict  = 2'd1,
    MemClientDirect = 2'd2
  } mem_cache_client_e;

  // Host-path clients, both driven by the device-memory home
  typedef enum logic {
    MemClientHostRead  = 1'b0,
    MemClientHostWrite = 1'b1
  } mem_host_client_e;

  localparam int unsigned MemCacheClients = 3;
  localparam int unsigned MemHostClients = 2;

  // Master indices in the write table
  typedef enum logic {
    MemMasterCache = 1'b0,
    MemMasterHost  = 1'b1
  } mem_master_e;

  // Request of a client: a line read, or a byte-masked line write
  typedef struct packed {
    logic            write;
    line_addr_t      addr;
    mem_client_tag_t tag;
    logic            poison;
    line_mask_t      mask;
    line_data_t      data;
  } mem_req_t;

  typedef struct packed {
    mem_client_t     client;
    mem_client_tag_t tag;
    logic            error;
    logic            poison;
    line_data_t      data;
  } mem_rd_rsp_t;

  typedef struct packed {
    mem_client_t     client;
    mem_client_tag_t tag;
    logic            error;
  } mem_wr_rsp_t;

  // Outstanding write, one per write table slot
  typedef struct packed {
    mem_master_e     master;
    mem_client_t     client;
    mem_client_tag_t tag;
    line_addr_t      addr;
  } mem_write_entry_t;

  // Line offset from the window base, valid inside the window only
  function automatic device_line_t window_offset(line_addr_t addr, csr_cfg_t cfg);
    logic [WindowSizeWidth-1:0] unit_count;
    unit_count = WindowSizeWidth'(addr[LineAddrWidth-1:WindowUnitLineBits] -
                             cfg.dm_base[LineAddrWidth-1:WindowUnitLineBits]);
    return {unit_count, addr[WindowUnitLineBits-1:0]};
  endfunction

  // Granule index of a line inside the window
  function automatic logic [GranuleIndexWidth-1:0] granule_index(line_addr_t addr, csr_cfg_t cfg);
    device_line_t offset;
    offset = window_offset(addr, cfg);
    return GranuleIndexWidth'(offset >> (GranuleMinLineBits + 32'(cfg.granule)));
  endfunction

  // Window test. The window ends at the smaller of its size and the bias table.
  function automatic logic in_window(line_addr_t addr, csr_cfg_t cfg, int unsigned granules);
    logic [WindowUnitWidth-1:0] base_units;
    logic [WindowUnitWidth-1:0] addr_units;
    logic [WindowUnitWidth-1:0] unit_count;
    logic [GranuleIndexWidth:0] granule;
    base_units = cfg.dm_base[LineAddrWidth-1:WindowUnitLineBits];
    addr_units = addr[LineAddrWidth-1:WindowUnitLineBits];
    unit_count = addr_units - base_units;
    granule = {1'b0, granule_index(addr, cfg)};
    return (addr_units >= base_units) && (unit_count < WindowUnitWidth'(cfg.dm_size)) &&
        (granule < (GranuleIndexWidth + 1)'(granules));
  endfunction

  function automatic granule_id_t granule_of(line_addr_t addr, csr_cfg_t cfg);
    return granule_id_t'(granule_index(addr, cfg));
  endfunction

  // Memory address of a window line. The interleave bit of the window offset
  // picks the channel, which goes to the top physical address bit, and the
  // bits above it move down by one.
  function automatic mem_addr_t memory_address(line_addr_t addr, csr_cfg_t cfg);
    device_line_t offset;
    device_line_t low_mask;
    device_line_t channel_line;
    logic channel;
    int unsigned bit_index;
    offset = window_offset(addr, cfg);
    bit_index = InterleaveLineBits + 32'(cfg.interleave);
    low_mask = ~(DeviceLineWidth'('1) << bit_index);
    channel = offset[bit_index];
    channel_line = ((offset >> (bit_index + 1)) << bit_index) | (offset & low_mask);
    return mem_addr_t'({channel, (LineAddrWidth - 1)'(channel_line), LineOffsetBits'(0)});
  endfunction

endpackage
