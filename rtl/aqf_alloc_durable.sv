// GC durable count and re-issue carry counts of the write allocator. Data
// programs of the GC stream enter a ring in placement order and leave it in
// that order once completed. The durable count takes what left the ring only
// while no GC program waits for its re-issue or takeover and no re-issued GC
// unit is carried, so a relocated unit is durable once the durable count
// reaches the placed total seen after its placement.

`include "aqf_assert.svh"

module aqf_alloc_durable
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // GC data program started, passed, failed or held by a takeover, and
    // finished after its re-issue or takeover
    input  logic        push_i,
    input  count_t      push_count_i,
    output ring_index_t tail_o,
    output logic        room_o,
    input  logic        mark_i,
    input  ring_index_t mark_ring_i,
    input  logic        wait_i,
    input  ring_index_t wait_ring_i,
    input  logic        wait_done_i,

    // Re-issued units read back, and the slot whose carried units are done
    input logic      carry_add_i,
    // Only the carry kinds and the header's carry counts are used
    /* verilator lint_off UNUSEDSIGNAL */
    input carry_t    carry_i,
    input logic      carry_drop_i,
    input carry_t    carry_drop_kind_i,
    input logic      done_valid_i,
    input slot_hdr_t done_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [ 1:0] carry_idle_o,
    output logic [31:0] gc_durable_o,
    output logic [31:0] gc_placed_total_o
);

  localparam int unsigned CarryWidth = 16;
  localparam int unsigned WaitWidth = RingIndexWidth + 1;

  count_t                         ring_count_q      [RingDepth];
  logic                           ring_passed_q     [RingDepth];
  ring_index_t                    ring_head_q;
  ring_index_t                    ring_tail_q;
  logic        [RingIndexWidth:0] ring_used_q;
  logic                           ring_pop;
  logic        [            31:0] ring_out_q;
  logic        [   WaitWidth-1:0] wait_q;
  logic                           durable_move;
  logic        [            31:0] gc_durable_q;
  logic        [            31:0] gc_placed_total_q;
  logic        [  CarryWidth-1:0] carry_host_q      [        2];
  logic        [  CarryWidth-1:0] carry_gc_q;
  logic                           gc_dropped_q;

  // A failed or held GC program leaves the ring at its completion, because
  // its re-issue or takeover needs the GC stream to start programs, and a
  // full ring would stop that stream for good. The count of what left the
  // ring reaches the durable count only while nothing waits or is carried.
  assign ring_pop = (ring_used_q != '0) && ring_passed_q[ring_head_q];
  assign durable_move = (wait_q == '0) && !wait_i && (carry_gc_q == '0) && !gc_dropped_q;
  assign room_o = (ring_used_q < (RingIndexWidth + 1)'(RingDepth));
  assign tail_o = ring_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q       <= '0;
      ring_tail_q       <= '0;
      ring_used_q       <= '0;
      ring_out_q        <= '0;
      wait_q            <= '0;
      gc_durable_q      <= '0;
      gc_placed_total_q <= '0;
      for (int unsigned index = 0; index < RingDepth; index++) begin
        ring_count_q[index]  <= '0;
        ring_passed_q[index] <= 1'b0;
      end
    end else begin
      if (push_i) begin
        ring_count_q[ring_tail_q]  <= push_count_i;
        ring_passed_q[ring_tail_q] <= 1'b0;
        ring_tail_q                <= ring_tail_q + 1'b1;
        gc_placed_total_q          <= gc_placed_total_q + 32'(push_count_i);
      end
      if (mark_i) begin
        ring_passed_q[mark_ring_i] <= 1'b1;
      end
      if (wait_i) begin
        ring_passed_q[wait_ring_i] <= 1'b1;
      end
      if (ring_pop) begin
        ring_passed_q[ring_head_q] <= 1'b0;
        ring_head_q                <= ring_head_q + 1'b1;
      end
      ring_used_q <= ring_used_q + (RingIndexWidth + 1)'(push_i) - (RingIndexWidth + 1)'(ring_pop);
      wait_q <= wait_q + WaitWidth'(wait_i) - WaitWidth'(wait_done_i);

      // Durable count
      if (durable_move) begin
        gc_durable_q <= gc_durable_q + ring_out_q + (ring_pop ? 32'(ring_count_q[ring_head_q]) : '0);
        ring_out_q <= '0;
      end else if (ring_pop) begin
        ring_out_q <= ring_out_q + 32'(ring_count_q[ring_head_q]);
      end
    end
  end

  assign gc_durable_o      = gc_durable_q;
  assign gc_placed_total_o = gc_placed_total_q;

  // Re-issued units not yet in a passed program. A unit is added when it is
  // read back for its re-issue and removed when the program that carries it
  // passes or is itself re-issued, so there is no gap between the two. A unit
  // dropped after a fatal AXI error is removed at the drop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_host_q[0] <= '0;
      carry_host_q[1] <= '0;
      carry_gc_q      <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        carry_host_q[e] <= carry_host_q[e] +
                           CarryWidth'(carry_add_i && carry_i.host && (carry_i.epoch == e[0])) -
                           CarryWidth'(carry_drop_i && carry_drop_kind_i.host &&
                                       (carry_drop_kind_i.epoch == e[0])) -
                           (done_valid_i ? CarryWidth'(done_hdr_i.carry_host[e]) : '0);
      end
      carry_gc_q <= carry_gc_q + CarryWidth'(carry_add_i && carry_i.gc) -
                    CarryWidth'(carry_drop_i && carry_drop_kind_i.gc) -
                    (done_valid_i ? CarryWidth'(done_hdr_i.carry_gc) : '0);
    end
  end

  // A GC unit dropped after a fatal AXI error never passes. The durable count
  // then stops until reset, so no victim that still holds its data is erased.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_dropped_q <= 1'b0;
    end else if (carry_drop_i && carry_drop_kind_i.gc) begin
      gc_dropped_q <= 1'b1;
    end
  end

  assign carry_idle_o[0] = (carry_host_q[0] == '0);
  assign carry_idle_o[1] = (carry_host_q[1] == '0);

  `AQF_ASSERT(durable_ring_room, !(push_i && !room_o), clk_i, rst_ni)
  `AQF_ASSERT(durable_one_mark, !(mark_i && wait_i), clk_i, rst_ni)
  `AQF_ASSERT(durable_wait_under, wait_done_i |-> ((wait_q != '0) || wait_i), clk_i, rst_ni)
  `AQF_ASSERT(durable_wait_over, wait_i |-> (wait_q < WaitWidth'(RingDepth)), clk_i, rst_ni)

endmodule
