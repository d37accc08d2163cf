// Unit placed by the picked stream, as it passes to the second placement
// stage. A summary or pad beat takes precedence over the stream's units, and
// the GC stream places re-issued units ahead of relocated ones.

`include "aqf_assert.svh"

module aqf_alloc_item
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input stream_t       stream_i,
    input logic          summary_i,
    input logic          pad_i,
    input pending_slot_t slot_i,
    input program_unit_t index_i,
    input pua_t          pua_i,
    input logic          full_i,
    input handle_t       pad_handle_i,

    // Units of the sources
    // The cold bit only picks the stream
    /* verilator lint_off UNUSEDSIGNAL */
    input host_unit_t    host_unit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          reunit_valid_i,
    // A re-issued unit has no relocation slot
    /* verilator lint_off UNUSEDSIGNAL */
    input gc_unit_t      reunit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          reunit_owned_i,
    input carry_t        reunit_carry_i,
    input gc_unit_t      gc_unit_i,
    input pending_unit_t map_unit_i,

    output item_e kind_o,
    output item_t item_o
);

  always_comb begin
    if (summary_i) begin
      kind_o = ItemSummary;
    end else if (pad_i) begin
      kind_o = ItemPad;
    end else if ((stream_i == stream_t'(StreamGc)) && reunit_valid_i) begin
      kind_o = ItemReissue;
    end else if (stream_i == stream_t'(StreamGc)) begin
      kind_o = ItemGc;
    end else if (stream_i == stream_t'(StreamMap)) begin
      kind_o = ItemMap;
    end else begin
      kind_o = ItemHost;
    end
  end

  always_comb begin
    item_o = '0;
    item_o.kind = kind_o;
    item_o.stream = stream_i;
    item_o.slot = slot_i;
    item_o.index = index_i;
    item_o.pua = pua_i;
    item_o.full = full_i;
    item_o.summary_handle = (32'(pua_i.unit) < SummaryHandles);
    item_o.lpn = PadLpn;
    item_o.seq = PadSeq;
    item_o.handle = pad_handle_i;
    case (kind_o)
      ItemHost: begin
        item_o.lpn    = host_lpn_t'(host_unit_i.lpn);
        item_o.seq    = host_unit_i.seq;
        item_o.handle = host_unit_i.handle;
        item_o.ctx    = map_ctx_t'({host_unit_i.tag, host_unit_i.index});
      end
      ItemReissue: begin
        item_o.lpn    = host_lpn_t'(reunit_i.lpn);
        item_o.seq    = reunit_i.seq;
        item_o.handle = reunit_i.handle;
        item_o.victim = reunit_i.victim;
        item_o.owned  = reunit_owned_i;
        item_o.carry  = reunit_carry_i;
      end
      ItemGc: begin
        item_o.lpn    = host_lpn_t'(gc_unit_i.lpn);
        item_o.seq    = gc_unit_i.seq;
        item_o.handle = gc_unit_i.handle;
        item_o.ctx    = map_ctx_t'(gc_unit_i.slot);
        item_o.victim = gc_unit_i.victim;
        item_o.owned  = 1'b1;
      end
      ItemMap: begin
        item_o.lpn    = map_unit_i.lpn;
        item_o.seq    = map_unit_i.seq;
        item_o.handle = map_unit_i.handle;
      end
      default: ;
    endcase
  end

endmodule
