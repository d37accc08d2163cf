// Per-tag command fields of one group of tags. The first LPN, the length,
// the read status, its worst unit and where that unit was read are kept here
// in flops, written at insertion and by read completions, and read through
// 64-entry muxes by the dispatch picks and the completion pick of this group.

`include "aqf_assert.svh"

module aqf_intake_bank
  import aqf_pkg::*;
#(
    parameter int unsigned Group = 0,
    parameter int unsigned GroupTags = 64,
    parameter int unsigned Readers = 3,
    localparam int unsigned IndexWidth = $clog2(GroupTags),
    localparam int unsigned GroupWidth = TagWidth - IndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Command at insertion
    input logic      ins_valid_i,
    input logic      ins_abort_i,
    input tag_t      ins_tag_i,
    input host_lpn_t ins_lpn_i,
    input length_t   ins_length_i,

    // Read unit results
    input logic         read_done_valid_i,
    input tag_t         read_done_tag_i,
    input unit_index_t  read_done_index_i,
    input unit_status_e read_done_status_i,
    input read_place_t  read_done_place_i,

    // Map updates that failed, write then trim, and flushes over a lost unit
    input logic        [2:0] map_failed_valid_i,
    input tag_t              map_failed_tag_i  [3],
    input unit_index_t       map_failed_index_i[3],

    // Dispatch picks
    input  logic      [IndexWidth-1:0] pick_index_i [Readers],
    output host_lpn_t                  pick_lpn_o   [Readers],
    output length_t                    pick_length_o[Readers],

    // Completion pick
    input  logic        [IndexWidth-1:0] cpl_index_i,
    output host_lpn_t                    cpl_lpn_o,
    output cpl_status_e                  cpl_status_o,
    output unit_index_t                  cpl_worst_o,
    output read_place_t                  cpl_place_o
);

  typedef logic [IndexWidth-1:0] index_t;

  host_lpn_t   lpn_q      [GroupTags];
  length_t     length_q   [GroupTags];
  cpl_status_e status_q   [GroupTags];
  unit_index_t worst_q    [GroupTags];
  read_place_t place_q    [GroupTags];

  logic        ins_here;
  index_t      ins_index;
  logic        read_here;
  index_t      read_index;

  assign ins_here = ins_valid_i && (ins_tag_i[TagWidth-1-:GroupWidth] == GroupWidth'(Group));
  assign ins_index = ins_tag_i[IndexWidth-1:0];
  assign read_here  = read_done_valid_i &&
      (read_done_tag_i[TagWidth-1-:GroupWidth] == GroupWidth'(Group));
  assign read_index = read_done_tag_i[IndexWidth-1:0];

  // Command fields
  always_ff @(posedge clk_i) begin
    if (ins_here) begin
      lpn_q[ins_index]    <= ins_lpn_i;
      length_q[ins_index] <= ins_length_i;
    end
  end

  // Worst status, internal error above uncorrectable above unmapped, and
  // the lowest unit within a status. A read, a write and a trim have
  // different tags, so the three results of a cycle never meet on one tag.
  function automatic cpl_status_e unit_to_cpl(unit_status_e status);
    case (status)
      UnitInternalError: return CplInternalError;
      UnitUncorrectable: return CplUncorrectable;
      UnitUnmapped:      return CplUnmapped;
      default:           return CplOk;
    endcase
  endfunction

  function automatic logic [1:0] rank(cpl_status_e status);
    case (status)
      CplInternalError: return 2'd3;
      CplUncorrectable: return 2'd2;
      CplUnmapped:      return 2'd1;
      default:          return 2'd0;
    endcase
  endfunction

  function automatic logic worse(cpl_status_e status, unit_index_t index, cpl_status_e held,
                                 unit_index_t held_worst);
    return (status != CplOk) && (held != CplAborted) &&
        ((rank(status) > rank(held)) || ((status == held) && (index < held_worst)));
  endfunction

  typedef struct packed {
    logic        valid;
    index_t      index;
    cpl_status_e status;
    unit_index_t unit;
  } result_t;

  result_t result[4];

  always_comb begin
    result[0] = '{
        valid: read_here,
        index: read_index,
        status: unit_to_cpl(read_done_status_i),
        unit: read_done_index_i
    };
    for (int unsigned e = 0; e < 3; e++) begin
      result[e+1] = '{
          valid:
          map_failed_valid_i[e]
          && (
          map_failed_tag_i[e][TagWidth-1-:GroupWidth] == GroupWidth'(Group)
          ),
          index: map_failed_tag_i[e][IndexWidth-1:0],
          status: CplInternalError,
          unit: map_failed_index_i[e]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < GroupTags; i++) begin
        status_q[i] <= CplOk;
        worst_q[i]  <= '0;
        place_q[i]  <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < 4; e++) begin
        if (result[e].valid && worse(
                result[e].status,
                result[e].unit,
                status_q[result[e].index],
                worst_q[result[e].index]
            )) begin
          status_q[result[e].index] <= result[e].status;
          worst_q[result[e].index]  <= result[e].unit;
          place_q[result[e].index]  <= (e == 0) ? read_done_place_i : '0;
        end
      end

      if (ins_here) begin
        status_q[ins_index] <= ins_abort_i ? CplAborted : CplOk;
        worst_q[ins_index]  <= '0;
      end
    end
  end

  // Reads
  for (genvar r = 0; r < Readers; r++) begin : g_reader
    assign pick_lpn_o[r]    = lpn_q[pick_index_i[r]];
    assign pick_length_o[r] = length_q[pick_index_i[r]];
  end

  assign cpl_lpn_o    = lpn_q[cpl_index_i];
  assign cpl_status_o = status_q[cpl_index_i];
  assign cpl_worst_o  = worst_q[cpl_index_i];
  assign cpl_place_o  = place_q[cpl_index_i];

  // A command is inserted only into an idle tag, so a read result never
  // meets the insert of its own tag.
  `AQF_ASSERT(bank_read_not_insert, !(read_here && ins_here && (read_index == ins_index)), clk_i,
              rst_ni)
  `AQF_ASSERT_INIT(bank_group_range,
                   (Group < (1 << GroupWidth)) && (GroupTags * (1 << GroupWidth) == Tags))

endmodule
