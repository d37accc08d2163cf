// Intake and hazard table. Host commands are checked, given their sequence
// numbers and entered into the hazard table, which holds each one until no
// older conflicting command remains. Eligible commands are picked per type
// from four banks of 64 tags and split into units. A command leaves the table
// when the broadcast of its retire has passed, which releases its host
// completion.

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
    input  logic        host_cmd_valid_i,
    output logic        host_cmd_ready_o,
    input  host_cmd_t   host_cmd_i,
    output logic        host_cpl_valid_o,
    input  logic        host_cpl_ready_i,
    output host_cpl_t   host_cpl_o,
    // Where the unit of an uncorrectable completion's LPN was read
    output read_place_t host_cpl_place_o,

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
    // A unit that the flush waited for was dropped after a fatal AXI error
    input  logic fence_done_lost_i,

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

  localparam int unsigned WideLpnWidth = HostLpnWidth + 1;
  localparam int unsigned Types = 4;
  // Flushes need no fields, so the banks have one reader per other type.
  localparam int unsigned Readers = Types - 1;
  localparam int unsigned GroupTags = 64;
  localparam int unsigned Groups = Tags / GroupTags;
  localparam int unsigned IndexWidth = $clog2(GroupTags);

  typedef logic [WideLpnWidth-1:0] wide_lpn_t;
  typedef logic [IndexWidth-1:0] index_t;

  logic                     alive_q;

  // Intake stage
  logic                     cmd_accept;
  logic                     in_valid_q;
  host_cmd_t                in_cmd_q;
  wide_lpn_t                in_last_q;
  logic                     in_abort;

  // Insertion stage
  logic                     ins_valid_q;
  logic                     ins_abort_q;
  host_cmd_t                ins_cmd_q;
  logic                     ins_write;

  // Tag banks
  index_t                   pick_index       [ Types] [ Groups];
  host_lpn_t                pick_lpn         [ Types] [ Groups];
  length_t                  pick_length      [ Types] [ Groups];
  index_t                   bank_index       [Groups] [Readers];
  host_lpn_t                bank_lpn         [Groups] [Readers];
  length_t                  bank_length      [Groups] [Readers];
  logic                     read_done_valid;
  tag_t                     read_done_tag;
  unit_index_t              read_done_index;
  unit_status_e             read_done_status;
  read_place_t              read_done_place;
  logic         [      2:0] map_failed_valid;
  tag_t                     map_failed_tag   [     3];
  unit_index_t              map_failed_index [     3];
  index_t                   cpl_index        [Groups];
  host_lpn_t                cpl_lpn          [Groups];
  cpl_status_e              cpl_status       [Groups];
  unit_index_t              cpl_worst        [Groups];
  read_place_t              cpl_place        [Groups];

  // Hazard table
  logic         [ Tags-1:0] eligible;
  logic         [ Tags-1:0] table_valid;
  host_op_e                 table_op         [  Tags];
  logic         [ Tags-1:0] dispatch;
  logic         [ Tags-1:0] retire;
  logic                     bcast_valid;
  tag_t                     bcast_tag;
  logic                     handles_valid;
  tag_t                     handles_tag;

  // Sequence numbers
  seq_t                     seq_q;

  // Dispatch queues
  logic         [ Tags-1:0] type_request     [ Types];
  logic         [ Tags-1:0] type_dispatch    [ Types];
  logic         [Types-1:0] queue_out_valid;
  logic         [Types-1:0] queue_pop;
  tag_t                     queue_tag        [ Types];
  lpn_t                     queue_first      [ Types];
  length_t                  queue_length     [ Types];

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

  // Tag banks
  // Bank reads are wired by type on the bank side and by group on the queue
  // side.
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned r = 0; r < Readers; r++) begin
        bank_index[g][r]  = pick_index[r][g];
        pick_lpn[r][g]    = bank_lpn[g][r];
        pick_length[r][g] = bank_length[g][r];
      end
      pick_lpn[HostFlush][g]    = '0;
      pick_length[HostFlush][g] = '0;
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : g_bank
    aqf_intake_bank #(
        .Group    (g),
        .GroupTags(GroupTags),
        .Readers  (Readers)
    ) u_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .ins_valid_i       (ins_valid_q),
        .ins_abort_i       (ins_abort_q),
        .ins_tag_i         (ins_cmd_q.tag),
        .ins_lpn_i         (ins_cmd_q.lpn),
        .ins_length_i      (ins_cmd_q.length),
        .read_done_valid_i (read_done_valid),
        .read_done_tag_i   (read_done_tag),
        .read_done_index_i (read_done_index),
        .read_done_status_i(read_done_status),
        .read_done_place_i (read_done_place),
        .map_failed_valid_i(map_failed_valid),
        .map_failed_tag_i  (map_failed_tag),
        .map_failed_index_i(map_failed_index),
        .pick_index_i      (bank_index[g]),
        .pick_lpn_o        (bank_lpn[g]),
        .pick_length_o     (bank_length[g]),
        .cpl_index_i       (cpl_index[g]),
        .cpl_lpn_o         (cpl_lpn[g]),
        .cpl_status_o      (cpl_status[g]),
        .cpl_worst_o       (cpl_worst[g]),
        .cpl_place_o       (cpl_place[g])
    );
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

  // Dispatch, one pick per type, group and cycle
  for (genvar type_id = 0; type_id < Types; type_id++) begin : g_type
    always_comb begin
      for (int unsigned i = 0; i < Tags; i++) begin
        type_request[type_id][i] = eligible[i] && (table_op[i] == host_op_e'(type_id));
      end
    end

    aqf_intake_queue #(
        .GroupTags(GroupTags)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .request_i    (type_request[type_id]),
        .dispatch_o   (type_dispatch[type_id]),
        .read_index_o (pick_index[type_id]),
        .read_lpn_i   (pick_lpn[type_id]),
        .read_length_i(pick_length[type_id]),
        .head_valid_o (queue_out_valid[type_id]),
        .head_pop_i   (queue_pop[type_id]),
        .head_tag_o   (queue_tag[type_id]),
        .head_first_o (queue_first[type_id]),
        .head_length_o(queue_length[type_id])
    );
  end

  always_comb begin
    dispatch = '0;
    for (int unsigned type_id = 0; type_id < Types; type_id++) begin
      dispatch = dispatch | type_dispatch[type_id];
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
      .cmd_tag_i   (queue_tag[HostRead]),
      .cmd_first_i (queue_first[HostRead]),
      .cmd_length_i(queue_length[HostRead]),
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
      .cmd_tag_i   (queue_tag[HostTrim]),
      .cmd_first_i (queue_first[HostTrim]),
      .cmd_length_i(queue_length[HostTrim]),
      .map_valid_o (trim_map_valid_o),
      .map_ready_i (trim_map_ready_i),
      .map_o       (trim_map_o)
  );

  // Flush fences
  assign fence_valid_o        = queue_out_valid[HostFlush];
  assign fence_tag_o          = queue_tag[HostFlush];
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
      .cmd_tag_i      (queue_tag[HostWrite]),
      .cmd_first_i    (queue_first[HostWrite]),
      .cmd_length_i   (queue_length[HostWrite]),
      .wr_unit_valid_o(wr_unit_valid_o),
      .wr_unit_ready_i(wr_unit_ready_i),
      .wr_unit_o      (wr_unit_o)
  );

  // Unit completions and host completions
  aqf_intake_done #(
      .GroupTags(GroupTags)
  ) u_done (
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
      .fence_done_lost_i (fence_done_lost_i),
      .retire_o          (retire),
      .bcast_valid_i     (bcast_valid),
      .bcast_tag_i       (bcast_tag),
      .table_valid_i     (table_valid),
      .table_op_i        (table_op),
      .read_done_valid_o (read_done_valid),
      .read_done_tag_o   (read_done_tag),
      .read_done_index_o (read_done_index),
      .read_done_status_o(read_done_status),
      .read_done_place_o (read_done_place),
      .map_failed_valid_o(map_failed_valid),
      .map_failed_tag_o  (map_failed_tag),
      .map_failed_index_o(map_failed_index),
      .cpl_index_o       (cpl_index),
      .cpl_lpn_i         (cpl_lpn),
      .cpl_status_i      (cpl_status),
      .cpl_worst_i       (cpl_worst),
      .cpl_place_i       (cpl_place),
      .host_cpl_valid_o  (host_cpl_valid_o),
      .host_cpl_ready_i  (host_cpl_ready_i),
      .host_cpl_o        (host_cpl_o),
      .host_cpl_place_o  (host_cpl_place_o),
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
