// Result, change and error record queues of the map engine /D. Every
// result queue has room for its port's operations in flight, which the
// arbiter counts here from acceptance to the result transfer.

`include "aqf_assert.svh"

module aqf_map_results
  import aqf_pkg::*;
  import aqf_map_pkg::*;
#(
    localparam int unsigned ChangeCountWidth = $clog2(ChangeDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Result space in use per port
    input  logic [MapPorts-1:0]      accept_i,
    output logic [InflightWidth-1:0] inflight_o[MapPorts],

    // Results of stage 4 and early answers, never in one cycle
    input logic     rsp_push_i,
    input port_t    rsp_port_i,
    input map_rsp_t rsp_i,
    input logic     early_push_i,
    input port_t    early_port_i,
    input map_rsp_t early_rsp_i,

    input  logic                        change_push_i,
    input  map_change_t                 change_i,
    input  logic                        early_change_push_i,
    input  map_change_t                 early_change_i,
    output logic [ChangeCountWidth-1:0] change_count_o,

    // Outputs of the engine
    output logic        [MapPorts-1:0] rsp_valid_o,
    input  logic        [MapPorts-1:0] rsp_ready_i,
    output map_rsp_t                   rsp_o         [MapPorts],
    output logic                       change_valid_o,
    input  logic                       change_ready_i,
    output map_change_t                change_o,

    // Error records, read errors first
    input  logic        read_error_valid_i,
    output logic        read_error_ready_o,
    input  err_record_t read_error_i,
    input  logic        write_error_valid_i,
    output logic        write_error_ready_o,
    input  err_record_t write_error_i,
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_record_t err_o
);

  localparam int unsigned ErrorCountWidth = $clog2(ErrorDepth + 1);

  logic        [     MapPorts-1:0] rsp_in_ready;
  logic        [InflightWidth-1:0] rsp_count      [MapPorts];
  logic        [InflightWidth-1:0] inflight_q     [MapPorts];
  logic                            change_in_ready;
  logic                            error_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ErrorCountWidth-1:0] error_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Result space in use per port, from acceptance to the result transfer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < MapPorts; p++) begin
        inflight_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < MapPorts; p++) begin
        inflight_q[p] <= inflight_q[p] + InflightWidth'(accept_i[p]) -
            InflightWidth'(rsp_valid_o[p] && rsp_ready_i[p]);
      end
    end
  end

  // Result queues
  for (genvar p = 0; p < MapPorts; p++) begin : g_results
    map_rsp_t result;
    logic     push;
    assign push = (rsp_push_i && (rsp_port_i == port_t'(p))) ||
        (early_push_i && (early_port_i == port_t'(p)));

    aqf_fifo #(
        .T    (map_rsp_t),
        .Depth(ResultDepth)
    ) u_result (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push),
        .in_ready_o (rsp_in_ready[p]),
        .in_data_i  (early_push_i ? early_rsp_i : rsp_i),
        .out_valid_o(rsp_valid_o[p]),
        .out_ready_i(rsp_ready_i[p]),
        .out_data_o (result),
        .count_o    (rsp_count[p])
    );

    `AQF_ASSERT_NEVER_FULL_PUSH(result_push, push, !rsp_in_ready[p], clk_i, rst_ni)
    `AQF_ASSERT(result_within_inflight, rsp_count[p] <= inflight_q[p], clk_i, rst_ni)
    // The queue asserts the handshake of its own output. The same check on
    // this copy fails in Verilator, which samples it before the queue's write.
    assign rsp_o[p] = result;
  end

  // Change stream
  aqf_fifo #(
      .T    (map_change_t),
      .Depth(ChangeDepth)
  ) u_change (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (change_push_i || early_change_push_i),
      .in_ready_o (change_in_ready),
      .in_data_i  (early_change_push_i ? early_change_i : change_i),
      .out_valid_o(change_valid_o),
      .out_ready_i(change_ready_i),
      .out_data_o (change_o),
      .count_o    (change_count_o)
  );

  // Error records, read errors first
  assign read_error_ready_o  = error_in_ready;
  assign write_error_ready_o = error_in_ready && !read_error_valid_i;

  aqf_fifo #(
      .T    (err_record_t),
      .Depth(ErrorDepth)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_error_valid_i || write_error_valid_i),
      .in_ready_o (error_in_ready),
      .in_data_i  (read_error_valid_i ? read_error_i : write_error_i),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_data_o (err_o),
      .count_o    (error_count)
  );

  assign inflight_o = inflight_q;

  `AQF_ASSERT_NEVER_FULL_PUSH(change_push_room, change_push_i || early_change_push_i,
                              !change_in_ready, clk_i, rst_ni)
  `AQF_ASSERT(results_one_push, !(rsp_push_i && early_push_i), clk_i, rst_ni)
  `AQF_ASSERT(changes_one_push, !(change_push_i && early_change_push_i), clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(results_change_out, change_valid_o, change_ready_i, change_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(results_err_out, err_valid_o, err_ready_i, err_o, clk_i, rst_ni)

endmodule
