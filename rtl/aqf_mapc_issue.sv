// Command issue of the map engine /C. Segment loads and write-back pages
// share the die request port, and load reads and releases share the buffer
// command port with the write-back copies. Both are round-robin, and the
// buffer side leaves through a two-entry queue.

`include "aqf_assert.svh"

module aqf_mapc_issue
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
#(
    parameter int unsigned DieSources = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Die requests of the loads and of the write-back
    input  logic     [DieSources-1:0] die_in_valid_i,
    output logic     [DieSources-1:0] die_in_ready_o,
    input  die_req_t                  die_in_i       [DieSources],
    output logic                      die_req_valid_o,
    input  logic                      die_req_ready_i,
    output die_req_t                  die_req_o,

    // Buffer commands of the loads and the copies
    input  logic     load_cmd_valid_i,
    output logic     load_cmd_ready_o,
    input  buf_cmd_t load_cmd_i,
    input  logic     copy_cmd_valid_i,
    output logic     copy_cmd_ready_o,
    input  buf_cmd_t copy_cmd_i,
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    output logic     copy_last_out_o
);

  localparam int unsigned BufSources = 2;
  localparam int unsigned BufSourceLoad = 0;
  localparam int unsigned BufSourceCopy = 1;

  logic     [BufSources-1:0] buf_in_valid;
  logic     [BufSources-1:0] buf_in_ready;
  buf_cmd_t                  buf_in        [BufSources];
  logic                      buf_arb_valid;
  logic                      buf_arb_ready;
  buf_cmd_t                  buf_arb_out;

  // Die requests
  aqf_rr_arb #(
      .T     (die_req_t),
      .Inputs(DieSources)
  ) u_die_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (die_in_valid_i),
      .in_ready_o (die_in_ready_o),
      .in_data_i  (die_in_i),
      .out_valid_o(die_req_valid_o),
      .out_ready_i(die_req_ready_i),
      .out_data_o (die_req_o),
      // The source of a grant is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Buffer commands: load reads and releases, copy writes
  always_comb begin
    buf_in_valid                = '0;
    buf_in_valid[BufSourceLoad] = load_cmd_valid_i;
    buf_in_valid[BufSourceCopy] = copy_cmd_valid_i;
    buf_in[BufSourceLoad]       = load_cmd_i;
    buf_in[BufSourceCopy]       = copy_cmd_i;
  end

  aqf_rr_arb #(
      .T     (buf_cmd_t),
      .Inputs(BufSources)
  ) u_buf_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (buf_in_valid),
      .in_ready_o (buf_in_ready),
      .in_data_i  (buf_in),
      .out_valid_o(buf_arb_valid),
      .out_ready_i(buf_arb_ready),
      .out_data_o (buf_arb_out),
      // The source of a grant is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign load_cmd_ready_o = buf_in_ready[BufSourceLoad];
  assign copy_cmd_ready_o = buf_in_ready[BufSourceCopy];

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(2)
  ) u_buf_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (buf_arb_valid),
      .in_ready_o (buf_arb_ready),
      .in_data_i  (buf_arb_out),
      .out_valid_o(buf_cmd_valid_o),
      .out_ready_i(buf_cmd_ready_i),
      .out_data_o (buf_cmd_o),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign copy_last_out_o = buf_cmd_valid_o && buf_cmd_ready_i && (buf_cmd_o.op == BufWrite) &&
                         buf_cmd_o.ctx[BufCtxCopyLast];

  `AQF_ASSERT_HANDSHAKE(buf_cmd_out, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(die_req_out, die_req_valid_o, die_req_ready_i, die_req_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(buf_cmd_valid_known, buf_cmd_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(die_req_valid_known, die_req_valid_o, clk_i, rst_ni)

endmodule
