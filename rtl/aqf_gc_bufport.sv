// GC's buffer port. Releases of the slots go first, then the commands of the
// victim, scrub and map walkers, through a two-entry output queue. Read
// data goes back to the walker named by the tag bits of its context.

`include "aqf_assert.svh"

module aqf_gc_bufport
  import aqf_pkg::*;
  import aqf_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     release_valid_i,
    output logic     release_ready_o,
    input  handle_t  release_handle_i,
    input  logic     walk_valid_i,
    output logic     walk_ready_o,
    input  buf_cmd_t walk_cmd_i,
    input  logic     scrub_valid_i,
    output logic     scrub_ready_o,
    input  buf_cmd_t scrub_cmd_i,
    input  logic     map_valid_i,
    output logic     map_ready_o,
    input  buf_cmd_t map_cmd_i,

    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    input  logic     buf_rsp_valid_i,
    // Only the operation and context of a response are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  buf_rsp_t buf_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic walk_rsp_valid_o,
    output logic scrub_rsp_valid_o,
    output logic map_rsp_valid_o
);

  localparam int unsigned OutDepth = 2;

  logic     push_ready;
  logic     push;
  buf_cmd_t push_cmd;
  logic     read_valid;

  assign release_ready_o = push_ready;
  assign walk_ready_o    = push_ready && !release_valid_i;
  assign scrub_ready_o   = push_ready && !release_valid_i && !walk_valid_i;
  assign map_ready_o     = push_ready && !release_valid_i && !walk_valid_i && !scrub_valid_i;
  assign push            = release_valid_i || walk_valid_i || scrub_valid_i || map_valid_i;

  always_comb begin
    push_cmd = walk_valid_i ? walk_cmd_i : (scrub_valid_i ? scrub_cmd_i : map_cmd_i);
    if (release_valid_i) begin
      push_cmd        = '0;
      push_cmd.op     = BufRelease;
      push_cmd.handle = release_handle_i;
    end
  end

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_cmd),
      .out_valid_o(buf_cmd_valid_o),
      .out_ready_i(buf_cmd_ready_i),
      .out_data_o (buf_cmd_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The core holds read responses ready, so room for them is reserved when
  // the read is issued.
  assign read_valid        = buf_rsp_valid_i && (buf_rsp_i.op == BufRead) &&
                             (buf_rsp_i.ctx[BufCtxWidth-1-:2] == BufOwnerGc);
  assign walk_rsp_valid_o  = read_valid && !buf_rsp_i.ctx[BufCtxMapBit] &&
                             (buf_rsp_i.ctx[0] == WalkTagVictim);
  assign scrub_rsp_valid_o = read_valid && !buf_rsp_i.ctx[BufCtxMapBit] &&
                             (buf_rsp_i.ctx[0] == WalkTagScrub);
  assign map_rsp_valid_o = read_valid && buf_rsp_i.ctx[BufCtxMapBit];

  `AQF_ASSERT(gc_bufport_one_reader, $onehot0({walk_rsp_valid_o, scrub_rsp_valid_o, map_rsp_valid_o
                                                }), clk_i, rst_ni)

endmodule
