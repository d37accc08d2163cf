// Pending lookup of the read router. The first stage holds the request and
// the second compares its PUA with every slot header of its channel, so a
// hit is known two cycles after acceptance. A hit queues a copy at the
// channel's unit store.

`include "aqf_assert.svh"

module aqf_alloc_lookup
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic            pend_lookup_valid_i,
    output logic            pend_lookup_ready_o,
    input  pending_lookup_t pend_lookup_i,
    output logic            pend_result_valid_o,
    input  logic            pend_result_ready_i,
    output pending_result_t pend_result_o,

    // Slot headers
    input logic        live_i  [Channels][PoolSlots],
    // Planes taken over and drained no longer hit
    input plane_mask_t hidden_i[Channels][PoolSlots],
    // Only the placement fields of a header are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_hdr_t   hdr_i   [Channels][PoolSlots],
    /* verilator lint_on UNUSEDSIGNAL */

    // Copies to the channel stores
    output logic      [Channels-1:0] copy_valid_o,
    input  logic      [Channels-1:0] copy_room_i,
    output copy_job_t                copy_o
);

  logic            look_valid_q;
  pending_lookup_t look_q;
  logic            result_valid_q;
  pending_result_t result_q;
  logic            look_advance;
  channel_t        look_channel;
  logic            match_any;
  copy_job_t       match;

  assign look_channel = die_channel(look_q.pua.die);
  assign look_advance = look_valid_q && (!result_valid_q || pend_result_ready_i) &&
                        copy_room_i[look_channel];
  assign pend_lookup_ready_o = enable_i && (!look_valid_q || look_advance);

  // Compare with the channel's headers
  always_comb begin
    pua_t look_pua;
    look_pua  = look_q.pua;
    match_any = 1'b0;
    match     = '0;
    for (int unsigned k = 0; k < PoolSlots; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      slot_hdr_t           hdr;
      /* verilator lint_on UNUSEDSIGNAL */
      page_t               offset;
      logic          [2:0] rank;
      logic          [2:0] good;
      logic          [3:0] group;
      program_unit_t       index;
      logic                hit;
      hdr    = hdr_i[look_channel][k];
      offset = look_pua.page - hdr.page;
      good   = plane_count(hdr.planes);
      rank   = '0;
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        if (plane < int'(look_pua.plane)) begin
          rank = rank + 3'(hdr.planes[plane]);
        end
      end
      case (offset[1:0])
        2'd1:    group = 4'(good) + 4'(rank);
        2'd2:    group = {good, 1'b0} + 4'(rank);
        default: group = 4'(rank);
      endcase
      index = program_unit_t'({group, look_pua.unit});
      hit = live_i[look_channel][k] && (hdr.die == die_in_channel(look_pua.die)) &&
          (hdr.superblock == look_pua.superblock) && hdr.planes[look_pua.plane] &&
          !hidden_i[look_channel][k][look_pua.plane] &&
          (hdr.summary ? (offset == '0) : (offset < page_t'(PagesPerWordline)));
      if (hit) begin
        match_any  = 1'b1;
        match.slot = match.slot | pool_slot_t'(k);
        match.beat = match.beat | index;
      end
    end
    match.dest = look_q.dest;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q   <= 1'b0;
      look_q         <= '0;
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      if (pend_lookup_valid_i && pend_lookup_ready_o) begin
        look_valid_q <= 1'b1;
        look_q       <= pend_lookup_i;
      end else if (look_advance) begin
        look_valid_q <= 1'b0;
      end
      if (look_advance) begin
        result_valid_q <= 1'b1;
        result_q       <= '{hit: match_any, pua: look_q.pua, dest: look_q.dest};
      end else if (pend_result_ready_i) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  assign pend_result_valid_o = result_valid_q;
  assign pend_result_o       = result_q;

  always_comb begin
    copy_valid_o = '0;
    copy_valid_o[look_channel] = look_advance && match_any;
  end
  assign copy_o = match;

  `AQF_ASSERT_HANDSHAKE(lookup_result, pend_result_valid_o, pend_result_ready_i, pend_result_o,
                        clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(lookup_result_valid_known, pend_result_valid_o, clk_i, rst_ni)

endmodule
