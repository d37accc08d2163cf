// Plane-mask clear of the write allocator after a program fail. A program
// that the stream is filling on the failed die keeps the planes it started
// with, so it is padded and the clear waits for it to fill, then holds the stream while it
// reads the cleared blocks' summary handles in cycles that placement leaves
// free, and clears the mask bits last. The hold lasts one cycle longer so
// that the registered die search sees the new mask. With the handles it gives
// the first page past the word lines placed on the failed die, since the scrub
// must walk no summary entry beyond them.

`include "aqf_assert.svh"

module aqf_alloc_clear
  import aqf_pkg::*;
#(
    localparam int unsigned HandleIndexWidth = index_width(SummaryHandles)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        clear_valid_i,
    output logic        clear_ready_o,
    input  stream_t     clear_stream_i,
    input  superblock_t clear_superblock_i,
    input  die_t        clear_die_i,
    input  plane_mask_t clear_planes_i,
    output logic        clear_table_ok_o,
    output handle_t     clear_handles_o   [Planes][SummaryHandles],
    output page_t       clear_extent_o,

    // Stream cursors
    input logic        open_i         [Streams],
    input superblock_t superblock_i   [Streams],
    input logic        filling_i      [Streams],
    input die_t        die_i          [Streams],
    input logic        last_wordline_i[Streams],
    input page_t       base_page_i    [Streams],
    input logic        summary_i      [Streams],

    // Summary handle table, shared with placement
    input logic    fire_i,
    input logic    table_busy_i,
    input handle_t table_rd_data_i,

    output logic                               read_o,
    output logic                               apply_o,
    output logic        [         Streams-1:0] hold_o,
    output logic        [         Streams-1:0] pad_o,
    output stream_t                            stream_o,
    output die_t                               die_o,
    output plane_mask_t                        planes_o,
    output plane_t                             plane_o,
    output logic        [HandleIndexWidth-1:0] index_o,
    output logic                               busy_o
);

  typedef enum logic [2:0] {
    ClearIdle,
    ClearWait,
    ClearRead,
    ClearApply,
    ClearSettle
  } clear_phase_e;

  typedef struct packed {
    stream_t     stream;
    superblock_t superblock;
    die_t        die;
    plane_mask_t planes;
  } clear_t;

  clear_phase_e                        clear_phase_q;
  clear_t                              clear_q;
  plane_t                              clear_plane_q;
  logic         [HandleIndexWidth-1:0] clear_index_q;
  logic                                clear_rd_valid_q;
  plane_t                              clear_rd_plane_q;
  logic         [HandleIndexWidth-1:0] clear_rd_index_q;
  logic                                clear_index_last;
  logic                                clear_open;
  logic                                clear_busy_die;
  logic                                clear_read;
  logic                                clear_last;
  logic         [         Streams-1:0] clear_hold;
  logic                                clear_ok_q;
  logic                                die_placed;
  page_t                               clear_extent_q;
  logic                                clear_apply;
  handle_t                             clear_handles_q  [Planes][SummaryHandles];

  assign clear_open = open_i[clear_q.stream] &&
                      (superblock_i[clear_q.stream] == clear_q.superblock);
  assign clear_busy_die = filling_i[clear_q.stream] && (die_i[clear_q.stream] == clear_q.die);
  // Plane and handle index count separately, because the index field is at
  // least one bit wide even with a single summary handle
  assign clear_index_last = (clear_index_q == HandleIndexWidth'(SummaryHandles - 1));
  assign clear_read = (clear_phase_q == ClearRead) && !fire_i && !table_busy_i;
  assign clear_last = clear_read && clear_index_last && (clear_plane_q == plane_t'(Planes - 1));
  // The last handle read lands one cycle after it is issued, so the apply
  // waits for it
  assign clear_apply = (clear_phase_q == ClearApply) && !clear_rd_valid_q;
  assign clear_ready_o = clear_apply;
  assign clear_table_ok_o = clear_ok_q;
  assign clear_extent_o   = clear_extent_q;

  // The cursor visits dies in ascending order on each word line, and a die on
  // the last word line gets its summary program before the cursor moves on
  assign die_placed = (clear_q.die < die_i[clear_q.stream]) ||
                      ((clear_q.die == die_i[clear_q.stream]) && summary_i[clear_q.stream]);
  assign clear_handles_o = clear_handles_q;

  // A program filling on the failed die is padded as it stands, and the
  // takeover re-issues its units on the failed planes
  always_comb begin
    pad_o = '0;
    if ((clear_phase_q == ClearWait) && clear_open && clear_busy_die) begin
      pad_o[clear_q.stream] = 1'b1;
    end
  end

  always_comb begin
    clear_hold = '0;
    if ((clear_phase_q == ClearRead) || (clear_phase_q == ClearApply) ||
        (clear_phase_q == ClearSettle)) begin
      clear_hold[clear_q.stream] = 1'b1;
    end else if ((clear_phase_q == ClearWait) && (die_i[clear_q.stream] == clear_q.die) &&
                 !filling_i[clear_q.stream]) begin
      clear_hold[clear_q.stream] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_phase_q    <= ClearIdle;
      clear_q          <= '0;
      clear_plane_q    <= '0;
      clear_index_q    <= '0;
      clear_rd_valid_q <= 1'b0;
      clear_rd_plane_q <= '0;
      clear_rd_index_q <= '0;
      clear_ok_q       <= 1'b0;
      clear_extent_q   <= '0;
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        for (int unsigned index = 0; index < SummaryHandles; index++) begin
          clear_handles_q[plane][index] <= '0;
        end
      end
    end else begin
      clear_rd_valid_q <= clear_read;
      clear_rd_plane_q <= clear_plane_q;
      clear_rd_index_q <= clear_index_q;
      if (clear_rd_valid_q) begin
        clear_handles_q[clear_rd_plane_q][clear_rd_index_q] <= table_rd_data_i;
      end
      case (clear_phase_q)
        ClearIdle: begin
          if (clear_valid_i) begin
            clear_phase_q <= ClearWait;
            clear_q <= '{
                stream: clear_stream_i,
                superblock: clear_superblock_i,
                die: clear_die_i,
                planes: clear_planes_i
            };
            clear_plane_q <= '0;
            clear_index_q <= '0;
          end
        end
        ClearWait: begin
          if (!clear_open) begin
            clear_ok_q    <= 1'b0;
            clear_phase_q <= ClearApply;
          end else if (!clear_busy_die) begin
            // The table is stale once the die's summary program was placed
            clear_ok_q <= !(last_wordline_i[clear_q.stream] &&
                            (die_i[clear_q.stream] > clear_q.die));
            clear_extent_q <= base_page_i[clear_q.stream] +
                              (die_placed ? page_t'(PagesPerWordline) : page_t'(0));
            clear_phase_q <= ClearRead;
          end
        end
        ClearRead: begin
          if (clear_read) begin
            if (clear_index_last) begin
              clear_index_q <= '0;
              clear_plane_q <= clear_plane_q + 1'b1;
            end else begin
              clear_index_q <= clear_index_q + 1'b1;
            end
          end
          if (clear_last) begin
            clear_phase_q <= ClearApply;
          end
        end
        ClearApply: begin
          if (clear_apply) begin
            clear_phase_q <= ClearSettle;
          end
        end
        default: begin
          clear_phase_q <= ClearIdle;
        end
      endcase
    end
  end

  assign read_o   = clear_read;
  assign apply_o  = clear_apply && clear_open;
  assign hold_o   = clear_hold;
  assign stream_o = clear_q.stream;
  assign die_o    = clear_q.die;
  assign planes_o = clear_q.planes;
  assign plane_o  = clear_plane_q;
  assign index_o  = clear_index_q;
  assign busy_o   = (clear_phase_q != ClearIdle);

  `AQF_ASSERT_KNOWN(clear_ready_known, clear_ready_o, clk_i, rst_ni)

endmodule
