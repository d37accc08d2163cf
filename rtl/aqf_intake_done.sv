// Completion side of the intake. Unit completions are counted per tag and
// the read status is kept, and a command retires from the hazard table with
// its last unit. The host completion is released by the retire broadcast,
// picked round-robin from the pending tags and built from the tag's state,
// which stays unchanged until the host takes it.

`include "aqf_assert.svh"

module aqf_intake_done
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,

    // Command accepted at the host port
    input logic cmd_accept_i,
    input tag_t cmd_tag_i,

    // Command at insertion
    input logic    ins_valid_i,
    input logic    ins_abort_i,
    input tag_t    ins_tag_i,
    input length_t ins_length_i,

    // Unit completions
    input  logic        unit_done_valid_i,
    output logic        unit_done_ready_o,
    input  unit_done_t  unit_done_i,
    input  logic        wr_rsp_valid_i,
    output logic        wr_rsp_ready_o,
    input  tag_t        wr_rsp_tag_i,
    input  unit_index_t wr_rsp_index_i,
    input  logic        wr_rsp_failed_i,
    input  logic        trim_rsp_valid_i,
    output logic        trim_rsp_ready_o,
    input  tag_t        trim_rsp_tag_i,
    input  unit_index_t trim_rsp_index_i,
    input  logic        trim_rsp_failed_i,
    input  logic        fence_done_valid_i,
    output logic        fence_done_ready_o,
    input  tag_t        fence_done_tag_i,

    // Hazard table
    output logic     [Tags-1:0] retire_o,
    input  logic                bcast_valid_i,
    input  tag_t                bcast_tag_i,
    input  logic     [Tags-1:0] table_valid_i,
    input  host_op_e            table_op_i   [Tags],

    // First LPN of every tag
    input host_lpn_t lpn_i[Tags],

    // Host completions
    output logic      host_cpl_valid_o,
    input  logic      host_cpl_ready_i,
    output host_cpl_t host_cpl_o,

    output logic idle_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    logic valid;
    tag_t tag;
  } unit_event_t;

  // Unit completions
  unit_event_t                      read_done_q;
  unit_index_t                      read_index_q;
  unit_status_e                     read_status_q;
  unit_event_t                      write_done_q;
  unit_event_t                      trim_done_q;
  logic         [              1:0] map_failed_q;
  tag_t                             map_failed_tag_q  [   2];
  unit_index_t                      map_failed_index_q[   2];
  logic                             fence_done_q;
  tag_t                             fence_done_tag_q;
  logic         [         Tags-1:0] unit_hit;

  // Per-tag state
  logic         [         Tags-1:0] busy_q;
  logic         [         Tags-1:0] cpl_pending_q;
  length_t                          remaining_q       [Tags];
  cpl_status_e                      status_q          [Tags];
  unit_index_t                      worst_q           [Tags];
  logic         [         Tags-1:0] released;

  // Host completions
  logic                             cpl_any;
  logic                             cpl_pick;
  logic         [         Tags-1:0] cpl_grant;
  tag_t                             cpl_index;
  logic                             cpl_build_q;
  tag_t                             cpl_tag_q;
  host_cpl_t                        cpl_built;
  logic                             cpl_in_ready;
  logic         [OutCountWidth-1:0] cpl_count;

  assign trim_rsp_ready_o   = alive_i;
  assign wr_rsp_ready_o     = alive_i;
  assign fence_done_ready_o = alive_i;
  assign unit_done_ready_o  = alive_i;

  // Unit completions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q      <= '0;
      read_index_q     <= '0;
      read_status_q    <= UnitOk;
      write_done_q     <= '0;
      trim_done_q      <= '0;
      fence_done_q     <= 1'b0;
      fence_done_tag_q <= '0;
      map_failed_q     <= '0;
    end else begin
      read_done_q <= '{valid: unit_done_valid_i && unit_done_ready_o, tag: unit_done_i.dest.tag};
      read_index_q <= unit_done_i.dest.index;
      read_status_q <= unit_done_i.status;
      write_done_q <= '{valid: wr_rsp_valid_i && wr_rsp_ready_o, tag: wr_rsp_tag_i};
      trim_done_q <= '{valid: trim_rsp_valid_i && trim_rsp_ready_o, tag: trim_rsp_tag_i};
      fence_done_q <= fence_done_valid_i && fence_done_ready_o;
      fence_done_tag_q <= fence_done_tag_i;
      map_failed_q[0] <= wr_rsp_valid_i && wr_rsp_ready_o && wr_rsp_failed_i;
      map_failed_q[1] <= trim_rsp_valid_i && trim_rsp_ready_o && trim_rsp_failed_i;
    end
  end

  always_ff @(posedge clk_i) begin
    map_failed_tag_q[0]   <= wr_rsp_tag_i;
    map_failed_index_q[0] <= wr_rsp_index_i;
    map_failed_tag_q[1]   <= trim_rsp_tag_i;
    map_failed_index_q[1] <= trim_rsp_index_i;
  end

  // Each tag has one type, so it sees at most one unit completion a cycle.
  always_comb begin
    for (int unsigned i = 0; i < Tags; i++) begin
      unit_hit[i] = (read_done_q.valid && (read_done_q.tag == tag_t'(i))) ||
          (write_done_q.valid && (write_done_q.tag == tag_t'(i))) ||
          (trim_done_q.valid && (trim_done_q.tag == tag_t'(i)));
      retire_o[i] = (unit_hit[i] && (remaining_q[i] == length_t'(1))) ||
          (fence_done_q && (fence_done_tag_q == tag_t'(i)));
    end
  end

  // Per-tag command state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Tags; i++) begin
        remaining_q[i] <= '0;
        status_q[i]    <= CplOk;
        worst_q[i]     <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Tags; i++) begin
        if (unit_hit[i]) begin
          remaining_q[i] <= remaining_q[i] - 1'b1;
        end
      end

      // Worst read status, lowest unit first, internal error above all
      if (read_done_q.valid) begin
        if ((read_status_q == UnitInternalError) &&
            ((status_q[read_done_q.tag] != CplInternalError) ||
             (read_index_q < worst_q[read_done_q.tag]))) begin
          status_q[read_done_q.tag] <= CplInternalError;
          worst_q[read_done_q.tag]  <= read_index_q;
        end else if ((read_status_q == UnitUncorrectable) &&
            (status_q[read_done_q.tag] != CplInternalError) &&
            ((status_q[read_done_q.tag] != CplUncorrectable) ||
             (read_index_q < worst_q[read_done_q.tag]))) begin
          status_q[read_done_q.tag] <= CplUncorrectable;
          worst_q[read_done_q.tag]  <= read_index_q;
        end else if ((read_status_q == UnitUnmapped) &&
                     ((status_q[read_done_q.tag] == CplOk) ||
                      ((status_q[read_done_q.tag] == CplUnmapped) &&
                       (read_index_q < worst_q[read_done_q.tag])))) begin
          status_q[read_done_q.tag] <= CplUnmapped;
          worst_q[read_done_q.tag]  <= read_index_q;
        end
      end

      // Map updates that could not be made. A write and a trim have
      // different tags, so the two never meet.
      for (int unsigned e = 0; e < 2; e++) begin
        if (map_failed_q[e] &&
            ((status_q[map_failed_tag_q[e]] != CplInternalError) ||
             (map_failed_index_q[e] < worst_q[map_failed_tag_q[e]]))) begin
          status_q[map_failed_tag_q[e]] <= CplInternalError;
          worst_q[map_failed_tag_q[e]]  <= map_failed_index_q[e];
        end
      end

      if (ins_valid_i) begin
        remaining_q[ins_tag_i] <= ins_abort_i ? '0 : ins_length_i;
        status_q[ins_tag_i]    <= ins_abort_i ? CplAborted : CplOk;
        worst_q[ins_tag_i]     <= '0;
      end
    end
  end

  // Tags in flight and pending completions
  // A completion is released by the retire broadcast, so the host cannot
  // reuse the tag while the broadcast is still queued. An aborted command
  // never enters the table and is released at insertion.
  always_comb begin
    released = '0;
    if (bcast_valid_i) begin
      released[bcast_tag_i] = 1'b1;
    end
    if (ins_valid_i && ins_abort_i) begin
      released[ins_tag_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      cpl_pending_q <= '0;
    end else begin
      cpl_pending_q <= (cpl_pending_q & ~(cpl_pick ? cpl_grant : '0)) | released;

      if (host_cpl_valid_o && host_cpl_ready_i) begin
        busy_q[host_cpl_o.tag] <= 1'b0;
      end
      if (cmd_accept_i) begin
        busy_q[cmd_tag_i] <= 1'b1;
      end
    end
  end

  assign idle_o = (busy_q == '0);

  // Host completions
  // A pending tag is picked when the output queue has room, and its LPN is
  // formed in the next cycle.
  assign cpl_pick = cpl_any &&
      ((cpl_count + OutCountWidth'(cpl_build_q)) < OutCountWidth'(OutDepth));

  aqf_intake_pick #(
      .Width(Tags)
  ) u_cpl_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(cpl_pending_q),
      .advance_i(cpl_pick),
      .valid_o  (cpl_any),
      .grant_o  (cpl_grant),
      .index_o  (cpl_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_build_q <= 1'b0;
      cpl_tag_q   <= '0;
    end else begin
      cpl_build_q <= cpl_pick;
      if (cpl_pick) begin
        cpl_tag_q <= cpl_index;
      end
    end
  end

  assign cpl_built = '{
          tag: cpl_tag_q,
          status: status_q[cpl_tag_q],
          lpn: lpn_i[cpl_tag_q] + HostLpnWidth'(worst_q[cpl_tag_q])
      };

  aqf_fifo #(
      .T    (host_cpl_t),
      .Depth(OutDepth)
  ) u_cpl_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_build_q),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_built),
      .out_valid_o(host_cpl_valid_o),
      .out_ready_i(host_cpl_ready_i),
      .out_data_o (host_cpl_o),
      .count_o    (cpl_count)
  );

  // Host protocol: a tag is reused only after its completion was taken
  `AQF_ASSERT(done_tag_free, !cmd_accept_i || !busy_q[cmd_tag_i], clk_i, rst_ni)

  // Unit completions match commands in the table
  `AQF_ASSERT(
      done_read_match,
      !read_done_q.valid || (table_valid_i[read_done_q.tag] && (table_op_i[read_done_q.tag] == HostRead) && (remaining_q[read_done_q.tag] != '0)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      done_write_match,
      !write_done_q.valid || (table_valid_i[write_done_q.tag] && (table_op_i[write_done_q.tag] == HostWrite) && (remaining_q[write_done_q.tag] != '0)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      done_trim_match,
      !trim_done_q.valid || (table_valid_i[trim_done_q.tag] && (table_op_i[trim_done_q.tag] == HostTrim) && (remaining_q[trim_done_q.tag] != '0)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      done_fence_match,
      !fence_done_q || (table_valid_i[fence_done_tag_q] && (table_op_i[fence_done_tag_q] == HostFlush)),
      clk_i, rst_ni)

  // Pending completions and the table
  `AQF_ASSERT_NEVER_FULL_PUSH(done_cpl_out_full, cpl_build_q, !cpl_in_ready, clk_i, rst_ni)
  `AQF_ASSERT(done_pending_busy, (cpl_pending_q & ~busy_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(done_table_busy, (table_valid_i & ~busy_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(done_release_once, (released & cpl_pending_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(done_pending_out_of_table, (cpl_pending_q & table_valid_i) == '0, clk_i, rst_ni)

endmodule
