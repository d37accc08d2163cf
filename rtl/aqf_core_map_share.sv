// Owned-handle shares of the /C map engine. We count the handles held by
// segment loads and by write-backs apart, so that write-back handles, which
// stay in the map stream until their program passes, never take the handles
// that a host read's segment load needs. A load holds its handle from the
// NAND read until the engine releases it, and a write-back holds its handle
// until the allocator releases it after the program passes.

`include "aqf_assert.svh"

module aqf_core_map_share
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Handle movements
    input logic load_take_i,
    input logic load_release_i,
    input logic wb_take_i,
    input logic wb_release_i,

    // The write-back share has room for one more
    output logic wb_ok_o
);

  // Every segment line that is loading holds at most one handle
  localparam int unsigned LoadShare = SegmentSets * SegmentWays;
  // Four page contexts of four segments, then the map stream's programs,
  // filling and two queued per die, as for GC data
  localparam int unsigned WbShare = 16 + (2 * Dies + 1) * UnitsPerProgram;
  localparam int unsigned ShareWidth = $clog2(WbShare + 1);

  typedef logic [ShareWidth-1:0] share_count_t;

  share_count_t load_held_q;
  share_count_t wb_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_held_q <= '0;
      wb_held_q   <= '0;
    end else begin
      load_held_q <= load_held_q + share_count_t'(load_take_i) - share_count_t'(load_release_i);
      wb_held_q   <= wb_held_q + share_count_t'(wb_take_i) - share_count_t'(wb_release_i);
    end
  end

  assign wb_ok_o = (wb_held_q < share_count_t'(WbShare));

  `AQF_ASSERT_INIT(map_share_width, LoadShare <= WbShare)
  `AQF_ASSERT(map_share_load, load_held_q <= share_count_t'(LoadShare), clk_i, rst_ni)
  `AQF_ASSERT(map_share_wb, wb_held_q <= share_count_t'(WbShare), clk_i, rst_ni)
  `AQF_ASSERT(map_share_load_under, load_release_i |-> (load_held_q != '0) || load_take_i,
              clk_i, rst_ni)
  `AQF_ASSERT(map_share_wb_under, wb_release_i |-> (wb_held_q != '0) || wb_take_i, clk_i,
              rst_ni)

endmodule
