// Takeover of the programs placed on failed blocks. When the error handler
// asks, every outstanding program of the stream and die that names the
// superblock and shares a failed plane is marked in one cycle. Each marked
// slot is read once its program has completed, in page order, by the
// re-issue reader, which places its units on the failed planes in the GC
// stream. The end is offered two cycles after the last unit was placed. The
// completions of marked slots are held back here and finished once late
// lookups have drained, so their units stay visible until then.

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

    // Names of the takeover's stream and die, from their channel slice
    output stream_t    name_stream_o,
    output die_t       name_die_o,
    input  name_view_t name_i       [PendingSlots],
    // No marking in a cycle with a program completion
    input  logic       cpl_fire_i,

    // Marks, one cycle
    output logic                           mark_o,
    output logic        [PendingSlots-1:0] mark_slots_o,
    output plane_mask_t                    mark_planes_o[PendingSlots],
    output pool_slot_t                     mark_pool_o  [PendingSlots],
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

  take_state_e                        state_q;
  stream_t                            stream_q;
  die_t                               die_q;
  logic        [    PendingSlots-1:0] marked_q;
  logic        [    PendingSlots-1:0] read_q;
  logic        [    PendingSlots-1:0] seen_q;
  pool_slot_t                         pool_q    [PendingSlots];
  plane_mask_t                        planes_q  [PendingSlots];
  logic                               summary_q;
  logic                               job_q;
  logic        [                 1:0] settle_q;
  logic        [PendingSlotWidth-1:0] finish_q;

  assign name_stream_o = (state_q == TakeIdle) ? take_stream_i : stream_q;
  assign name_die_o    = (state_q == TakeIdle) ? take_die_i : die_q;

  // Marks
  logic [PendingSlots-1:0] mark;

  always_comb begin
    pad_o = '0;
    for (int unsigned k = 0; k < PendingSlots; k++) begin
      // Planes taken over before are not read again
      mark_planes_o[k] = name_i[k].planes & take_planes_i & ~name_i[k].taken;
      mark[k] = name_i[k].out && (name_i[k].superblock == take_superblock_i) &&
                (mark_planes_o[k] != '0);
      mark_pool_o[k] = name_i[k].pool;
      // A marked program still filling is padded as it stands
      if (mark[k] && !name_i[k].full) begin
        pad_o[take_stream_i] = take_ready_o;
      end
    end
  end

  assign take_ready_o = take_valid_i && (state_q == TakeIdle) && !cpl_fire_i;
  assign mark_o       = take_ready_o;
  assign mark_slots_o = mark;

  // Next slot to read: the lowest page among the marked slots not yet read
  logic                        next_found;
  logic [PendingSlotWidth-1:0] next_slot;

  always_comb begin
    next_found = 1'b0;
    next_slot  = '0;
    for (int unsigned k = 0; k < PendingSlots; k++) begin
      if (marked_q[k] && !read_q[k] &&
          (!next_found || (name_i[k].page < name_i[next_slot].page))) begin
        next_found = 1'b1;
        next_slot  = PendingSlotWidth'(k);
      end
    end
  end

  // A marked program is read only after it completed, because until then
  // the die still transfers its data from the handles that the re-issued
  // units and the scrub take over
  assign job_start_o = (state_q == TakeRead) && !job_q && next_found && reader_idle_i &&
                       !name_i[next_slot].out;
  assign job_die_o = die_q;
  assign job_pool_o = pool_q[next_slot];
  assign job_planes_o = planes_q[next_slot];

  // Held completions are finished in slot order after the drain. A slot
  // passed over here without one goes back to the normal completion path,
  // and no step is taken in a cycle with a completion.
  logic finish_step;

  assign finish_valid_o = (state_q == TakeFinish) && seen_q[finish_q] && !cpl_fire_i;
  assign finish_pool_o = pool_q[finish_q];
  assign finish_step    = (state_q == TakeFinish) && !cpl_fire_i &&
                          (!seen_q[finish_q] || finish_ready_i);

  assign unmark_o = finish_step && marked_q[finish_q];
  assign unmark_pool_o = pool_q[finish_q];

  assign take_done_valid_o = (state_q == TakeDone);
  assign take_summary_o = summary_q;
  assign drain_req_o = (state_q == TakeDrain);
  assign done_o = take_done_valid_o && take_done_ready_i;
  assign hide_o = drain_req_o && drain_ack_i;
  assign busy_o = (state_q != TakeIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= TakeIdle;
      stream_q  <= '0;
      die_q     <= '0;
      marked_q  <= '0;
      read_q    <= '0;
      seen_q    <= '0;
      summary_q <= 1'b0;
      job_q     <= 1'b0;
      settle_q  <= '0;
      finish_q  <= '0;
      for (int unsigned k = 0; k < PendingSlots; k++) begin
        pool_q[k]   <= '0;
        planes_q[k] <= '0;
      end
    end else begin
      if (defer_i) begin
        for (int unsigned k = 0; k < PendingSlots; k++) begin
          if (marked_q[k] && (pool_q[k] == defer_pool_i)) begin
            seen_q[k] <= 1'b1;
          end
        end
      end

      unique case (state_q)
        TakeIdle: begin
          if (take_ready_o) begin
            state_q   <= TakeRead;
            stream_q  <= take_stream_i;
            die_q     <= take_die_i;
            marked_q  <= mark;
            read_q    <= '0;
            seen_q    <= '0;
            summary_q <= 1'b0;
            job_q     <= 1'b0;
            for (int unsigned k = 0; k < PendingSlots; k++) begin
              pool_q[k]   <= name_i[k].pool;
              planes_q[k] <= mark_planes_o[k];
            end
          end
        end
        TakeRead: begin
          if (job_start_o) begin
            job_q <= 1'b1;
            read_q[next_slot] <= 1'b1;
            if (name_i[next_slot].summary) begin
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
          if (drain_ack_i) begin
            state_q  <= TakeFinish;
            finish_q <= '0;
          end
        end
        default: begin
          if (finish_step) begin
            marked_q[finish_q] <= 1'b0;
            seen_q[finish_q]   <= 1'b0;
            finish_q           <= finish_q + 1'b1;
            if (finish_q == PendingSlotWidth'(PendingSlots - 1)) begin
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

endmodule
