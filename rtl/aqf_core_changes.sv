// Map changes and /C directory changes into the block manager's one change
// port. The two streams move the counts of disjoint superblocks, data and
// map, so their order does not matter, and they take turns while both wait
// so that a steady stream of map changes cannot hold a map victim's count
// above zero.

`include "aqf_assert.svh"

module aqf_core_changes
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        map_valid_i,
    output logic        map_ready_o,
    input  map_change_t map_i,

    input  logic        dir_valid_i,
    output logic        dir_ready_o,
    input  map_change_t dir_i,

    output logic        out_valid_o,
    input  logic        out_ready_i,
    output map_change_t out_o
);

  logic dir_turn_q;
  logic pick_dir;

  assign pick_dir    = dir_valid_i && (!map_valid_i || dir_turn_q);
  assign out_valid_o = map_valid_i || dir_valid_i;
  assign out_o       = pick_dir ? dir_i : map_i;
  assign map_ready_o = out_ready_i && !pick_dir;
  assign dir_ready_o = out_ready_i && pick_dir;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_turn_q <= 1'b0;
    end else if (out_valid_o && out_ready_i && map_valid_i && dir_valid_i) begin
      dir_turn_q <= !pick_dir;
    end
  end

  `AQF_ASSERT(core_changes_one_taken, !(map_ready_o && dir_ready_o), clk_i, rst_ni)

endmodule
