// Die scheduler internal types

package aqf_diesched_pkg;

  import aqf_pkg::*;

  localparam int unsigned PortIndexWidth = 3;
  localparam int unsigned MaxPorts = 1 << PortIndexWidth;
  localparam int unsigned TimeWidth = 32;
  localparam int unsigned SuspendLimit = 4;
  localparam int unsigned SuspendCountWidth = 3;
  localparam int unsigned HoldWidth = 16;

  // Descriptors kept from the other classes, for host-class requests
  localparam int unsigned HostReadReserve = (Dies < Descriptors / 4) ? Dies : Descriptors / 4;
  localparam int unsigned MapPortShare = VariantC ? HostReadReserve : 0;
  localparam int unsigned MapHeldLimit = Descriptors - HostReadReserve;
  localparam int unsigned OtherHeldLimit = MapHeldLimit - MapPortShare;
  localparam int unsigned HeldCountWidth = $clog2(Descriptors + 1);

  typedef logic [HeldCountWidth-1:0] held_count_t;

  typedef logic [PortIndexWidth-1:0] port_index_t;
  typedef logic [TimeWidth-1:0] cycle_t;
  typedef logic [SuspendCountWidth-1:0] suspend_count_t;
  typedef logic [HoldWidth-1:0] hold_t;

  // Idle time of an operation's suspend windows, up to SuspendLimit holds
  typedef logic [HoldWidth+1:0] idle_t;
  typedef logic [Classes-1:0] class_mask_t;

  // Descriptor pool entry, the request without its die
  typedef struct packed {
    plane_mask_t planes;
    superblock_t block;
    page_t       page;
    unit_t       unit;
    count_t      count;
    logic        to_host;
    handle_t     handle;
    die_ctx_t    ctx;
    port_index_t port;
  } desc_t;

  // Released descriptor, with the class it was held by
  typedef struct packed {
    cmd_id_t id;
    logic    host;
  } release_t;

  // Next pointer, with the enqueue time of the entry it points to
  typedef struct packed {
    cmd_id_t id;
    cycle_t  stamp;
  } link_t;

  // What a die asks of its channel
  typedef enum logic [1:0] {
    WantNone    = 2'd0,
    WantPop     = 2'd1,
    WantSuspend = 2'd2,
    WantResume  = 2'd3
  } want_e;

  typedef struct packed {
    want_e     kind;
    op_class_e cls;
    cmd_id_t   id;
  } want_t;

  // Operation state of a die
  typedef enum logic [2:0] {
    DieIdle       = 3'd0,
    DieRun        = 3'd1,
    DieSuspending = 3'd2,
    DieSuspended  = 3'd3,
    DieResuming   = 3'd4
  } die_state_e;

  // Completion events applied to a die
  typedef enum logic [2:0] {
    EventNone      = 3'd0,
    EventSuspended = 3'd1,
    EventResumed   = 3'd2,
    EventOpDone    = 3'd3,
    EventReadDone  = 3'd4,
    EventStray     = 3'd5
  } die_event_e;

  // Routing of the command a die has at the sequencer
  typedef struct packed {
    cmd_id_t     id;
    port_index_t port;
    op_class_e   cls;
    die_ctx_t    ctx;
    superblock_t block;
    page_t       page;
  } slot_t;

  // What the channel needs to know of a die
  typedef struct packed {
    die_state_e state;
    slot_t      op;
    logic       read_busy;
    slot_t      read;
    logic       suspends_spent;
  } die_status_t;

endpackage
