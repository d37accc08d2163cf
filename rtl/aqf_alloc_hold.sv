// Release hold of re-issued units. A unit read back by a re-issue or a
// takeover keeps its handle while its old slot still serves lookups, so the
// release of every slot that took such units waits until each of its sources
// has left the lookups and the copies its channel queued by then are out.
// We keep one bit per slot for the open re-issue and one for the open
// takeover, because the error handler runs one of each at a time.

`include "aqf_assert.svh"

module aqf_alloc_hold
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Units written into a slot
    input logic       unit_wr_valid_i,
    input channel_t   unit_wr_channel_i,
    input pool_slot_t unit_wr_pool_i,
    // A unit's fence epoch does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input carry_t     unit_wr_carry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sources leaving the lookups, with their channel
    input  logic     re_leave_i,
    input  channel_t re_channel_i,
    input  logic     take_leave_i,
    input  channel_t take_channel_i,
    // A new source of a kind waits until the last one has drained
    output logic     re_open_o,
    output logic     take_open_o,

    // Copies queued at and sent out of each channel store
    input logic [Channels-1:0] copy_push_i,
    input logic [Channels-1:0] copy_sent_i,

    // Slot finish and its release job
    input  logic                        fin_valid_i,
    input  channel_t                    fin_channel_i,
    input  release_job_t                fin_job_i,
    input  logic         [Channels-1:0] release_room_i,
    // Only the unit count and planes of a header are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_hdr_t                   hdr_i         [Channels][PoolSlots],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [Channels-1:0] release_push_o,
    output release_job_t                release_o,

    output logic busy_o
);

  localparam int unsigned SourceRe = 0;
  localparam int unsigned SourceTake = 1;
  localparam int unsigned Sources = 2;
  // Copies between a store's copy queue and the merge stay well below this
  localparam int unsigned TicketWidth = 5;

  typedef logic [TicketWidth-1:0] ticket_t;

  logic        [Sources-1:0] source_q       [Channels] [PoolSlots];
  logic                      held_q         [Channels] [PoolSlots];
  plane_mask_t               held_skip_q    [Channels] [PoolSlots];
  ticket_t                   pushed_q       [Channels];
  ticket_t                   sent_q         [Channels];
  logic        [Sources-1:0] draining_q;
  channel_t                  drain_channel_q[ Sources];
  ticket_t                   target_q       [ Sources];

  logic        [Sources-1:0] leave;
  channel_t                  leave_channel  [ Sources];
  logic        [Sources-1:0] drained;
  logic                      reissued;
  logic                      wr_source;
  logic                      fin_hold;

  assign leave[SourceRe] = re_leave_i;
  assign leave[SourceTake] = take_leave_i;
  assign leave_channel[SourceRe] = re_channel_i;
  assign leave_channel[SourceTake] = take_channel_i;

  assign re_open_o = !draining_q[SourceRe];
  assign take_open_o = !draining_q[SourceTake];

  assign reissued = unit_wr_valid_i && (unit_wr_carry_i.host || unit_wr_carry_i.gc);
  assign wr_source = unit_wr_carry_i.take;
  assign fin_hold = fin_valid_i && (source_q[fin_channel_i][fin_job_i.slot] != '0);

  // A source has drained once every copy queued at its channel up to the
  // cycle it left has passed the merge
  for (genvar s = 0; s < Sources; s++) begin : g_drained
    assign drained[s] = draining_q[s] && (sent_q[drain_channel_q[s]] == target_q[s]);
  end

  // Held slot to release next, picked a cycle ahead. A pick stays good,
  // because a held slot takes no new units, except the one released in this
  // cycle.
  logic       pick_valid_q;
  channel_t   pick_channel_q;
  pool_slot_t pick_pool_q;
  logic       pick_found;
  channel_t   pick_channel;
  pool_slot_t pick_pool;
  logic       held_push;

  always_comb begin
    pick_found   = 1'b0;
    pick_channel = '0;
    pick_pool    = '0;
    for (int c = Channels - 1; c >= 0; c--) begin
      for (int k = PoolSlots - 1; k >= 0; k--) begin
        if (held_q[c][k] && (source_q[c][k] == '0)) begin
          pick_found   = 1'b1;
          pick_channel = channel_t'(c);
          pick_pool    = pool_slot_t'(k);
        end
      end
    end
  end

  assign held_push = pick_valid_q && !fin_valid_i && release_room_i[pick_channel_q];

  // Release jobs into the stores, a finish first
  always_comb begin
    release_push_o = '0;
    if (fin_valid_i) begin
      release_push_o[fin_channel_i] = !fin_hold;
      release_o = fin_job_i;
    end else begin
      release_push_o[pick_channel_q] = held_push;
      release_o = '{
          slot: pick_pool_q,
          count: hdr_i[pick_channel_q][pick_pool_q].count,
          planes: hdr_i[pick_channel_q][pick_pool_q].planes,
          skip: held_skip_q[pick_channel_q][pick_pool_q],
          map: (hdr_i[pick_channel_q][pick_pool_q].stream == stream_t'(StreamMap)) &&
               !hdr_i[pick_channel_q][pick_pool_q].summary
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        pushed_q[c] <= '0;
        sent_q[c]   <= '0;
        for (int unsigned k = 0; k < PoolSlots; k++) begin
          source_q[c][k]    <= '0;
          held_q[c][k]      <= 1'b0;
          held_skip_q[c][k] <= '0;
        end
      end
      for (int unsigned s = 0; s < Sources; s++) begin
        drain_channel_q[s] <= '0;
        target_q[s]        <= '0;
      end
      draining_q     <= '0;
      pick_valid_q   <= 1'b0;
      pick_channel_q <= '0;
      pick_pool_q    <= '0;
    end else begin
      // Copy tickets
      for (int unsigned c = 0; c < Channels; c++) begin
        pushed_q[c] <= pushed_q[c] + ticket_t'(copy_push_i[c]);
        sent_q[c]   <= sent_q[c] + ticket_t'(copy_sent_i[c]);
      end

      // A source leaves, and copies queued up to now must pass the merge
      for (int unsigned s = 0; s < Sources; s++) begin
        if (leave[s]) begin
          draining_q[s] <= 1'b1;
          drain_channel_q[s] <= leave_channel[s];
          target_q[s] <= pushed_q[leave_channel[s]] + ticket_t'(copy_push_i[leave_channel[s]]);
        end else if (drained[s]) begin
          draining_q[s] <= 1'b0;
        end
      end

      // Slot sources: set by a unit, cleared for every slot once drained
      for (int unsigned c = 0; c < Channels; c++) begin
        for (int unsigned k = 0; k < PoolSlots; k++) begin
          for (int unsigned s = 0; s < Sources; s++) begin
            if (drained[s]) begin
              source_q[c][k][s] <= 1'b0;
            end
          end
        end
      end
      if (reissued) begin
        source_q[unit_wr_channel_i][unit_wr_pool_i][wr_source] <= 1'b1;
      end

      if (fin_hold) begin
        held_q[fin_channel_i][fin_job_i.slot]      <= 1'b1;
        held_skip_q[fin_channel_i][fin_job_i.slot] <= fin_job_i.skip;
      end
      if (held_push) begin
        held_q[pick_channel_q][pick_pool_q] <= 1'b0;
      end
      pick_valid_q   <= pick_found && !held_push;
      pick_channel_q <= pick_channel;
      pick_pool_q    <= pick_pool;
    end
  end

  always_comb begin
    busy_o = (draining_q != '0);
    for (int unsigned c = 0; c < Channels; c++) begin
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        busy_o = busy_o | held_q[c][k];
      end
    end
  end

  // A source takes no units while it drains, and a slot is held at most once
  `AQF_ASSERT(hold_unit_open, reissued |-> !draining_q[wr_source], clk_i, rst_ni)
  `AQF_ASSERT(hold_re_leave_open, re_leave_i |-> !draining_q[SourceRe], clk_i, rst_ni)
  `AQF_ASSERT(hold_take_leave_open, take_leave_i |-> !draining_q[SourceTake], clk_i, rst_ni)
  `AQF_ASSERT(hold_once, fin_valid_i |-> !held_q[fin_channel_i][fin_job_i.slot], clk_i, rst_ni)
  `AQF_ASSERT(hold_push_room,
              (release_push_o != '0) |-> ((release_push_o & ~release_room_i) == '0), clk_i, rst_ni)
  for (genvar c = 0; c < Channels; c++) begin : g_ticket_check
    `AQF_ASSERT(hold_ticket_range, (pushed_q[c] - sent_q[c]) < ticket_t'(16), clk_i, rst_ni)
  end

endmodule
