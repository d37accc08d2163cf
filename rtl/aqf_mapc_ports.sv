// Request ports of the map engine /C. Ports are granted a cycle ahead, so
// req_ready_o depends on registered state and on the front end's pick, never
// on req_valid_i. A grant is given only while the port's result queue, the
// operations in flight and the change queue will all have room, so the
// results and changes are never refused later. The host read port is granted
// first unless it was taken in the last cycle while another port waited, and
// the other ports are granted round robin.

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
    output logic                     host_grant_o,

    // Results and changes of the entry access
    input logic                        result_valid_i,
    input logic        [PortWidth-1:0] result_port_i,
    input map_rsp_t                    result_i,
    input logic                        change_push_i,
    input map_change_t                 change_i,
    input logic                        done_write_op_i,

    output logic idle_o
);

  map_req_t                        arb_out;
  logic                            arb_out_valid;
  logic     [       PortWidth-1:0] arb_index;

  // Grant
  logic     [        MapPorts-1:0] grant_q;
  logic     [        MapPorts-1:0] grant_d;
  logic     [       PortWidth-1:0] grant_port_q;
  logic     [       PortWidth-1:0] grant_port_d;
  logic     [       PortWidth-1:0] last_q;
  logic     [        MapPorts-1:0] accepted;
  logic     [        MapPorts-1:0] known_next;
  logic     [        MapPorts-1:0] eligible_next;
  logic     [        MapPorts-1:0] after_last;
  logic                            known_found;
  logic                            host_first;
  logic                            host_taken;
  logic     [       PortWidth-1:0] known_index;
  logic     [       PortWidth-1:0] spare_index;
  logic                            inflight_room_next;
  logic                            change_room_next;
  logic     [ResultCountWidth-1:0] port_flight_q     [MapPorts];
  logic     [   InflightWidth-1:0] inflight_q;
  logic     [ChangeCountWidth-1:0] writes_q;
  logic     [ChangeCountWidth-1:0] change_count;
  logic                            port_accept;
  logic                            write_accept;
  logic                            change_push_ready;
  logic     [        MapPorts-1:0] result_push_ready;

  // This cycle's request
  assign arb_index       = grant_port_q;
  assign arb_out         = req_i[grant_port_q];
  assign arb_out_valid   = (grant_q & req_valid_i) != '0;
  assign req_ready_o     = grant_q & {MapPorts{arb_out_ready_i}};
  assign accepted        = req_ready_o & req_valid_i;
  assign port_accept     = arb_out_valid && arb_out_ready_i;
  assign write_accept    = port_accept && (arb_out.op != MapLookup);

  assign arb_out_valid_o = arb_out_valid;
  assign arb_out_o       = arb_out;
  assign arb_index_o     = arb_index;
  assign port_accept_o   = port_accept;
  assign host_grant_o    = grant_q[MapPortHostRead];

  // Room next cycle: result space per port, operations in flight and change
  // space, each as it will stand after this cycle with frees not counted. A
  // request not taken this cycle is still there next cycle with the same
  // operation. A port taken this cycle may send another one, whose
  // operation is not known yet, so it is granted only with change room.
  assign inflight_room_next = (32'(inflight_q) + 32'(port_accept)) < Inflight;
  assign change_room_next = (32'(writes_q) + 32'(change_count) + 32'(write_accept) +
                             32'(change_push_i)) < ChangeDepth;

  always_comb begin
    for (int unsigned port = 0; port < MapPorts; port++) begin
      logic writes;
      known_next[port] = req_valid_i[port] && !accepted[port];
      writes = known_next[port] ? (req_i[port].op != MapLookup) : 1'b1;
      eligible_next[port] = ((32'(port_flight_q[port]) + 32'(accepted[port])) < ResultDepth) &&
          inflight_room_next && (!writes || change_room_next);
      after_last[port] = PortWidth'(port) > last_q;
    end
  end

  // Host read port first, else round robin over the other known requests
  // after the port granted last. A host read taken this cycle gives way to
  // a waiting port, so the others get at least every other grant.
  assign host_taken = port_accept && (grant_port_q == PortWidth'(MapPortHostRead));

  always_comb begin
    logic [MapPorts-1:0] candidates;
    logic [MapPorts-1:0] others;
    logic [MapPorts-1:0] later;
    logic [MapPorts-1:0] pool;
    candidates              = known_next & eligible_next;
    others                  = candidates;
    others[MapPortHostRead] = 1'b0;
    host_first              = candidates[MapPortHostRead] && !(host_taken && (others != '0));
    later                   = others & after_last;
    pool                    = (later != '0) ? later : others;
    known_found             = candidates != '0;
    known_index             = PortWidth'(MapPortHostRead);
    if (!host_first) begin
      for (int port = MapPorts - 1; port >= 0; port--) begin
        if (pool[port]) begin
          known_index = PortWidth'(port);
        end
      end
    end
  end

  // Without a known request the grant stays with the port taken this cycle,
  // so that a stream keeps its rate, else it rests on the host read port,
  // whose lone reads carry the latency target
  assign spare_index = port_accept ? grant_port_q : PortWidth'(MapPortHostRead);

  always_comb begin
    grant_d      = '0;
    grant_port_d = grant_port_q;
    if (known_found) begin
      grant_d[known_index] = 1'b1;
      grant_port_d         = known_index;
    end else if (eligible_next[spare_index]) begin
      grant_d[spare_index] = 1'b1;
      grant_port_d         = spare_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q      <= '0;
      grant_port_q <= '0;
      last_q       <= PortWidth'(MapPorts - 1);
    end else begin
      grant_q      <= grant_d;
      grant_port_q <= grant_port_d;
      if (port_accept) begin
        last_q <= grant_port_q;
      end
    end
  end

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

`ifndef SYNTHESIS
  // The grant relies on a request held until it is taken
  logic     [MapPorts-1:0] held_q;
  map_req_t                held_req_q[MapPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= req_valid_i & ~req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    held_req_q <= req_i;
  end

  for (genvar port = 0; port < MapPorts; port++) begin : g_req_checks
    `AQF_ASSERT(ports_request_held,
                !held_q[port] || (req_valid_i[port] && (req_i[port] == held_req_q[port])), clk_i,
                rst_ni)
  end
`endif

  `AQF_ASSERT(ports_one_grant, $onehot0(grant_q), clk_i, rst_ni)
  `AQF_ASSERT(ports_grant_port, (grant_q == '0) || grant_q[grant_port_q], clk_i, rst_ni)
  `AQF_ASSERT(ports_accept_result_room,
              !port_accept || (32'(port_flight_q[arb_index]) < ResultDepth), clk_i, rst_ni)
  `AQF_ASSERT(ports_accept_change_room,
              !write_accept || ((32'(writes_q) + 32'(change_count)) < ChangeDepth), clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(change_out, change_valid_o, change_ready_i, change_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(change_push_full, change_push_i, !change_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(inflight_bound, inflight_q <= InflightWidth'(Inflight), clk_i, rst_ni)
  `AQF_ASSERT(inflight_accept_room, !port_accept || (32'(inflight_q) < Inflight), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(req_ready_known, req_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o, clk_i, rst_ni)

endmodule
