// Map engine /D internal types

package aqf_map_pkg;

  import aqf_pkg::*;

  // Cache geometry
  localparam int unsigned EntryIndexWidth = $clog2(MapLineEntries);
  localparam int unsigned LineWidth = LpnWidth - EntryIndexWidth;
  localparam int unsigned SetWidth = index_width(MapSets);
  localparam int unsigned LineTagWidth = LineWidth - SetWidth;
  localparam int unsigned WayWidth = $clog2(MapWays);
  localparam int unsigned CacheLines = MapSets * MapWays;
  localparam int unsigned LineIndexWidth = SetWidth + WayWidth;
  localparam int unsigned LineBytesShift = 5;
  localparam int unsigned PlruWidth = MapWays - 1;
  localparam int unsigned DirtyCountWidth = $clog2(CacheLines + 1);

  // Miss slots, waiters and write-back buffer
  localparam int unsigned SlotWidth = $clog2(MissSlots);
  localparam int unsigned WbIndexWidth = $clog2(WritebackLines);
  localparam int unsigned OtherMissSlots = MissSlots - HostMissSlots;
  localparam int unsigned SlotCountWidth = $clog2(MissSlots + 1);

  // Result space per port, and the waiter pool that covers all of it
  localparam int unsigned ResultDepth = 16;
  localparam int unsigned InflightWidth = $clog2(ResultDepth + 1);
  localparam int unsigned Waiters = MapWaiters;
  localparam int unsigned WaiterWidth = $clog2(Waiters);
  localparam int unsigned WaiterCountWidth = $clog2(Waiters + 1);

  // Shares of the miss slots, write-back entries and waiter places that the
  // other ports leave to the host read port
  localparam int unsigned HostReadMissSlots = (MissSlots / 8 > 0) ? MissSlots / 8 : 1;
  localparam int unsigned HostReadWritebackLines = (WritebackLines / 4 > 0) ?
      WritebackLines / 4 : 1;
  localparam int unsigned HostReadWaiters = (Waiters / 8 > 0) ? Waiters / 8 : 1;

  // Host reads parked in one set, at most one per result of the port
  localparam int unsigned TicketWidth = InflightWidth;

  // Change stream
  localparam int unsigned ChangeDepth = 8;

  // Per-bank write buffer
  localparam int unsigned BankBufferDepth = 8;
  localparam int unsigned BankBufferHigh = 4;
  localparam int unsigned TagBufferDepth = 4;
  localparam int unsigned TagBufferHigh = 2;

  localparam int unsigned PortWidth = $clog2(MapPorts);

  // Error records waiting for the output
  localparam int unsigned ErrorDepth = 4;

  localparam logic [1:0] AxiRespOkay = 2'b00;

  typedef logic [EntryIndexWidth-1:0] entry_index_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [WbIndexWidth-1:0] wb_index_t;
  typedef logic [WaiterWidth-1:0] waiter_index_t;
  typedef logic [PortWidth-1:0] port_t;
  typedef logic [AxiDataWidth-1:0] line_data_t;
  typedef logic [TicketWidth-1:0] ticket_t;

  // State of one set, kept as one row. A host read miss that parks in the
  // set takes the ticket read_next, and the one holding read_serving is the
  // next to get a way.
  typedef struct packed {
    ticket_t              read_next;
    ticket_t              read_serving;
    logic [MapWays-1:0]   valid;
    logic [MapWays-1:0]   dirty;
    logic [MapWays-1:0]   busy;
    logic [PlruWidth-1:0] plru;
  } set_row_t;

  // What an operation does in the pipeline
  typedef enum logic [2:0] {
    PipeRequest = 3'd0,
    PipeReplay  = 3'd1,
    PipeFill    = 3'd2,
    PipeAlloc   = 3'd3,
    PipeClean   = 3'd4
  } pipe_kind_e;

  // An operation waiting behind a miss
  typedef struct packed {
    map_op_e      op;
    entry_index_t index;
    map_entry_t   new_entry;
    map_entry_t   expected;
    map_ctx_t     ctx;
    port_t        port;
  } waiter_t;

  typedef struct packed {
    pipe_kind_e   kind;
    port_t        port;
    map_op_e      op;
    line_t        line;
    entry_index_t index;
    map_entry_t   new_entry;
    map_entry_t   expected;
    map_ctx_t     ctx;
    slot_t        slot;
    way_t         way;
    logic         failed;
  } pipe_op_t;

  // Each takes the whole line and uses its own field of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t line_set(line_t line);
    return line[SetWidth-1:0];
  endfunction

  function automatic line_tag_t line_tag(line_t line);
    return line[LineWidth-1:SetWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic port_is_host(port_t port);
    return port < PortWidth'(MapHostPorts);
  endfunction

  function automatic logic port_is_read(port_t port);
    return port == port_t'(MapPortHostRead);
  endfunction

  function automatic logic op_writes(map_op_e op);
    return op != MapLookup;
  endfunction

endpackage
