// Takeover of the programs placed on failed blocks. When the error handler
// asks, every outstanding program of the stream and die that names the
// superblock and shares a failed plane is marked in one cycle. Each marked
// slot is read once its program has completed, in page order, by the
// re-issue reader, which places its units on the failed planes in the GC
// stream. The end is offered two cycles after the last unit was placed. The
// completions of marked slots are held back here and finished once late
// lookups have drained, so their units stay visible until then. A summary
// program that completed before its takeover came is parked in its slice
// without a name, and the takeover of its superblock marks and reads it as
// one more entry after the names. A summary program that failed itself in
// that window is shown in the same entry, but its completion is not held
// here, because its own re-issue finishes it.

`include "aqf_assert.svh"

module aqf_alloc_take
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        take_valid_i,
    output logic        take_ready_o,
    input  stream_t     take_stream_i,
    input  die_t        take_die_i,
    input  superblock_t take_superblock_i,
    input  plane_mask_t take_planes_i,
    output logic        take_done_valid_o,
    input  logic        take_done_ready_i,
    output logic        take_summary_o,

    // Names of the takeover's stream and die, from their channel slice, and
    // the parked summary program of its superblock
    output stream_t     name_stream_o,
    output die_t        name_die_o,
    output superblock_t name_superblock_o,
    input  name_view_t  name_i           [PendingSlots],
    input  logic        park_valid_i,
    input  name_view_t  park_i,
    input  logic        park_held_i,
    // No marking in a cycle with a program completion
    input  logic        cpl_fire_i,

    // Marks, one cycle
    output logic                           mark_o,
    output logic        [PendingSlots-1:0] mark_slots_o,
    output plane_mask_t                    mark_planes_o     [PendingSlots],
    output pool_slot_t                     mark_pool_o       [PendingSlots],
    output logic                           mark_park_o,
    output plane_mask_t                    mark_park_planes_o,
    output pool_slot_t                     mark_park_pool_o,
    output logic        [     Streams-1:0] pad_o,

    // Re-issue reader
    input  logic        reader_idle_i,
    output logic        job_start_o,
    output die_t        job_die_o,
    output pool_slot_t  job_pool_o,
    output plane_mask_t job_planes_o,
    input  logic        job_done_i,
    input  logic        reunit_busy_i,

    // Completions of marked slots held back
    input  logic       defer_i,
    input  pool_slot_t defer_pool_i,
    output logic       finish_valid_o,
    output pool_slot_t finish_pool_o,
    input  logic       finish_ready_i,
    // A marked slot leaves the takeover, and its completion is no longer held
    output logic       unmark_o,
    output pool_slot_t unmark_pool_o,
    // A held summary program that a later fail of its block still needs is
    // parked instead of finished
    input  logic       finish_park_i,
    output logic       park_o,

    // Late lookups drained
    output logic drain_req_o,
    input  logic drain_ack_i,

    // Takeover done (swaps answered), and marked slots out of the lookups
    output logic done_o,
    output logic hide_o,
    output logic busy_o
);

  typedef enum logic [2:0] {
    TakeIdle,
    TakeRead,
    TakeSettle,
    TakeDone,
    TakeDrain,
    TakeFinish
  } take_state_e;

  // Entries: the names of the stream and die, then the parked slot
  localparam int unsigned Entries = PendingSlots + 1;
  localparam int unsigned EntryWidth = index_width(Entries);
  localparam int unsigned ParkEntry = PendingSlots;

  typedef logic [EntryWidth-1:0] entry_t;

  take_state_e               state_q;
  stream_t                   stream_q;
  die_t                      die_q;
  superblock_t               superblock_q;
  logic        [Entries-1:0] marked_q;
  logic        [Entries-1:0] read_q;
  logic        [Entries-1:0] seen_q;
  pool_slot_t                pool_q       [Entries];
  plane_mask_t               planes_q     [Entries];
  logic                      summary_q;
  logic                      job_q;
  logic        [        1:0] settle_q;
  entry_t                    finish_q;

  assign name_stream_o     = (state_q == TakeIdle) ? take_stream_i : stream_q;
  assign name_die_o        = (state_q == TakeIdle) ? take_die_i : die_q;
  assign name_superblock_o = (state_q == TakeIdle) ? take_superblock_i : superblock_q;

  name_view_t entry[Entries];
  logic       open [Entries];

  always_comb begin
    for (int unsigned k = 0; k < PendingSlots; k++) begin
      entry[k] = name_i[k];
      open[k]  = name_i[k].out;
    end
    entry[ParkEntry] = park_i;
    open[ParkEntry]  = park_valid_i;
  end

  // Marks
  logic        [Entries-1:0] mark;
  plane_mask_t               mark_planes[Entries];

  always_comb begin
    pad_o = '0;
    for (int unsigned k = 0; k < Entries; k++) begin
      // Planes taken over before are not read again
      mark_planes[k] = entry[k].planes & take_planes_i & ~entry[k].taken;
      mark[k] = open[k] && (entry[k].superblock == take_superblock_i) && (mark_planes[k] != '0);
      // A marked program still filling is padded as it stands
      if (mark[k] && !entry[k].full) begin
        pad_o[take_stream_i] = take_ready_o;
      end
    end
    for (int unsigned k = 0; k < PendingSlots; k++) begin
      mark_planes_o[k] = mark_planes[k];
      mark_pool_o[k]   = entry[k].pool;
    end
  end

  assign take_ready_o       = take_valid_i && (state_q == TakeIdle) && !cpl_fire_i;
  assign mark_o             = take_ready_o;
  assign mark_slots_o       = mark[PendingSlots-1:0];
  assign mark_park_o        = mark[ParkEntry];
  assign mark_park_planes_o = mark_planes[ParkEntry];
  assign mark_park_pool_o   = park_i.pool;

  // Next slot to read: the lowest page among the marked slots not yet read
  logic   next_found;
  entry_t next_slot;

  always_comb begin
    next_found = 1'b0;
    next_slot  = '0;
    for (int unsigned k = 0; k < Entries; k++) begin
      if (marked_q[k] && !read_q[k] &&
          (!next_found || (entry[k].page < entry[next_slot].page))) begin
        next_found = 1'b1;
        next_slot  = entry_t'(k);
      end
    end
  end

  // A marked program is read only after it completed, because until then
  // the die still transfers its data from the handles that the re-issued
  // units and the scrub take over
  assign job_start_o = (state_q == TakeRead) && !job_q && next_found && reader_idle_i &&
                       !entry[next_slot].out;
  assign job_die_o = die_q;
  assign job_pool_o = pool_q[next_slot];
  assign job_planes_o = planes_q[next_slot];

  // Held completions are finished in slot order after the drain. A slot
  // passed over here without one goes back to the normal completion path,
  // and no step is taken in a cycle with a completion.
  logic finish_step;
  logic finish_held;

  assign finish_held = (state_q == TakeFinish) && seen_q[finish_q] && !cpl_fire_i;
  assign finish_valid_o = finish_held && !finish_park_i;
  assign finish_pool_o = pool_q[finish_q];
  assign park_o = finish_held && finish_park_i;
  assign finish_step    = (state_q == TakeFinish) && !cpl_fire_i &&
                          (!seen_q[finish_q] || finish_ready_i || finish_park_i);

  assign unmark_o = finish_step && marked_q[finish_q];
  assign unmark_pool_o = pool_q[finish_q];

  assign take_done_valid_o = (state_q == TakeDone);
  assign take_summary_o = summary_q;
  // A map-stream takeover needs no drain of late lookups, as in the re-issue
  // reader
  logic drain_skip;

  assign drain_skip = (stream_q == stream_t'(StreamMap));
  assign drain_req_o = (state_q == TakeDrain) && !drain_skip;
  assign done_o = take_done_valid_o && take_done_ready_i;
  assign hide_o = (state_q == TakeDrain) && (drain_ack_i || drain_skip);
  assign busy_o = (state_q != TakeIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= TakeIdle;
      stream_q     <= '0;
      die_q        <= '0;
      superblock_q <= '0;
      marked_q     <= '0;
      read_q       <= '0;
      seen_q       <= '0;
      summary_q    <= 1'b0;
      job_q        <= 1'b0;
      settle_q     <= '0;
      finish_q     <= '0;
      for (int unsigned k = 0; k < Entries; k++) begin
        pool_q[k]   <= '0;
        planes_q[k] <= '0;
      end
    end else begin
      if (defer_i) begin
        for (int unsigned k = 0; k < Entries; k++) begin
          if (marked_q[k] && (pool_q[k] == defer_pool_i)) begin
            seen_q[k] <= 1'b1;
          end
        end
      end

      unique case (state_q)
        TakeIdle: begin
          if (take_ready_o) begin
            state_q      <= TakeRead;
            stream_q     <= take_stream_i;
            die_q        <= take_die_i;
            superblock_q <= take_superblock_i;
            marked_q     <= mark;
            read_q       <= '0;
            // A parked slot has completed and is held already
            seen_q       <= park_held_i ? (mark & (Entries'(1) << ParkEntry)) : '0;
            summary_q    <= 1'b0;
            job_q        <= 1'b0;
            for (int unsigned k = 0; k < Entries; k++) begin
              pool_q[k]   <= entry[k].pool;
              planes_q[k] <= mark_planes[k];
            end
          end
        end
        TakeRead: begin
          if (job_start_o) begin
            job_q <= 1'b1;
            read_q[next_slot] <= 1'b1;
            if (entry[next_slot].summary) begin
              summary_q <= 1'b1;
            end
          end
          if (job_done_i) begin
            job_q <= 1'b0;
          end
          if (!next_found && !job_q) begin
            state_q  <= TakeSettle;
            settle_q <= '0;
          end
        end
        TakeSettle: begin
          // Two cycles after the last unit left, for its swap to reach the
          // error map queue
          if (!reader_idle_i || reunit_busy_i) begin
            settle_q <= '0;
          end else if (settle_q == 2'd2) begin
            state_q <= TakeDone;
          end else begin
            settle_q <= settle_q + 1'b1;
          end
        end
        TakeDone: begin
          if (take_done_ready_i) begin
            state_q <= TakeDrain;
          end
        end
        TakeDrain: begin
          if (hide_o) begin
            state_q  <= TakeFinish;
            finish_q <= '0;
          end
        end
        default: begin
          if (finish_step) begin
            marked_q[finish_q] <= 1'b0;
            seen_q[finish_q]   <= 1'b0;
            finish_q           <= finish_q + 1'b1;
            if (finish_q == entry_t'(Entries - 1)) begin
              state_q <= TakeIdle;
            end
          end
        end
      endcase
    end
  end

  `AQF_ASSERT_HANDSHAKE(take_done, take_done_valid_o, take_done_ready_i, take_summary_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_KNOWN(take_valid_known, {take_ready_o, take_done_valid_o, job_start_o,
                                       finish_valid_o, drain_req_o}, clk_i, rst_ni)
  `AQF_ASSERT(take_defer_marked, defer_i |-> (state_q != TakeIdle), clk_i, rst_ni)
  `AQF_ASSERT(take_job_done_expected, job_done_i |-> job_q, clk_i, rst_ni)
  // Only summary programs are parked, and a parked one has completed
  `AQF_ASSERT(take_park_summary, park_valid_i |-> (park_i.summary && !park_i.out), clk_i, rst_ni)

endmodule
