// Front end of the map engine /C: the request ports, the load-dirty
// operations and the pick into the match stage. Replays go first, then
// write-back probes, load-dirty operations and the port winner, except that
// a granted host read goes ahead of them when it did not in the last cycle.
// A segment RAM fill or copy refused for StarveLimit cycles in a row holds
// every pick until it gets through, so a stream of hits cannot starve the
// loads.

`include "aqf_assert.svh"

module aqf_mapc_front
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic ports_open_i,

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

    // Results and changes of the entry access
    input logic                        result_valid_i,
    input logic        [PortWidth-1:0] result_port_i,
    input map_rsp_t                    result_i,
    input logic                        change_push_i,
    input map_change_t                 change_i,
    input logic                        done_write_op_i,

    // Map-block GC pages to load dirty
    input  logic   load_dirty_valid_i,
    output logic   load_dirty_ready_o,
    input  tpage_t load_dirty_page_i,
    input  logic   load_dirty_done_i,
    output logic   load_dirty_active_o,

    // Internal operations
    input  logic      way_head_valid_i,
    output logic      way_head_take_o,
    input  cache_op_t way_head_i,
    input  logic      noway_head_valid_i,
    input  cache_op_t noway_head_i,
    input  logic      probe_valid_i,
    output logic      probe_ready_o,
    input  cache_op_t probe_i,

    // A segment RAM fill or copy was refused this cycle
    input logic ram_refused_i,

    // Pick into the match stage
    output logic      pick_valid_o,
    output cache_op_t pick_o,
    output logic      idle_o
);

  localparam int unsigned LoadDirtyWidth = $clog2(LoadDirtyOps + 1);
  localparam int unsigned StarveWidth = $clog2(StarveLimit + 1);

  map_req_t                      arb_out;
  // The pick reads the port accept, which includes the valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          arb_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          arb_out_ready;
  logic     [     PortWidth-1:0] arb_index;
  logic                          port_accept;
  logic                          host_grant;
  logic                          host_turn;
  logic                          host_ahead;
  logic                          host_ahead_q;
  logic                          internal_pick;
  logic                          pick_hold;
  logic     [   StarveWidth-1:0] starve_q;

  logic                          ld_active_q;
  tpage_t                        ld_page_q;
  logic     [               2:0] ld_sent_q;
  logic     [LoadDirtyWidth-1:0] ld_left_q;
  logic                          ld_valid;

  // Ports and their result queues
  aqf_mapc_ports u_ports (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_o          (rsp_o),
      .change_valid_o (change_valid_o),
      .change_ready_i (change_ready_i),
      .change_o       (change_o),
      .arb_out_valid_o(arb_out_valid),
      .arb_out_ready_i(arb_out_ready),
      .arb_out_o      (arb_out),
      .arb_index_o    (arb_index),
      .port_accept_o  (port_accept),
      .host_grant_o   (host_grant),
      .result_valid_i (result_valid_i),
      .result_port_i  (result_port_i),
      .result_i       (result_i),
      .change_push_i  (change_push_i),
      .change_i       (change_i),
      .done_write_op_i(done_write_op_i),
      .idle_o         (idle_o)
  );

  // Starvation hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
    end else if (ram_refused_i) begin
      if (!pick_hold) begin
        starve_q <= starve_q + 1'b1;
      end
    end else begin
      starve_q <= '0;
    end
  end

  assign pick_hold       = (starve_q == StarveWidth'(StarveLimit));

  // Pick: replays, probes, load-dirty, then the ports. A host read may go
  // ahead of them every other cycle, because a burst of replays after a
  // load would otherwise hold a host read hit past its latency budget.
  assign ld_valid        = ld_active_q && (ld_sent_q != 3'd4) && init_done_i && !pick_hold;
  assign internal_pick   = way_head_valid_i || noway_head_valid_i || probe_valid_i || ld_valid;
  assign host_turn       = host_grant && !host_ahead_q;
  assign arb_out_ready   = ports_open_i && (!internal_pick || host_turn) && !pick_hold;
  assign host_ahead      = internal_pick && port_accept;
  assign probe_ready_o   = probe_valid_i && !way_head_valid_i && !noway_head_valid_i &&
                           !pick_hold && !host_ahead;
  assign way_head_take_o = way_head_valid_i && !pick_hold && !host_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ahead_q <= 1'b0;
    end else begin
      host_ahead_q <= host_ahead;
    end
  end

  always_comb begin
    pick_valid_o = 1'b1;
    pick_o       = '0;
    if (way_head_valid_i && !host_ahead) begin
      pick_o     = way_head_i;
      pick_o.src = SrcWayQueue;
    end else if (noway_head_valid_i && !host_ahead) begin
      pick_o     = noway_head_i;
      pick_o.src = SrcNoWay;
    end else if (probe_valid_i && !host_ahead) begin
      pick_o = probe_i;
    end else if (ld_valid && !host_ahead) begin
      pick_o.src      = SrcLoadDirty;
      pick_o.internal = 1'b1;
      pick_o.op       = MapLookup;
      pick_o.lpn      = lpn_t'({ld_page_q, ld_sent_q[1:0], EntryWidth'(0)});
    end else begin
      pick_valid_o     = port_accept;
      pick_o.src       = SrcPort;
      pick_o.port      = arb_index;
      pick_o.op        = arb_out.op;
      pick_o.lpn       = arb_out.lpn;
      pick_o.new_entry = arb_out.new_entry;
      pick_o.expected  = arb_out.expected;
      pick_o.ctx       = arb_out.ctx;
    end
    if (pick_hold) begin
      pick_valid_o = 1'b0;
    end
  end

  // A page to load dirty becomes four operations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_active_q <= 1'b0;
      ld_page_q   <= '0;
      ld_sent_q   <= '0;
      ld_left_q   <= '0;
    end else begin
      if (load_dirty_valid_i && load_dirty_ready_o) begin
        ld_active_q <= 1'b1;
        ld_page_q   <= load_dirty_page_i;
        ld_sent_q   <= '0;
        ld_left_q   <= LoadDirtyWidth'(LoadDirtyOps);
      end else begin
        if (ld_valid && !way_head_valid_i && !noway_head_valid_i && !probe_valid_i &&
            !host_ahead) begin
          ld_sent_q <= ld_sent_q + 1'b1;
        end
        if (load_dirty_done_i) begin
          ld_left_q <= ld_left_q - 1'b1;
          if (ld_left_q == LoadDirtyWidth'(1)) begin
            ld_active_q <= 1'b0;
          end
        end
      end
    end
  end

  assign load_dirty_ready_o  = ports_open_i && !ld_active_q;
  assign load_dirty_active_o = ld_active_q;

  `AQF_ASSERT(port_pick_when_free, !port_accept || !internal_pick || host_turn, clk_i, rst_ni)
  `AQF_ASSERT(host_ahead_on_host_port, !host_ahead || (arb_index == PortWidth'(MapPortHostRead)),
              clk_i, rst_ni)
  `AQF_ASSERT(load_dirty_done_counted, !load_dirty_done_i || (ld_active_q && (ld_left_q != '0)),
              clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pick_valid_known, pick_valid_o, clk_i, rst_ni)

endmodule
