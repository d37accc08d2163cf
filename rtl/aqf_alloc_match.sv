// Pending lookup compare of one channel slice. The PUA is compared with the
// slice's headers in one stage, and a hit gives the slot and the beat of the
// unit in it.

`include "aqf_assert.svh"

module aqf_alloc_match
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic        live_i  [PoolSlots],
    // Planes taken over and drained no longer hit
    input plane_mask_t hidden_i[PoolSlots],
    // Only the placement fields of a header are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_hdr_t   hdr_i   [PoolSlots],
    /* verilator lint_on UNUSEDSIGNAL */
    input pua_t        pua_i,

    output logic          hit_o,
    output pool_slot_t    slot_o,
    output program_unit_t beat_o
);

  always_comb begin
    hit_o  = 1'b0;
    slot_o = '0;
    beat_o = '0;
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
      hdr    = hdr_i[k];
      offset = pua_i.page - hdr.page;
      good   = plane_count(hdr.planes);
      rank   = '0;
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        if (plane < int'(pua_i.plane)) begin
          rank = rank + 3'(hdr.planes[plane]);
        end
      end
      case (offset[1:0])
        2'd1:    group = 4'(good) + 4'(rank);
        2'd2:    group = {good, 1'b0} + 4'(rank);
        default: group = 4'(rank);
      endcase
      index = program_unit_t'({group, pua_i.unit});
      hit = live_i[k] && (hdr.die == die_in_channel(pua_i.die)) &&
          (hdr.superblock == pua_i.superblock) && hdr.planes[pua_i.plane] && !hidden_i[k][
          pua_i.plane] && (hdr.summary ? (offset == '0) : (offset < page_t'(PagesPerWordline)));
      if (hit) begin
        hit_o  = 1'b1;
        slot_o = slot_o | pool_slot_t'(k);
        beat_o = beat_o | index;
      end
    end
  end

endmodule
