// Buffer command side of the write allocator. Copies and releases come out
// of the channel stores, already in decision order per channel, and are merged
// round-robin. They then alternate with summary writes on the allocator's one
// ordered buffer command stream.

`include "aqf_assert.svh"

module aqf_alloc_cpl
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Copies and releases per channel
    input  logic          [Channels-1:0] result_valid_i,
    output logic          [Channels-1:0] result_ready_o,
    input  store_result_t                result_i      [Channels],

    // Summary writes
    input  logic           write_valid_i,
    input  buf_cmd_t       write_i,
    output logic     [3:0] write_count_o,
    output logic     [7:0] writes_pushed_o,
    output logic     [7:0] writes_done_o,

    // Buffer command stream
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    output logic     gc_data_release_o,
    output logic     map_data_release_o,

    output logic busy_o
);

  localparam int unsigned WriteDepth = 8;

  typedef struct packed {
    logic     owned;
    logic     map;
    buf_cmd_t cmd;
  } merge_t;

  // Channels first, with their order kept
  logic          channel_valid;
  logic          channel_ready;
  store_result_t channel_out;

  aqf_rr_arb #(
      .T     (store_result_t),
      .Inputs(Channels)
  ) u_channels (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (result_valid_i),
      .in_ready_o (result_ready_o),
      .in_data_i  (result_i),
      .out_valid_o(channel_valid),
      .out_ready_i(channel_ready),
      .out_data_o (channel_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Requester index not needed
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  merge_t result_cmd;

  always_comb begin
    result_cmd            = '0;
    result_cmd.owned      = channel_out.owned;
    result_cmd.map        = channel_out.map;
    result_cmd.cmd.op     = channel_out.op;
    result_cmd.cmd.handle = channel_out.handle;
    result_cmd.cmd.dest   = channel_out.dest;
    result_cmd.cmd.ctx    = {BufOwnerAlloc, 6'd0};
  end

  // Summary writes
  logic     write_valid;
  logic     write_ready;
  buf_cmd_t write_out;
  logic     write_push_ready;

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(WriteDepth)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (write_valid_i),
      .in_ready_o (write_push_ready),
      .in_data_i  (write_i),
      .out_valid_o(write_valid),
      .out_ready_i(write_ready),
      .out_data_o (write_out),
      .count_o    (write_count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_pushed_o <= '0;
      writes_done_o   <= '0;
    end else begin
      if (write_valid_i) begin
        writes_pushed_o <= writes_pushed_o + 1'b1;
      end
      if (write_valid && write_ready) begin
        writes_done_o <= writes_done_o + 1'b1;
      end
    end
  end

  // Merge into one stream
  logic   [1:0] merge_valid;
  logic   [1:0] merge_ready;
  merge_t       merge_data  [2];
  merge_t       merge_out;

  assign merge_valid   = {write_valid, channel_valid};
  assign merge_data[0] = result_cmd;
  assign merge_data[1] = '{owned: 1'b0, map: 1'b0, cmd: write_out};
  assign channel_ready = merge_ready[0];
  assign write_ready   = merge_ready[1];

  aqf_rr_arb #(
      .T     (merge_t),
      .Inputs(2)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (merge_valid),
      .in_ready_o (merge_ready),
      .in_data_i  (merge_data),
      .out_valid_o(buf_cmd_valid_o),
      .out_ready_i(buf_cmd_ready_i),
      .out_data_o (merge_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Requester index not needed
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign buf_cmd_o = merge_out.cmd;

  // Owned GC data and map-stream handles given back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_data_release_o  <= 1'b0;
      map_data_release_o <= 1'b0;
    end else begin
      gc_data_release_o  <= buf_cmd_valid_o && buf_cmd_ready_i && merge_out.owned;
      map_data_release_o <= buf_cmd_valid_o && buf_cmd_ready_i && merge_out.map;
    end
  end

  assign busy_o = channel_valid || write_valid || (result_valid_i != '0);

  `AQF_ASSERT_HANDSHAKE(cpl_buf_cmd, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(cpl_buf_cmd_valid_known, buf_cmd_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(cpl_write_full, write_valid_i, !write_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(cpl_map_release,
              (buf_cmd_valid_o && merge_out.map) |-> (buf_cmd_o.op == BufRelease), clk_i, rst_ni)
  `AQF_ASSERT(cpl_owned_release,
              (buf_cmd_valid_o && merge_out.owned) |-> (buf_cmd_o.op == BufRelease), clk_i, rst_ni)

endmodule
