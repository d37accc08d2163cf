// Intake and hazard table. Host commands are checked, given their sequence
// numbers and entered into the hazard table, which holds each one until no
// older conflicting command remains. Eligible commands go to one queue per
// type and are split into units there. Unit completions are counted per tag,
// and a command leaves the table when the broadcast of its retire has passed,
// which releases its host completion.

`include "aqf_assert.svh"

module aqf_intake
  import aqf_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the cold length is read from the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic host_open_i,

    // Host commands and completions
    input  logic      host_cmd_valid_i,
    output logic      host_cmd_ready_o,
    input  host_cmd_t host_cmd_i,
    output logic      host_cpl_valid_o,
    input  logic      host_cpl_ready_i,
    output host_cpl_t host_cpl_o,

    // Write handles
    input  logic    whandle_valid_i,
    output logic    whandle_ready_o,
    input  handle_t whandle_i,

    // Read lookups
    output logic     rd_map_valid_o,
    input  logic     rd_map_ready_i,
    output map_req_t rd_map_o,

    // Trim updates and their results
    output logic     trim_map_valid_o,
    input  logic     trim_map_ready_i,
    output map_req_t trim_map_o,
    input  logic     trim_rsp_valid_i,
    output logic     trim_rsp_ready_o,
    // A result counts the unit done, only its context is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t trim_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write units and their map results
    output logic       wr_unit_valid_o,
    input  logic       wr_unit_ready_i,
    output host_unit_t wr_unit_o,
    input  logic       wr_rsp_valid_i,
    output logic       wr_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t   wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flush fence
    output logic fence_valid_o,
    input  logic fence_ready_i,
    output tag_t fence_tag_o,
    input  logic fence_done_valid_i,
    output logic fence_done_ready_o,
    input  tag_t fence_done_tag_i,

    // Read units delivered
    input  logic       unit_done_valid_i,
    output logic       unit_done_ready_o,
    input  unit_done_t unit_done_i,

    // Sequence counter
    input  logic seq_load_valid_i,
    input  seq_t seq_load_i,
    output seq_t seq_next_o,

    output logic idle_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned WideLpnWidth = HostLpnWidth + 1;
  localparam int unsigned Types = 4;

  typedef logic [WideLpnWidth-1:0] wide_lpn_t;

  typedef struct packed {
    tag_t    tag;
    lpn_t    first;
    length_t length;
  } queued_t;

  logic                  alive_q;

  // Intake stage
  logic                  cmd_accept;
  logic                  in_valid_q;
  host_cmd_t             in_cmd_q;
  wide_lpn_t             in_last_q;
  logic                  in_abort;

  // Insertion stage
  logic                  ins_valid_q;
  logic                  ins_abort_q;
  host_cmd_t             ins_cmd_q;
  logic                  ins_write;

  // Per-tag command fields
  host_lpn_t             lpn_q           [ Tags];
  length_t               length_q        [ Tags];

  // Hazard table
  logic      [ Tags-1:0] eligible;
  logic      [ Tags-1:0] table_valid;
  host_op_e              table_op        [ Tags];
  logic      [ Tags-1:0] dispatch;
  logic      [ Tags-1:0] retire;
  logic                  bcast_valid;
  tag_t                  bcast_tag;
  logic                  handles_valid;
  tag_t                  handles_tag;

  // Sequence numbers
  seq_t                  seq_q;

  // Dispatch queues
  logic      [ Tags-1:0] type_request    [Types];
  logic      [ Tags-1:0] type_grant      [Types];
  tag_t                  type_index      [Types];
  logic      [Types-1:0] type_pick;
  logic      [Types-1:0] queue_in_ready;
  logic      [Types-1:0] queue_out_valid;
  logic      [Types-1:0] queue_pop;
  queued_t               queue_in        [Types];
  queued_t               queue_head      [Types];

  // Ports open one cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign host_cmd_ready_o = alive_q && host_open_i;
  assign cmd_accept       = host_cmd_valid_i && host_cmd_ready_o;

  // Intake stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_cmd_q   <= '0;
      in_last_q  <= '0;
    end else begin
      in_valid_q <= cmd_accept;
      if (cmd_accept) begin
        in_cmd_q  <= host_cmd_i;
        in_last_q <= WideLpnWidth'(host_cmd_i.lpn) + WideLpnWidth'(host_cmd_i.length) - 1'b1;
      end
    end
  end

  assign in_abort = (in_cmd_q.length == '0) ||
      (in_cmd_q.length > length_t'(MaxCommandUnits)) ||
      (in_last_q >= WideLpnWidth'(LogicalUnits));

  // Hazard table
  aqf_hazard u_hazard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (in_valid_q),
      .cmd_abort_i    (in_abort),
      .cmd_op_i       (in_cmd_q.op),
      .cmd_tag_i      (in_cmd_q.tag),
      .cmd_first_i    (lpn_t'(in_cmd_q.lpn)),
      .cmd_last_i     (lpn_t'(in_last_q)),
      .handles_valid_i(handles_valid),
      .handles_tag_i  (handles_tag),
      .dispatch_i     (dispatch),
      .retire_i       (retire),
      .eligible_o     (eligible),
      .valid_o        (table_valid),
      .op_o           (table_op),
      .bcast_valid_o  (bcast_valid),
      .bcast_tag_o    (bcast_tag)
  );

  // Insertion stage, in step with the table's second compare stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_valid_q <= 1'b0;
      ins_abort_q <= 1'b0;
      ins_cmd_q   <= '0;
    end else begin
      ins_valid_q <= in_valid_q;
      if (in_valid_q) begin
        ins_abort_q <= in_abort;
        ins_cmd_q   <= in_cmd_q;
      end
    end
  end

  assign ins_write = ins_valid_q && !ins_abort_q && (ins_cmd_q.op == HostWrite);

  always_ff @(posedge clk_i) begin
    if (ins_valid_q) begin
      lpn_q[ins_cmd_q.tag]    <= ins_cmd_q.lpn;
      length_q[ins_cmd_q.tag] <= ins_cmd_q.length;
    end
  end

  // Sequence numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqWidth'(1);
    end else if (seq_load_valid_i) begin
      seq_q <= seq_load_i;
    end else if (ins_write) begin
      seq_q <= seq_q + SeqWidth'(ins_cmd_q.length);
    end
  end

  assign seq_next_o = seq_q;

  // Dispatch, one pick per type and cycle
  for (genvar type_id = 0; type_id < Types; type_id++) begin : g_type
    always_comb begin
      for (int unsigned i = 0; i < Tags; i++) begin
        type_request[type_id][i] = eligible[i] && (table_op[i] == host_op_e'(type_id));
      end
    end

    aqf_intake_pick #(
        .Width(Tags)
    ) u_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(type_request[type_id]),
        .advance_i(queue_in_ready[type_id]),
        .valid_o  (type_pick[type_id]),
        .grant_o  (type_grant[type_id]),
        .index_o  (type_index[type_id])
    );

    assign queue_in[type_id] = '{
            tag: type_index[type_id],
            first: lpn_t'(lpn_q[type_index[type_id]]),
            length: length_q[type_index[type_id]]
        };

    // The queue is sized by its ready alone, so its count is unused.
    /* verilator lint_off PINCONNECTEMPTY */
    aqf_fifo #(
        .T    (queued_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (type_pick[type_id]),
        .in_ready_o (queue_in_ready[type_id]),
        .in_data_i  (queue_in[type_id]),
        .out_valid_o(queue_out_valid[type_id]),
        .out_ready_i(queue_pop[type_id]),
        .out_data_o (queue_head[type_id]),
        .count_o    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_comb begin
    dispatch = '0;
    for (int unsigned type_id = 0; type_id < Types; type_id++) begin
      if (queue_in_ready[type_id]) begin
        dispatch = dispatch | type_grant[type_id];
      end
    end
  end

  // Read lookups
  aqf_intake_split #(
      .Op      (MapLookup),
      .NewEntry('0)
  ) u_read_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (queue_out_valid[HostRead]),
      .cmd_pop_o   (queue_pop[HostRead]),
      .cmd_tag_i   (queue_head[HostRead].tag),
      .cmd_first_i (queue_head[HostRead].first),
      .cmd_length_i(queue_head[HostRead].length),
      .map_valid_o (rd_map_valid_o),
      .map_ready_i (rd_map_ready_i),
      .map_o       (rd_map_o)
  );

  // Trim updates
  aqf_intake_split #(
      .Op      (MapUpdate),
      .NewEntry(MapUnmapped)
  ) u_trim_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (queue_out_valid[HostTrim]),
      .cmd_pop_o   (queue_pop[HostTrim]),
      .cmd_tag_i   (queue_head[HostTrim].tag),
      .cmd_first_i (queue_head[HostTrim].first),
      .cmd_length_i(queue_head[HostTrim].length),
      .map_valid_o (trim_map_valid_o),
      .map_ready_i (trim_map_ready_i),
      .map_o       (trim_map_o)
  );

  // Flush fences
  assign fence_valid_o        = queue_out_valid[HostFlush];
  assign fence_tag_o          = queue_head[HostFlush].tag;
  assign queue_pop[HostFlush] = fence_valid_o && fence_ready_i;

  // Write handles and units
  aqf_intake_write u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alive_i        (alive_q),
      .cold_length_i  (cfg_i.cold_length),
      .ins_write_i    (ins_write),
      .ins_tag_i      (ins_cmd_q.tag),
      .ins_length_i   (ins_cmd_q.length),
      .ins_seq_i      (seq_q),
      .whandle_valid_i(whandle_valid_i),
      .whandle_ready_o(whandle_ready_o),
      .whandle_i      (whandle_i),
      .handles_valid_o(handles_valid),
      .handles_tag_o  (handles_tag),
      .cmd_valid_i    (queue_out_valid[HostWrite]),
      .cmd_pop_o      (queue_pop[HostWrite]),
      .cmd_tag_i      (queue_head[HostWrite].tag),
      .cmd_first_i    (queue_head[HostWrite].first),
      .cmd_length_i   (queue_head[HostWrite].length),
      .wr_unit_valid_o(wr_unit_valid_o),
      .wr_unit_ready_i(wr_unit_ready_i),
      .wr_unit_o      (wr_unit_o)
  );

  // Unit completions and host completions
  aqf_intake_done u_done (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alive_i           (alive_q),
      .cmd_accept_i      (cmd_accept),
      .cmd_tag_i         (host_cmd_i.tag),
      .ins_valid_i       (ins_valid_q),
      .ins_abort_i       (ins_abort_q),
      .ins_tag_i         (ins_cmd_q.tag),
      .ins_length_i      (ins_cmd_q.length),
      .unit_done_valid_i (unit_done_valid_i),
      .unit_done_ready_o (unit_done_ready_o),
      .unit_done_i       (unit_done_i),
      .wr_rsp_valid_i    (wr_rsp_valid_i),
      .wr_rsp_ready_o    (wr_rsp_ready_o),
      .wr_rsp_tag_i      (wr_rsp_i.ctx[UnitIndexWidth+:TagWidth]),
      .wr_rsp_index_i    (wr_rsp_i.ctx[UnitIndexWidth-1:0]),
      .wr_rsp_failed_i   (wr_rsp_i.failed),
      .trim_rsp_valid_i  (trim_rsp_valid_i),
      .trim_rsp_ready_o  (trim_rsp_ready_o),
      .trim_rsp_tag_i    (trim_rsp_i.ctx[UnitIndexWidth+:TagWidth]),
      .trim_rsp_index_i  (trim_rsp_i.ctx[UnitIndexWidth-1:0]),
      .trim_rsp_failed_i (trim_rsp_i.failed),
      .fence_done_valid_i(fence_done_valid_i),
      .fence_done_ready_o(fence_done_ready_o),
      .fence_done_tag_i  (fence_done_tag_i),
      .retire_o          (retire),
      .bcast_valid_i     (bcast_valid),
      .bcast_tag_i       (bcast_tag),
      .table_valid_i     (table_valid),
      .table_op_i        (table_op),
      .lpn_i             (lpn_q),
      .host_cpl_valid_o  (host_cpl_valid_o),
      .host_cpl_ready_i  (host_cpl_ready_i),
      .host_cpl_o        (host_cpl_o),
      .idle_o            (idle_o)
  );

  // Output streams
  `AQF_ASSERT_HANDSHAKE(intake_host_cpl, host_cpl_valid_o, host_cpl_ready_i, host_cpl_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_rd_map, rd_map_valid_o, rd_map_ready_i, rd_map_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_trim_map, trim_map_valid_o, trim_map_ready_i, trim_map_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_wr_unit, wr_unit_valid_o, wr_unit_ready_i, wr_unit_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_fence, fence_valid_o, fence_ready_i, fence_tag_o, clk_i, rst_ni)

  // Control outputs
  `AQF_ASSERT_KNOWN(intake_cmd_ready_known, host_cmd_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_whandle_ready_known, whandle_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_cpl_valid_known, host_cpl_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_rd_map_valid_known, rd_map_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_trim_map_valid_known, trim_map_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_wr_unit_valid_known, wr_unit_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_fence_valid_known, fence_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_idle_known, idle_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_seq_next_known, seq_next_o, clk_i, rst_ni)

  // Host protocol and the sequence load
  `AQF_ASSERT(intake_cmd_known, !cmd_accept || !$isunknown(host_cmd_i), clk_i, rst_ni)
  `AQF_ASSERT(intake_seq_load_quiet, !seq_load_valid_i || !ins_write, clk_i, rst_ni)

endmodule
