// Splits queued commands into map requests, one unit a cycle

`include "aqf_assert.svh"

module aqf_intake_split
  import aqf_pkg::*;
#(
    parameter map_op_e    Op       = MapLookup,
    parameter map_entry_t NewEntry = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue head
    input  logic    cmd_valid_i,
    output logic    cmd_pop_o,
    input  tag_t    cmd_tag_i,
    input  lpn_t    cmd_first_i,
    input  length_t cmd_length_i,

    // Map requests
    output logic     map_valid_o,
    input  logic     map_ready_i,
    output map_req_t map_o
);

  unit_index_t index_q;
  lpn_t        lpn_q;
  lpn_t        lpn;
  logic        last_unit;

  // The first unit takes the queue head directly, so a new command costs no
  // cycle here.
  assign lpn             = (index_q == '0) ? cmd_first_i : lpn_q;
  assign last_unit       = (length_t'(index_q) == cmd_length_i - 1'b1);

  assign map_valid_o     = cmd_valid_i;
  assign map_o.op        = Op;
  assign map_o.lpn       = lpn;
  assign map_o.new_entry = NewEntry;
  assign map_o.expected  = '0;
  assign map_o.ctx       = MapCtxWidth'({cmd_tag_i, index_q});
  assign cmd_pop_o       = map_valid_o && map_ready_i && last_unit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      lpn_q   <= '0;
    end else if (map_valid_o && map_ready_i) begin
      index_q <= last_unit ? '0 : index_q + 1'b1;
      lpn_q   <= lpn + 1'b1;
    end
  end

  `AQF_ASSERT_HANDSHAKE(split_map, map_valid_o, map_ready_i, map_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(split_map_valid_known, map_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(
      split_length,
      !cmd_valid_i || ((cmd_length_i != '0) && (cmd_length_i <= length_t'(MaxCommandUnits))),
      clk_i, rst_ni)

endmodule
