// Release hold of re-issued units in one channel slice. A unit read back by a
// re-issue or a takeover keeps its handle while its old slot still serves
// lookups, so the release of every slot that took such units waits until
// each of its sources has left the lookups and the copies its channel queued
// by then are out. We keep one bit per slot for the open re-issue and one for
// the open takeover, because the error handler runs one of each at a time. A
// finish that meets a full release queue is held the same way.

`include "aqf_assert.svh"

module aqf_alloc_hold
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Units written into a slot of this channel
    input logic       unit_wr_valid_i,
    input pool_slot_t unit_wr_pool_i,
    // A unit's fence epoch does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input carry_t     unit_wr_carry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sources drained, and copy tickets of this channel's store
    input  logic    [1:0] drained_i,
    input  logic          copy_push_i,
    input  logic          copy_sent_i,
    output ticket_t       pushed_o,
    output ticket_t       sent_o,

    // Slot finish and its release job
    input  logic         fin_valid_i,
    input  release_job_t fin_job_i,
    input  logic         release_room_i,
    // Only the unit count and planes of a header are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_hdr_t    hdr_i         [PoolSlots],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         release_push_o,
    output release_job_t release_o,

    output logic busy_o
);

  localparam int unsigned Sources = 2;

  logic        [Sources-1:0] source_q   [PoolSlots];
  logic                      held_q     [PoolSlots];
  plane_mask_t               held_skip_q[PoolSlots];
  ticket_t                   pushed_q;
  ticket_t                   sent_q;

  logic                      reissued;
  logic                      wr_source;
  logic                      fin_hold;

  assign reissued  = unit_wr_valid_i && (unit_wr_carry_i.host || unit_wr_carry_i.gc);
  assign wr_source = unit_wr_carry_i.take;
  assign fin_hold  = fin_valid_i && ((source_q[fin_job_i.slot] != '0) || !release_room_i);

  // The ticket a source leaving now must wait for
  assign pushed_o  = pushed_q + ticket_t'(copy_push_i);
  assign sent_o    = sent_q;

  // Held slot to release next, picked a cycle ahead. A pick stays good,
  // because a held slot takes no new units, except the one released in this
  // cycle.
  logic       pick_valid_q;
  pool_slot_t pick_pool_q;
  logic       pick_found;
  pool_slot_t pick_pool;
  logic       held_push;

  always_comb begin
    pick_found = 1'b0;
    pick_pool  = '0;
    for (int k = PoolSlots - 1; k >= 0; k--) begin
      if (held_q[k] && (source_q[k] == '0)) begin
        pick_found = 1'b1;
        pick_pool  = pool_slot_t'(k);
      end
    end
  end

  assign held_push = pick_valid_q && !fin_valid_i && release_room_i;

  // Release jobs into the store, a finish first
  always_comb begin
    if (fin_valid_i) begin
      release_push_o = !fin_hold;
      release_o = fin_job_i;
    end else begin
      release_push_o = held_push;
      release_o = '{
          slot: pick_pool_q,
          count: hdr_i[pick_pool_q].count,
          planes: hdr_i[pick_pool_q].planes,
          skip: held_skip_q[pick_pool_q],
          map: (hdr_i[pick_pool_q].stream == stream_t'(StreamMap)) && !hdr_i[pick_pool_q].summary
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      sent_q   <= '0;
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        source_q[k]    <= '0;
        held_q[k]      <= 1'b0;
        held_skip_q[k] <= '0;
      end
      pick_valid_q <= 1'b0;
      pick_pool_q  <= '0;
    end else begin
      pushed_q <= pushed_q + ticket_t'(copy_push_i);
      sent_q   <= sent_q + ticket_t'(copy_sent_i);

      // Slot sources: set by a unit, cleared for every slot once drained
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        for (int unsigned s = 0; s < Sources; s++) begin
          if (drained_i[s]) begin
            source_q[k][s] <= 1'b0;
          end
        end
      end
      if (reissued) begin
        source_q[unit_wr_pool_i][wr_source] <= 1'b1;
      end

      if (fin_hold) begin
        held_q[fin_job_i.slot]      <= 1'b1;
        held_skip_q[fin_job_i.slot] <= fin_job_i.skip;
      end
      if (held_push) begin
        held_q[pick_pool_q] <= 1'b0;
      end
      pick_valid_q <= pick_found && !held_push;
      pick_pool_q  <= pick_pool;
    end
  end

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned k = 0; k < PoolSlots; k++) begin
      busy_o = busy_o | held_q[k];
    end
  end

  `AQF_ASSERT(hold_once, fin_valid_i |-> !held_q[fin_job_i.slot], clk_i, rst_ni)
  `AQF_ASSERT(hold_push_room, release_push_o |-> release_room_i, clk_i, rst_ni)
  `AQF_ASSERT(hold_ticket_range, (pushed_q - sent_q) < ticket_t'(16), clk_i, rst_ni)

endmodule
