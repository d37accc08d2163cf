// Request ports of the map engine /C. A port takes part in arbitration only
// while its result queue, the operations in flight and the change queue all
// have room, so the results and changes are never refused later. The tag
// stage takes the winner while the ports are open and no replay, probe or
// load-dirty operation is waiting.

`include "aqf_assert.svh"

module aqf_mapc_ports
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Map requests, results and changes
    input  logic        [MapPorts-1:0] req_valid_i,
    output logic        [MapPorts-1:0] req_ready_o,
    input  map_req_t                   req_i         [MapPorts],
    output logic        [MapPorts-1:0] rsp_valid_o,
    input  logic        [MapPorts-1:0] rsp_ready_i,
    output map_rsp_t                   rsp_o         [MapPorts],
    output logic                       change_valid_o,
    input  logic                       change_ready_i,
    output map_change_t                change_o,

    // Winner to the tag stage
    output logic                     arb_out_valid_o,
    input  logic                     arb_out_ready_i,
    output map_req_t                 arb_out_o,
    output logic     [PortWidth-1:0] arb_index_o,
    output logic                     port_accept_o,

    // Results and changes of the entry access
    input logic                        result_valid_i,
    input logic        [PortWidth-1:0] result_port_i,
    input map_rsp_t                    result_i,
    input logic                        change_push_i,
    input map_change_t                 change_i,
    input logic                        done_write_op_i,

    output logic idle_o
);

  logic     [        MapPorts-1:0] port_ok;
  logic     [        MapPorts-1:0] arb_in_valid;
  logic     [        MapPorts-1:0] arb_in_ready;
  map_req_t                        arb_out;
  logic                            arb_out_valid;
  logic     [       PortWidth-1:0] arb_index;
  logic     [ResultCountWidth-1:0] port_flight_q     [MapPorts];
  logic     [   InflightWidth-1:0] inflight_q;
  logic     [ChangeCountWidth-1:0] writes_q;
  logic     [ChangeCountWidth-1:0] change_count;
  logic                            port_accept;
  logic                            write_accept;
  logic                            change_push_ready;
  logic     [        MapPorts-1:0] result_push_ready;

  // Credits: result space per port, operations in flight, change space
  always_comb begin
    for (int unsigned port = 0; port < MapPorts; port++) begin
      port_ok[port] = (port_flight_q[port] != ResultCountWidth'(ResultDepth)) &&
                      (inflight_q != InflightWidth'(Inflight)) &&
                      ((req_i[port].op == MapLookup) ||
                       (writes_q + change_count < ChangeCountWidth'(ChangeDepth)));
      arb_in_valid[port] = req_valid_i[port] && port_ok[port];
    end
  end

  aqf_rr_arb #(
      .T     (map_req_t),
      .Inputs(MapPorts)
  ) u_port_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (arb_in_valid),
      .in_ready_o (arb_in_ready),
      .in_data_i  (req_i),
      .out_valid_o(arb_out_valid),
      .out_ready_i(arb_out_ready_i),
      .out_data_o (arb_out),
      .out_index_o(arb_index)
  );

  assign req_ready_o     = arb_in_ready;
  assign port_accept     = arb_out_valid && arb_out_ready_i;
  assign write_accept    = port_accept && (arb_out.op != MapLookup);

  assign arb_out_valid_o = arb_out_valid;
  assign arb_out_o       = arb_out;
  assign arb_index_o     = arb_index;
  assign port_accept_o   = port_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < MapPorts; port++) begin
        port_flight_q[port] <= '0;
      end
      inflight_q <= '0;
      writes_q   <= '0;
    end else begin
      for (int unsigned port = 0; port < MapPorts; port++) begin
        port_flight_q[port] <= port_flight_q[port] +
            ResultCountWidth'(port_accept && (arb_index == PortWidth'(port))) -
            ResultCountWidth'(rsp_valid_o[port] && rsp_ready_i[port]);
      end
      inflight_q <= inflight_q + InflightWidth'(port_accept) - InflightWidth'(result_valid_i);
      writes_q   <= writes_q + ChangeCountWidth'(write_accept) - ChangeCountWidth'(done_write_op_i);
    end
  end

  assign idle_o = (inflight_q == '0);

  // Result and change queues, space reserved at acceptance
  for (genvar port = 0; port < MapPorts; port++) begin : g_results
    aqf_fifo #(
        .T    (map_rsp_t),
        .Depth(ResultDepth)
    ) u_result (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (result_valid_i && (result_port_i == PortWidth'(port))),
        .in_ready_o (result_push_ready[port]),
        .in_data_i  (result_i),
        .out_valid_o(rsp_valid_o[port]),
        .out_ready_i(rsp_ready_i[port]),
        .out_data_o (rsp_o[port]),
        // The fill level is not needed
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    `AQF_ASSERT_NEVER_FULL_PUSH(result_push, result_valid_i && (result_port_i == PortWidth'(port)),
                                !result_push_ready[port], clk_i, rst_ni)
  end

  aqf_fifo #(
      .T    (map_change_t),
      .Depth(ChangeDepth)
  ) u_change (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (change_push_i),
      .in_ready_o (change_push_ready),
      .in_data_i  (change_i),
      .out_valid_o(change_valid_o),
      .out_ready_i(change_ready_i),
      .out_data_o (change_o),
      .count_o    (change_count)
  );

  `AQF_ASSERT_HANDSHAKE(change_out, change_valid_o, change_ready_i, change_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(change_push_full, change_push_i, !change_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(inflight_bound, inflight_q <= InflightWidth'(Inflight), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(req_ready_known, req_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o, clk_i, rst_ni)

endmodule
