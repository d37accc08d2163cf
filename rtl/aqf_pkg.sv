// Aqueduct-FTL shared geometry, formats and interface types

// Geometry defaults per variant. Test builds override them with +define+.
`ifdef AQF_VARIANT_C
`ifndef AQF_CHANNELS
`define AQF_CHANNELS 8
`endif
`ifndef AQF_DIES_PER_CHANNEL
`define AQF_DIES_PER_CHANNEL 2
`endif
`ifndef AQF_SUPERBLOCKS
`define AQF_SUPERBLOCKS 1024
`endif
`else
`ifndef AQF_CHANNELS
`define AQF_CHANNELS 16
`endif
`ifndef AQF_DIES_PER_CHANNEL
`define AQF_DIES_PER_CHANNEL 4
`endif
`ifndef AQF_SUPERBLOCKS
`define AQF_SUPERBLOCKS 2048
`endif
`endif
`ifndef AQF_PLANES
`define AQF_PLANES 4
`endif
`ifndef AQF_PAGES_PER_BLOCK
`define AQF_PAGES_PER_BLOCK 1024
`endif
`ifndef AQF_MAP_SETS
`define AQF_MAP_SETS 512
`endif
`ifndef AQF_SEGMENT_SETS
`define AQF_SEGMENT_SETS 8
`endif
`ifndef AQF_SEGMENT_WAYS
`define AQF_SEGMENT_WAYS 4
`endif
`ifndef AQF_MISS_SLOTS
`define AQF_MISS_SLOTS 32
`endif
`ifndef AQF_WRITEBACK_LINES
`define AQF_WRITEBACK_LINES 32
`endif
`ifndef AQF_MAP_WAITERS
`define AQF_MAP_WAITERS 128
`endif
`ifndef AQF_DESCRIPTORS
`define AQF_DESCRIPTORS 1024
`endif

package aqf_pkg;

  // Variant
`ifdef AQF_VARIANT_C
  localparam bit VariantC = 1'b1;
`else
  localparam bit VariantC = 1'b0;
`endif

  // Field width of an index into n things, at least one bit
  function automatic int unsigned index_width(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  // Geometry
  localparam int unsigned Channels = `AQF_CHANNELS;
  localparam int unsigned DiesPerChannel = `AQF_DIES_PER_CHANNEL;
  localparam int unsigned Dies = Channels * DiesPerChannel;
  localparam int unsigned Planes = `AQF_PLANES;
  localparam int unsigned PagesPerBlock = `AQF_PAGES_PER_BLOCK;
  localparam int unsigned Superblocks = `AQF_SUPERBLOCKS;
  localparam int unsigned UnitsPerPage = 4;
  localparam int unsigned PagesPerWordline = 3;
  localparam int unsigned Wordlines = (PagesPerBlock - 1) / PagesPerWordline;
  localparam int unsigned SummaryPage = PagesPerBlock - 1;
  localparam int unsigned BlocksPerSuperblock = Dies * Planes;

  // One-shot program and summary layout
  localparam int unsigned UnitsPerProgram = PagesPerWordline * Planes * UnitsPerPage;
  localparam int unsigned UnitsPerSummaryProgram = Planes * UnitsPerPage;
  localparam int unsigned SummaryEntries = (PagesPerBlock - 1) * UnitsPerPage;
  localparam int unsigned EntriesPerHandle = 1024;
  localparam int unsigned SummaryHandles = (SummaryEntries + EntriesPerHandle - 1) / EntriesPerHandle;
  localparam int unsigned DataUnitsPerSuperblock = BlocksPerSuperblock * SummaryEntries;

  // PUA fields
  localparam int unsigned ChannelWidth = index_width(Channels);
  localparam int unsigned DieInChannelWidth = index_width(DiesPerChannel);
  localparam int unsigned DieWidth = ChannelWidth + DieInChannelWidth;
  localparam int unsigned PlaneWidth = index_width(Planes);
  localparam int unsigned PageWidth = index_width(PagesPerBlock);
  localparam int unsigned UnitWidth = 2;
  localparam int unsigned SuperblockWidth = index_width(Superblocks);
  localparam int unsigned WordlineWidth = index_width(Wordlines);
  localparam int unsigned PuaWidth = SuperblockWidth + PageWidth + DieWidth + PlaneWidth + UnitWidth;

  // LPN field
  localparam longint unsigned RawUnits = longint'(1) << PuaWidth;
  localparam int unsigned LpnWidth = PuaWidth;

  // Host interface
  localparam int unsigned Tags = 256;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned MaxCommandUnits = 32;
  localparam int unsigned LengthWidth = 6;
  localparam int unsigned UnitIndexWidth = 5;
  localparam int unsigned HostLpnWidth = 32;
  localparam int unsigned SeqWidth = 48;
  localparam int unsigned HandleWidth = 16;

  // Buffer command stream
  localparam int unsigned BufDataWidth = 256;
  localparam int unsigned BufMaskWidth = BufDataWidth / 8;
  localparam int unsigned BufWordWidth = 7;
  localparam int unsigned BufCtxWidth = 8;

  // Flash command stream
  localparam int unsigned Descriptors = `AQF_DESCRIPTORS;
  localparam int unsigned CmdIdWidth = index_width(Descriptors);
  localparam int unsigned CountWidth = $clog2(UnitsPerProgram + 1);
  localparam int unsigned ProgramUnitWidth = index_width(UnitsPerProgram);

  // Map entries
  localparam int unsigned MapEntryWidth = 32;
  localparam int unsigned MapCtxWidth = 24;
  // Host-read lookups carry their read-fence epoch above the destination
  localparam int unsigned MapCtxEpochBit = 13;

  // Map cache /D
  localparam int unsigned MapLineEntries = 8;
  localparam int unsigned MapSets = `AQF_MAP_SETS;
  localparam int unsigned MapWays = 4;
  // Formal proofs shrink the miss slots, write-back lines and waiters
  localparam int unsigned MissSlots = `AQF_MISS_SLOTS;
  localparam int unsigned HostMissSlots = MissSlots / 4;
  localparam int unsigned WritebackLines = `AQF_WRITEBACK_LINES;
  localparam int unsigned MapWaiters = `AQF_MAP_WAITERS;
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiIdWidth = 5;

  // Map /C
  localparam int unsigned EntriesPerTranslationPage = 4 * EntriesPerHandle;
  localparam int unsigned SegmentSets = `AQF_SEGMENT_SETS;
  localparam int unsigned SegmentWays = `AQF_SEGMENT_WAYS;

  // Allocator
  localparam int unsigned Streams = VariantC ? 4 : 3;
  localparam int unsigned StreamWidth = 2;
  localparam int unsigned PendingSlots = 4;
  localparam int unsigned PendingSlotWidth = 2;

  // Block manager
  localparam int unsigned ValidCountWidth = $clog2(DataUnitsPerSuperblock + 1);
  localparam int unsigned EraseCountWidth = 16;
  localparam int unsigned SuperblockCountWidth = $clog2(Superblocks + 1);

  // GC
  localparam int unsigned RelocationSlots = 64;
  localparam int unsigned RelocationSlotWidth = 6;

  // Registers
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Register defaults
  localparam int unsigned DefaultReserve = 4;
  localparam int unsigned DefaultGcStart = 8;
  localparam int unsigned DefaultGcStop = 12;
  localparam int unsigned DefaultPadTimeout = 4096;
  localparam int unsigned DefaultAxiRetryLimit = 8;
  localparam int unsigned DefaultColdLength = 8;
  localparam int unsigned DefaultSuspendHold = 2000;
  localparam int unsigned DefaultSuspendHoldLast = 8000;
  localparam int unsigned DefaultEraseAgeLimit = 65536;
  localparam int unsigned DefaultWearThreshold = 1024;
  localparam int unsigned DefaultMinGoodBlocks = BlocksPerSuperblock / 2;

  // Logical space
  // It is 7/8 of the raw units, unless the data units of the superblocks left
  // beside the reserve, one open superblock per stream and one victim hold
  // fewer. Then it is those units rounded down to whole map segments. Small
  // test geometries lose 1/16 or more of every block to its summary page and
  // would otherwise hold more LPNs than GC can keep room for.
  localparam int unsigned SpareSuperblocks = DefaultReserve + Streams + 1;
  localparam int unsigned DataSuperblocks = Superblocks - SpareSuperblocks;
  localparam longint unsigned OverProvisionedUnits = (RawUnits / 8) * 7;
  localparam longint unsigned FittingUnits =
      longint'(DataSuperblocks) * longint'(DataUnitsPerSuperblock) /
      longint'(EntriesPerHandle) * longint'(EntriesPerHandle);
  localparam longint unsigned LogicalUnits =
      (FittingUnits < OverProvisionedUnits) ? FittingUnits : OverProvisionedUnits;
  localparam int unsigned TranslationPages =
      int'((LogicalUnits + longint'(EntriesPerTranslationPage) - 64'd1) /
           longint'(EntriesPerTranslationPage));

  // Scalar types
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [LpnWidth-1:0] lpn_t;
  typedef logic [HostLpnWidth-1:0] host_lpn_t;
  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [UnitIndexWidth-1:0] unit_index_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [HandleWidth-1:0] handle_t;
  typedef logic [SuperblockWidth-1:0] superblock_t;
  typedef logic [PageWidth-1:0] page_t;
  typedef logic [WordlineWidth-1:0] wordline_t;
  typedef logic [DieWidth-1:0] die_t;
  typedef logic [ChannelWidth-1:0] channel_t;
  typedef logic [DieInChannelWidth-1:0] die_in_channel_t;
  typedef logic [PlaneWidth-1:0] plane_t;
  typedef logic [UnitWidth-1:0] unit_t;
  typedef logic [Planes-1:0] plane_mask_t;
  typedef logic [BlocksPerSuperblock-1:0] block_mask_t;
  typedef logic [CmdIdWidth-1:0] cmd_id_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ProgramUnitWidth-1:0] program_unit_t;
  typedef logic [MapEntryWidth-1:0] map_entry_t;
  typedef logic [MapCtxWidth-1:0] map_ctx_t;
  typedef logic [StreamWidth-1:0] stream_t;
  typedef logic [PendingSlotWidth-1:0] pending_slot_t;
  typedef logic [ValidCountWidth-1:0] valid_count_t;
  typedef logic [EraseCountWidth-1:0] erase_count_t;
  typedef logic [SuperblockCountWidth-1:0] superblock_count_t;
  typedef logic [RelocationSlotWidth-1:0] relocation_slot_t;

  // Physical unit address, {superblock, page, die, plane, unit}
  typedef struct packed {
    superblock_t superblock;
    page_t       page;
    die_t        die;
    plane_t      plane;
    unit_t       unit;
  } pua_t;

  // Map entry encodings
  localparam map_entry_t MapUnmapped = 32'hFFFF_FFFF;
  localparam map_entry_t MapLost = 32'hFFFF_FFFE;

  function automatic logic entry_is_pua(map_entry_t entry);
    return !entry[MapEntryWidth-1];
  endfunction

  function automatic map_entry_t pua_to_entry(pua_t pua);
    return map_entry_t'(pua);
  endfunction

  function automatic pua_t entry_to_pua(map_entry_t entry);
    return pua_t'(entry[PuaWidth-1:0]);
  endfunction

  // Die numbering puts consecutive dies on different channels
  function automatic channel_t die_channel(die_t die);
    return die[ChannelWidth-1:0];
  endfunction

  function automatic die_in_channel_t die_in_channel(die_t die);
    return die[DieWidth-1:ChannelWidth];
  endfunction

  // Spare contents of pad and summary units
  localparam host_lpn_t PadLpn = 32'hFFFF_FFFF;
  localparam seq_t PadSeq = '0;

  // Error-log LPN of a record that names no unit
  localparam host_lpn_t UnknownLpn = 32'hFFFF_FFFF;

  // Host commands
  typedef enum logic [1:0] {
    HostRead  = 2'd0,
    HostWrite = 2'd1,
    HostTrim  = 2'd2,
    HostFlush = 2'd3
  } host_op_e;

  typedef struct packed {
    host_op_e  op;
    tag_t      tag;
    host_lpn_t lpn;
    length_t   length;
  } host_cmd_t;

  typedef enum logic [2:0] {
    CplOk            = 3'd0,
    CplUnmapped      = 3'd1,
    CplUncorrectable = 3'd2,
    CplAborted       = 3'd3,
    CplInternalError = 3'd4
  } cpl_status_e;

  typedef struct packed {
    tag_t        tag;
    cpl_status_e status;
    host_lpn_t   lpn;
  } host_cpl_t;

  // Host read unit destination
  typedef struct packed {
    tag_t        tag;
    unit_index_t index;
  } host_dest_t;

  // Buffer command stream
  typedef enum logic [2:0] {
    BufRelease = 3'd0,
    BufCopy    = 3'd1,
    BufZero    = 3'd2,
    BufWrite   = 3'd3,
    BufRead    = 3'd4
  } buf_op_e;

  typedef struct packed {
    buf_op_e                  op;
    handle_t                  handle;
    host_dest_t               dest;
    logic [BufWordWidth-1:0]  word;
    logic [BufMaskWidth-1:0]  mask;
    logic [BufDataWidth-1:0]  data;
    logic [BufCtxWidth-1:0]   ctx;
  } buf_cmd_t;

  typedef struct packed {
    buf_op_e                 op;
    host_dest_t              dest;
    logic [BufDataWidth-1:0] data;
    logic [BufCtxWidth-1:0]  ctx;
  } buf_rsp_t;

  // Buffer command context, upper bits name the requester
  typedef enum logic [1:0] {
    BufOwnerAlloc = 2'd0,
    BufOwnerGc    = 2'd1,
    BufOwnerMap   = 2'd2,
    BufOwnerRead  = 2'd3
  } buf_owner_e;

  // Flash command stream
  typedef enum logic [2:0] {
    FlashRead    = 3'd0,
    FlashProgram = 3'd1,
    FlashErase   = 3'd2,
    FlashSuspend = 3'd3,
    FlashResume  = 3'd4
  } flash_op_e;

  typedef struct packed {
    flash_op_e       op;
    die_in_channel_t die;
    plane_mask_t     planes;
    superblock_t     block;
    page_t           page;
    unit_t           unit;
    count_t          count;
    cmd_id_t         cmd_id;
  } flash_header_t;

  typedef struct packed {
    logic      to_host;
    handle_t   handle;
    host_lpn_t lpn;
    seq_t      seq;
  } flash_unit_t;

  typedef struct packed {
    logic          header;
    flash_header_t hdr;
    flash_unit_t   unit;
  } flash_beat_t;

  typedef enum logic [2:0] {
    FlashPass          = 3'd0,
    FlashProgramFail   = 3'd1,
    FlashEraseFail     = 3'd2,
    FlashUncorrectable = 3'd3,
    FlashSuspended     = 3'd4,
    FlashResumed       = 3'd5
  } flash_status_e;

  typedef struct packed {
    die_in_channel_t die;
    cmd_id_t         cmd_id;
    flash_status_e   status;
    plane_mask_t     fail_planes;
    host_lpn_t       lpn;
    seq_t            seq;
  } flash_cpl_t;

  // Die scheduler classes, in priority order
  typedef enum logic [2:0] {
    ClassHostRead = 3'd0,
    ClassGcRead   = 3'd1,
    ClassHostProg = 3'd2,
    ClassGcProg   = 3'd3,
    ClassErase    = 3'd4
  } op_class_e;
  localparam int unsigned Classes = 5;

  localparam int unsigned DieCtxWidth = 24;
  typedef logic [DieCtxWidth-1:0] die_ctx_t;

  // Enqueue at the die scheduler. For a read, handle names the destination
  // (a host_dest_t when to_host is set). For a program it carries a
  // pending_ref_t into the allocator's pending-program table.
  typedef struct packed {
    op_class_e   cls;
    die_t        die;
    plane_mask_t planes;
    superblock_t block;
    page_t       page;
    unit_t       unit;
    count_t      count;
    logic        to_host;
    handle_t     handle;
    die_ctx_t    ctx;
  } die_req_t;

  typedef struct packed {
    op_class_e     cls;
    die_t          die;
    die_ctx_t      ctx;
    flash_status_e status;
    plane_mask_t   fail_planes;
    host_lpn_t     lpn;
    seq_t          seq;
    superblock_t   block;
    page_t         page;
  } die_cpl_t;

  // Streams
  typedef enum logic [1:0] {
    StreamHot  = 2'd0,
    StreamCold = 2'd1,
    StreamGc   = 2'd2,
    StreamMap  = 2'd3
  } stream_e;

  // Pending-program table
  typedef struct packed {
    stream_t       stream;
    pending_slot_t slot;
  } pending_ref_t;

  typedef struct packed {
    stream_t         stream;
    die_in_channel_t die;
    pending_slot_t   slot;
    program_unit_t   unit;
  } pending_addr_t;

  typedef struct packed {
    handle_t   handle;
    host_lpn_t lpn;
    seq_t      seq;
  } pending_unit_t;

  typedef struct packed {
    pua_t       pua;
    host_dest_t dest;
  } pending_lookup_t;

  typedef struct packed {
    logic       hit;
    pua_t       pua;
    host_dest_t dest;
  } pending_result_t;

  // Map engine
  typedef enum logic [1:0] {
    MapLookup = 2'd0,
    MapUpdate = 2'd1,
    MapCas    = 2'd2
  } map_op_e;

  typedef enum logic [2:0] {
    MapPortHostRead  = 3'd0,
    MapPortTrim      = 3'd1,
    MapPortHostWrite = 3'd2,
    MapPortGcPlace   = 3'd3,
    MapPortGcCheck   = 3'd4,
    MapPortError     = 3'd5,
    MapPortRegs      = 3'd6
  } map_port_e;
  localparam int unsigned MapPorts = 7;
  localparam int unsigned MapHostPorts = 3;

  typedef struct packed {
    map_op_e    op;
    lpn_t       lpn;
    map_entry_t new_entry;
    map_entry_t expected;
    map_ctx_t   ctx;
  } map_req_t;

  typedef struct packed {
    map_ctx_t   ctx;
    lpn_t       lpn;
    map_entry_t old_entry;
    logic       applied;
    // The entry could not be read after a fatal AXI error
    logic       failed;
  } map_rsp_t;

  typedef struct packed {
    map_entry_t old_entry;
    map_entry_t new_entry;
  } map_change_t;

  // Host units between intake, allocator and read router
  typedef struct packed {
    lpn_t        lpn;
    seq_t        seq;
    handle_t     handle;
    tag_t        tag;
    unit_index_t index;
    logic        cold;
  } host_unit_t;

  typedef enum logic [1:0] {
    UnitOk            = 2'd0,
    UnitUnmapped      = 2'd1,
    UnitUncorrectable = 2'd2,
    UnitInternalError = 2'd3
  } unit_status_e;

  // Where a host read unit was read, for its error record
  typedef struct packed {
    die_t        die;
    superblock_t block;
    page_t       page;
  } read_place_t;

  typedef struct packed {
    host_dest_t   dest;
    unit_status_e status;
    read_place_t  place;
  } unit_done_t;

  // GC units placed by the allocator
  typedef struct packed {
    lpn_t             lpn;
    seq_t             seq;
    handle_t          handle;
    pua_t             victim;
    relocation_slot_t slot;
  } gc_unit_t;

  // Block manager
  typedef struct packed {
    stream_t     stream;
    superblock_t superblock;
    block_mask_t retired;
  } sb_grant_t;

  typedef struct packed {
    superblock_t  superblock;
    valid_count_t valid;
    valid_count_t units;
    logic         wear;
    // Valid count and good data units of the greedy root when a wear victim
    // is taken, else 0
    valid_count_t pair_valid;
    valid_count_t pair_units;
    block_mask_t  retired;
  } victim_t;

  typedef struct packed {
    superblock_t superblock;
    logic        passed;
  } erase_done_t;

  typedef struct packed {
    superblock_t superblock;
    die_t        die;
    plane_mask_t planes;
  } retire_t;

  // Indirect table access from the registers
  typedef enum logic [1:0] {
    TableValid   = 2'd0,
    TableErase   = 2'd1,
    TableRetired = 2'd2,
    TableState   = 2'd3
  } table_e;

  typedef struct packed {
    table_e      table_id;
    superblock_t index;
    logic [2:0]  word;
    logic        write;
    logic [31:0] wdata;
  } tbl_req_t;

  typedef struct packed {
    logic [31:0] rdata;
  } tbl_rsp_t;

  // Superblock states
  typedef enum logic [2:0] {
    SbFree    = 3'd0,
    SbOpen    = 3'd1,
    SbClosed  = 3'd2,
    SbVictim  = 3'd3,
    SbErasing = 3'd4,
    SbRetired = 3'd5,
    // Superblocks of the /C map stream, kept out of the data victim tree
    SbMapOpen   = 3'd6,
    SbMapClosed = 3'd7
  } sb_state_e;

  // Error log records
  typedef enum logic [3:0] {
    ErrNone              = 4'd0,
    ErrProgramFail       = 4'd1,
    ErrEraseFail         = 4'd2,
    ErrGcLost            = 4'd3,
    ErrSummaryLost       = 4'd4,
    ErrHostUncorrectable = 4'd5,
    ErrMapRead           = 4'd6,
    ErrMapWrite          = 4'd7,
    ErrMapFatal          = 4'd8
  } err_kind_e;

  typedef struct packed {
    err_kind_e   kind;
    die_t        die;
    plane_mask_t planes;
    superblock_t block;
    page_t       page;
    host_lpn_t   lpn;
  } err_record_t;

  // Configuration from the registers
  typedef struct packed {
    logic [AxiAddrWidth-1:0] map_base;
    superblock_count_t       gc_start;
    superblock_count_t       gc_stop;
    superblock_count_t       reserve;
    logic [31:0]             pad_timeout;
    length_t                 cold_length;
    logic [15:0]             suspend_hold;
    logic [15:0]             suspend_hold_last;
    logic [31:0]             erase_age_limit;
    erase_count_t            wear_threshold;
    logic [15:0]             min_good_blocks;
    superblock_count_t       map_footprint_limit;
    handle_t                 pad_handle;
    logic [7:0]              axi_retry_limit;
  } cfg_t;

endpackage
