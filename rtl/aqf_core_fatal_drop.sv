// Host write units that cannot be placed after a fatal AXI error. When the
// allocator reports that a unit's stream has no superblock and none is free,
// we take the unit from the intake instead of the allocator, release its
// handle and answer it as a failed map update, so its command completes with
// internal error. The answers share the intake's write response port with the
// map engine, which goes first.

`include "aqf_assert.svh"

module aqf_core_fatal_drop
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [Streams-1:0] drop_i,

    // Write units from the intake and to the allocator
    input  logic       unit_valid_i,
    output logic       unit_ready_o,
    // The sequence number of a dropped unit is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_unit_t unit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       alloc_valid_o,
    input  logic       alloc_ready_i,

    // Handle release
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,

    // Write responses of the map engine and to the intake
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    input  map_rsp_t map_rsp_i,
    output logic     wr_rsp_valid_o,
    input  logic     wr_rsp_ready_i,
    output map_rsp_t wr_rsp_o
);

  localparam logic [Streams-1:0] HostStreams = (Streams'(1) << StreamHot) |
                                               (Streams'(1) << StreamCold);

  logic     drop;
  logic     take;
  logic     release_valid_q;
  handle_t  release_handle_q;
  logic     rsp_valid_q;
  map_rsp_t rsp_q;
  logic     rsp_ready;
  map_rsp_t drop_rsp;

  // Unit pick
  assign drop          = drop_i[unit_i.cold ? StreamCold : StreamHot];
  assign take          = unit_valid_i && drop && (!release_valid_q || buf_cmd_ready_i) &&
                         (!rsp_valid_q || rsp_ready);
  assign alloc_valid_o = unit_valid_i && !drop;
  assign unit_ready_o  = drop ? take : alloc_ready_i;

  // Release and answer of a dropped unit
  always_comb begin
    drop_rsp        = '0;
    drop_rsp.ctx    = map_ctx_t'({unit_i.tag, unit_i.index});
    drop_rsp.lpn    = unit_i.lpn;
    drop_rsp.failed = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q  <= 1'b0;
      release_handle_q <= '0;
      rsp_valid_q      <= 1'b0;
      rsp_q            <= '0;
    end else begin
      if (take) begin
        release_valid_q  <= 1'b1;
        release_handle_q <= unit_i.handle;
      end else if (buf_cmd_ready_i) begin
        release_valid_q <= 1'b0;
      end
      if (take) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= drop_rsp;
      end else if (rsp_ready) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    buf_cmd_o        = '0;
    buf_cmd_o.op     = BufRelease;
    buf_cmd_o.handle = release_handle_q;
  end
  assign buf_cmd_valid_o = release_valid_q;

  // Write responses, the map engine first
  assign rsp_ready       = wr_rsp_ready_i && !map_rsp_valid_i;
  assign map_rsp_ready_o = wr_rsp_ready_i;
  assign wr_rsp_valid_o  = map_rsp_valid_i || rsp_valid_q;
  assign wr_rsp_o        = map_rsp_valid_i ? map_rsp_i : rsp_q;

  `AQF_ASSERT_HANDSHAKE(fatal_drop_release, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(fatal_drop_rsp, rsp_valid_q, rsp_ready, rsp_q, clk_i, rst_ni)
  `AQF_ASSERT(fatal_drop_host_only, (drop_i & ~HostStreams) == '0, clk_i, rst_ni)
  `AQF_ASSERT(fatal_drop_one_way, !(take && alloc_ready_i), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(fatal_drop_valid_known, {buf_cmd_valid_o, wr_rsp_valid_o, unit_ready_o}, clk_i,
                    rst_ni)

endmodule
