// Write allocator program-slot pool and unit store types

// Slots per channel. The unit testbench shrinks the pool to fill it.
`ifndef AQF_POOL_SLOTS
`define AQF_POOL_SLOTS 32
`endif

package aqf_alloc_pkg;
  import aqf_pkg::*;

  localparam int unsigned PoolSlots = `AQF_POOL_SLOTS;
  localparam int unsigned PoolWidth = index_width(PoolSlots);
  localparam int unsigned BeatsPerSlot = 1 << ProgramUnitWidth;
  localparam int unsigned StoreDepth = PoolSlots * BeatsPerSlot;

  // Host streams leave this many free slots of a channel to the GC stream,
  // which carries the re-issued units of a failed program
  localparam int unsigned PoolReserve = 1;

  // Every GC data program can be waiting to become durable
  localparam int unsigned RingDepth = Dies * PendingSlots;
  localparam int unsigned RingIndexWidth = $clog2(RingDepth);

  typedef logic [PoolWidth-1:0] pool_slot_t;
  typedef logic [RingIndexWidth-1:0] ring_index_t;

  // Slot header, kept in flops for the pending lookup
  typedef struct packed {
    superblock_t     superblock;
    die_in_channel_t die;
    page_t           page;
    logic            summary;
    plane_mask_t     planes;
    count_t          count;
    stream_t         stream;
    pending_slot_t   name;
    logic            gen;
    logic            epoch;
    ring_index_t     ring;
    count_t [1:0]    carry_host;
    count_t          carry_gc;
  } slot_hdr_t;

  typedef struct packed {
    pool_slot_t    slot;
    program_unit_t beat;
  } store_addr_t;

  // Program fields sent to the die scheduler, kept per stream from the start
  typedef struct packed {
    superblock_t superblock;
    page_t       page;
    plane_mask_t planes;
    count_t      count;
  } program_t;

  // Program fail for the error handler, with the pool slot that holds it
  typedef struct packed {
    stream_t       stream;
    die_t          die;
    pending_slot_t slot;
    pool_slot_t    pool;
    superblock_t   superblock;
    page_t         page;
    logic          summary;
    plane_mask_t   planes;
  } fail_t;

  // One name of a takeover's stream and die, as its channel slice sees it
  typedef struct packed {
    logic        out;
    logic        full;
    pool_slot_t  pool;
    superblock_t superblock;
    page_t       page;
    logic        summary;
    plane_mask_t planes;
    plane_mask_t taken;
  } name_view_t;

  // Copies between a store's copy queue and the merge stay well below this
  localparam int unsigned TicketWidth = 5;
  typedef logic [TicketWidth-1:0] ticket_t;

  // An owned unit is GC data whose handle the GC engine counts. A re-issued
  // unit is counted on its own until its new program passes: one carried
  // for a fence of its host epoch, or for the GC durable count.
  typedef struct packed {
    logic          owned;
    logic          carry_host;
    logic          carry_epoch;
    logic          carry_gc;
    pending_unit_t unit;
  } store_entry_t;

  // Re-issued units also name the kind of source they were read from
  typedef struct packed {
    logic host;
    logic epoch;
    logic gc;
    logic take;
  } carry_t;

  // Unit between the two placement stages
  typedef enum logic [2:0] {
    ItemHost,
    ItemGc,
    ItemPad,
    ItemSummary,
    ItemReissue,
    ItemMap
  } item_e;

  typedef struct packed {
    item_e         kind;
    stream_t       stream;
    pending_slot_t slot;
    program_unit_t index;
    pua_t          pua;
    host_lpn_t     lpn;
    seq_t          seq;
    handle_t       handle;
    map_ctx_t      ctx;
    pua_t          victim;
    logic          summary_handle;
    logic          owned;
    carry_t        carry;
    logic          full;
  } item_t;


  // Copy or release read out of a channel store
  typedef struct packed {
    logic       owned;
    logic       map;
    buf_op_e    op;
    handle_t    handle;
    host_dest_t dest;
  } store_result_t;

  typedef struct packed {
    pool_slot_t  slot;
    count_t      count;
    plane_mask_t planes;
    plane_mask_t skip;
    logic        map;
  } release_job_t;

  typedef struct packed {
    program_unit_t beat;
    pool_slot_t    slot;
    host_dest_t    dest;
  } copy_job_t;

  function automatic logic [2:0] plane_count(plane_mask_t mask);
    logic [2:0] total;
    total = '0;
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      total = total + 3'(mask[plane]);
    end
    return total;
  endfunction

  // Units of a program: four a good plane for a summary, twelve for data
  function automatic count_t program_count(logic summary, plane_mask_t planes);
    count_t good;
    good = count_t'(plane_count(planes));
    return summary ? count_t'(good << 2) : count_t'((good << 3) + (good << 2));
  endfunction

  // Plane of the rank-th good plane in a mask
  function automatic plane_t plane_of_rank(plane_mask_t mask, logic [2:0] rank);
    logic   [2:0] seen;
    plane_t       found;
    seen  = '0;
    found = '0;
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      if (mask[plane]) begin
        if (seen == rank) begin
          found = plane_t'(plane);
        end
        seen = seen + 1'b1;
      end
    end
    return found;
  endfunction

endpackage
