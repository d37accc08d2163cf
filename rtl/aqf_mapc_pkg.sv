// Map engine /C internal types

package aqf_mapc_pkg;

  import aqf_pkg::*;

  // Segment cache geometry
  localparam int unsigned Sets = SegmentSets;
  localparam int unsigned Ways = SegmentWays;
  localparam int unsigned Lines = Sets * Ways;
  localparam int unsigned SetWidth = index_width(Sets);
  localparam int unsigned WayWidth = index_width(Ways);
  localparam int unsigned LineWidth = index_width(Lines);

  // LPN fields
  localparam int unsigned EntryWidth = $clog2(EntriesPerHandle);
  localparam int unsigned WordEntries = BufDataWidth / MapEntryWidth;
  localparam int unsigned WordEntryWidth = $clog2(WordEntries);
  localparam int unsigned SegmentWords = EntriesPerHandle / WordEntries;
  localparam int unsigned SegmentWordWidth = $clog2(SegmentWords);
  localparam int unsigned SegmentWidth = LpnWidth - EntryWidth;
  localparam int unsigned TpageWidth = SegmentWidth - 2;
  localparam int unsigned SegTagWidth = SegmentWidth - SetWidth;
  localparam int unsigned DirDepth = 1 << TpageWidth;

  typedef logic [SegmentWidth-1:0] segment_t;
  typedef logic [TpageWidth-1:0] tpage_t;
  typedef logic [SegTagWidth-1:0] seg_tag_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [SegmentWordWidth-1:0] seg_word_t;

  // Segment RAM, one 32-byte word per row
  localparam int unsigned DataDepth = Lines * SegmentWords;
  localparam int unsigned DataAddrWidth = $clog2(DataDepth);

  typedef logic [DataAddrWidth-1:0] data_addr_t;
  typedef logic [BufDataWidth-1:0] data_word_t;

  // Operations in flight and queue sizes
  localparam int unsigned Inflight = 48;
  localparam int unsigned InflightWidth = $clog2(Inflight + 1);
  localparam int unsigned ResultDepth = 8;
  localparam int unsigned ResultCountWidth = $clog2(ResultDepth + 1);
  localparam int unsigned ChangeDepth = Inflight;
  localparam int unsigned ChangeCountWidth = $clog2(ChangeDepth + 1);
  localparam int unsigned LoadDirtyOps = 4;
  localparam int unsigned ParkDepth = Inflight + LoadDirtyOps;
  localparam int unsigned ParkCountWidth = $clog2(ParkDepth + 1);
  localparam int unsigned MissDepth = 8;
  localparam int unsigned WbContexts = 4;
  localparam int unsigned WbContextWidth = index_width(WbContexts);
  localparam int unsigned CopyJobs = 4;
  localparam int unsigned CopyAhead = 4;
  localparam int unsigned LoadJobs = 4;
  localparam int unsigned LoadAhead = 8;
  localparam int unsigned StarveLimit = 4;
  localparam int unsigned PortWidth = $clog2(MapPorts);

  // Operation sources into the tag stage
  typedef enum logic [2:0] {
    SrcPort      = 3'd0,
    SrcWayQueue  = 3'd1,
    SrcNoWay     = 3'd2,
    SrcProbe     = 3'd3,
    SrcLoadDirty = 3'd4
  } op_src_e;

  // Operation as it passes the tag stage and the park queues. A load-dirty
  // operation has no port and no result.
  typedef struct packed {
    op_src_e                   src;
    logic                      internal;
    logic [PortWidth-1:0]      port;
    map_op_e                   op;
    lpn_t                      lpn;
    map_entry_t                new_entry;
    map_entry_t                expected;
    map_ctx_t                  ctx;
    line_t                     line;
    logic [WbContextWidth-1:0] wb_context;
    logic                      clean;
  } cache_op_t;

  // Operation that proceeds to the segment RAM
  typedef struct packed {
    logic [PortWidth-1:0] port;
    map_op_e              op;
    lpn_t                 lpn;
    map_entry_t           new_entry;
    map_entry_t           expected;
    map_ctx_t             ctx;
    line_t                line;
  } exec_op_t;

  // Segment load request from the tag stage
  typedef struct packed {
    line_t    line;
    segment_t segment;
    logic     host;
  } miss_t;

  // Probe answer to the write-back batcher
  typedef struct packed {
    logic [WbContextWidth-1:0] wb_context;
    logic [1:0]                index;
    logic                      hit;
    line_t                     line;
  } probe_rsp_t;

  // Copy job: a pinned line, or all ones, into a write-back handle. A masked
  // job writes only the words changed since the line matched NAND, over the
  // old unit already read into the handle.
  typedef struct packed {
    logic                      ones;
    logic                      masked;
    line_t                     line;
    handle_t                   dest;
    logic [WbContextWidth-1:0] wb_context;
    logic [1:0]                index;
  } copy_job_t;

  // Load job: a segment read from NAND into a handle, then into its line
  typedef struct packed {
    line_t   line;
    handle_t handle;
  } load_job_t;

  // Buffer context bit below the owner: last write of a copy job
  localparam int unsigned BufCtxCopyLast = 0;

  // Die request context: kind, then {handle, line} or {context, segment index}
  localparam logic DieCtxMiss = 1'b0;
  localparam logic DieCtxWb = 1'b1;
  localparam int unsigned DieCtxKind = DieCtxWidth - 1;
  localparam int unsigned DieCtxHandle = LineWidth;
  localparam int unsigned DieCtxPatch = WbContextWidth + 2;

  // Directory access from the registers
  typedef struct packed {
    logic       write;
    tpage_t     index;
    map_entry_t wdata;
  } dir_req_t;

  // Map stream unit to the allocator
  typedef struct packed {
    handle_t   handle;
    host_lpn_t lpn;
    seq_t      seq;
  } map_unit_t;

  localparam host_lpn_t MapPageMarker = 32'h8000_0000;

endpackage
