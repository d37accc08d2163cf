// Buffer command merge and response routing of the core. Every producer's
// commands join one ordered stream round robin, each producer keeping its
// own order, and the answers go back by op and owner. Copies are decided
// only in the allocator, which orders each release behind the copies
// decided before it, and the other producers release only handles that no
// copy can name (the /C map engine's segment loads), so the merge keeps the
// release rule.

`include "aqf_assert.svh"

module aqf_core_bufcmd
  import aqf_pkg::*;
#(
    parameter int unsigned Ports = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Producers
    input  logic     [Ports-1:0] cmd_valid_i,
    output logic     [Ports-1:0] cmd_ready_o,
    input  buf_cmd_t             cmd_i      [Ports],

    // Buffer command stream
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,

    // Buffer responses, already gated while the ports are closed
    input  logic     buf_rsp_valid_i,
    output logic     buf_rsp_ready_o,
    // Only the op and the owner are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  buf_rsp_t buf_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Copy and zero completions
    output logic done_valid_o,
    input  logic done_ready_i,
    // Read data of the GC engine and of the map engine
    output logic gc_rsp_valid_o,
    input  logic gc_rsp_ready_i,
    output logic map_rsp_valid_o,
    input  logic map_rsp_ready_i
);

  logic       read_rsp;
  buf_owner_e rsp_owner;

  aqf_rr_arb #(
      .T     (buf_cmd_t),
      .Inputs(Ports)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(buf_cmd_valid_o),
      .out_ready_i(buf_cmd_ready_i),
      .out_data_o (buf_cmd_o),
      // The source of a command is not needed downstream
      /* verilator lint_off PINCONNECTEMPTY */
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Responses by op, then by the owner in the read context
  assign rsp_owner = buf_owner_e'(buf_rsp_i.ctx[BufCtxWidth-1-:2]);
  assign read_rsp = buf_rsp_valid_i && (buf_rsp_i.op == BufRead);

  assign done_valid_o = buf_rsp_valid_i && ((buf_rsp_i.op == BufCopy) ||
                                            (buf_rsp_i.op == BufZero));
  assign gc_rsp_valid_o = read_rsp && (rsp_owner == BufOwnerGc);
  assign map_rsp_valid_o = read_rsp && (rsp_owner == BufOwnerMap);

  always_comb begin
    buf_rsp_ready_o = 1'b1;
    if (done_valid_o) begin
      buf_rsp_ready_o = done_ready_i;
    end else if (gc_rsp_valid_o) begin
      buf_rsp_ready_o = gc_rsp_ready_i;
    end else if (map_rsp_valid_o) begin
      buf_rsp_ready_o = map_rsp_ready_i;
    end
  end

  `AQF_ASSERT_KNOWN(bufcmd_valid_known, buf_cmd_valid_o, clk_i, rst_ni)
  // Read answers carry an owner that asked for them
  `AQF_ASSERT(bufcmd_read_owner, read_rsp |-> (gc_rsp_valid_o || map_rsp_valid_o), clk_i, rst_ni)

endmodule
