// Completion side of the intake. Unit completions are counted per tag, and a
// command retires from the hazard table with its last unit. The retire
// broadcast releases the host completion, and each bank of 64 tags picks its
// released tags into a slot with their status and LPN. The slots take turns
// into the completion queue.

`include "aqf_assert.svh"

module aqf_intake_done
  import aqf_pkg::*;
#(
    parameter int unsigned GroupTags = 64,
    localparam int unsigned Groups = Tags / GroupTags,
    localparam int unsigned IndexWidth = $clog2(GroupTags),
    localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1
) (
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
    input  logic        fence_done_lost_i,

    // Hazard table
    output logic     [Tags-1:0] retire_o,
    input  logic                bcast_valid_i,
    input  tag_t                bcast_tag_i,
    input  logic     [Tags-1:0] table_valid_i,
    input  host_op_e            table_op_i   [Tags],

    // Read results to the tag banks
    output logic         read_done_valid_o,
    output tag_t         read_done_tag_o,
    output unit_index_t  read_done_index_o,
    output unit_status_e read_done_status_o,
    output read_place_t  read_done_place_o,

    // Map updates that failed, write then trim, and flushes over a lost
    // unit, to the tag banks
    output logic        [2:0] map_failed_valid_o,
    output tag_t              map_failed_tag_o  [3],
    output unit_index_t       map_failed_index_o[3],

    // Completion reads in the tag banks
    output logic        [IndexWidth-1:0] cpl_index_o [Groups],
    input  host_lpn_t                    cpl_lpn_i   [Groups],
    input  cpl_status_e                  cpl_status_i[Groups],
    input  unit_index_t                  cpl_worst_i [Groups],
    input  read_place_t                  cpl_place_i [Groups],

    // Host completions, with the place of the worst unit read for the log
    output logic        host_cpl_valid_o,
    input  logic        host_cpl_ready_i,
    output host_cpl_t   host_cpl_o,
    output read_place_t host_cpl_place_o,

    output logic idle_o
);

  localparam int unsigned OutDepth = 4;

  typedef logic [GroupWidth-1:0] group_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
  } unit_event_t;

  typedef struct packed {
    tag_t        tag;
    cpl_status_e status;
    host_lpn_t   lpn;
    unit_index_t worst;
    read_place_t place;
  } slot_t;

  typedef struct packed {
    host_cpl_t   cpl;
    read_place_t place;
  } cpl_out_t;

  // Unit completions
  unit_event_t                              read_done_q;
  unit_index_t                              read_index_q;
  unit_status_e                             read_status_q;
  read_place_t                              read_place_q;
  unit_event_t                              write_done_q;
  unit_event_t                              trim_done_q;
  logic         [       2:0]                map_failed_q;
  tag_t                                     map_failed_tag_q  [     3];
  unit_index_t                              map_failed_index_q[     3];
  logic                                     fence_done_q;
  tag_t                                     fence_done_tag_q;
  logic         [  Tags-1:0]                unit_hit;

  // Per-tag state
  logic         [  Tags-1:0]                busy_q;
  logic         [  Tags-1:0]                cpl_pending_q;
  length_t                                  remaining_q       [  Tags];
  logic         [  Tags-1:0]                released;

  // Group picks and slots
  logic         [Groups-1:0]                pick_valid;
  logic         [Groups-1:0][GroupTags-1:0] pick_grant;
  logic         [Groups-1:0]                slot_load;
  logic         [  Tags-1:0]                picked;
  logic         [Groups-1:0]                slot_valid_q;
  slot_t                                    slot_q            [Groups];
  logic         [Groups-1:0]                slot_take;
  logic                                     slot_any;
  logic         [Groups-1:0]                slot_grant;
  group_t                                   slot_index;

  // Host completions
  cpl_out_t                                 cpl_built;
  cpl_out_t                                 cpl_out;
  logic                                     cpl_push;
  logic                                     cpl_in_ready;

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
      read_place_q     <= '0;
      write_done_q     <= '0;
      trim_done_q      <= '0;
      fence_done_q     <= 1'b0;
      fence_done_tag_q <= '0;
      map_failed_q     <= '0;
    end else begin
      read_done_q <= '{valid: unit_done_valid_i && unit_done_ready_o, tag: unit_done_i.dest.tag};
      read_index_q <= unit_done_i.dest.index;
      read_status_q <= unit_done_i.status;
      read_place_q <= unit_done_i.place;
      write_done_q <= '{valid: wr_rsp_valid_i && wr_rsp_ready_o, tag: wr_rsp_tag_i};
      trim_done_q <= '{valid: trim_rsp_valid_i && trim_rsp_ready_o, tag: trim_rsp_tag_i};
      fence_done_q <= fence_done_valid_i && fence_done_ready_o;
      fence_done_tag_q <= fence_done_tag_i;
      map_failed_q[0] <= wr_rsp_valid_i && wr_rsp_ready_o && wr_rsp_failed_i;
      map_failed_q[1] <= trim_rsp_valid_i && trim_rsp_ready_o && trim_rsp_failed_i;
      map_failed_q[2] <= fence_done_valid_i && fence_done_ready_o && fence_done_lost_i;
    end
  end

  always_ff @(posedge clk_i) begin
    map_failed_tag_q[0]   <= wr_rsp_tag_i;
    map_failed_index_q[0] <= wr_rsp_index_i;
    map_failed_tag_q[1]   <= trim_rsp_tag_i;
    map_failed_index_q[1] <= trim_rsp_index_i;
    map_failed_tag_q[2]   <= fence_done_tag_i;
    map_failed_index_q[2] <= '0;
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

  // Unit counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Tags; i++) begin
        remaining_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Tags; i++) begin
        if (unit_hit[i]) begin
          remaining_q[i] <= remaining_q[i] - 1'b1;
        end
      end
      if (ins_valid_i) begin
        remaining_q[ins_tag_i] <= ins_abort_i ? '0 : ins_length_i;
      end
    end
  end

  // Read results, for the worst status in the banks
  assign read_done_valid_o  = read_done_q.valid;
  assign read_done_tag_o    = read_done_q.tag;
  assign read_done_index_o  = read_index_q;
  assign read_done_status_o = read_status_q;
  assign read_done_place_o  = read_place_q;
  assign map_failed_valid_o = map_failed_q;
  assign map_failed_tag_o   = map_failed_tag_q;
  assign map_failed_index_o = map_failed_index_q;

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
      cpl_pending_q <= (cpl_pending_q & ~picked) | released;

      if (host_cpl_valid_o && host_cpl_ready_i) begin
        busy_q[host_cpl_o.tag] <= 1'b0;
      end
      if (cmd_accept_i) begin
        busy_q[cmd_tag_i] <= 1'b1;
      end
    end
  end

  assign idle_o = (busy_q == '0);

  // Group picks
  // A group picks a pending tag when its slot is free or being taken, and
  // the slot is loaded with the tag's status and LPN from the bank.
  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign slot_load[g] = pick_valid[g] && (!slot_valid_q[g] || slot_take[g]);
    assign picked[g*GroupTags+:GroupTags] = slot_load[g] ? pick_grant[g] : '0;

    aqf_intake_pick #(
        .Width(GroupTags)
    ) u_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(cpl_pending_q[g*GroupTags+:GroupTags]),
        .advance_i(slot_load[g]),
        .valid_o  (pick_valid[g]),
        .grant_o  (pick_grant[g]),
        .index_o  (cpl_index_o[g])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[g] <= 1'b0;
      end else if (slot_load[g]) begin
        slot_valid_q[g] <= 1'b1;
      end else if (slot_take[g]) begin
        slot_valid_q[g] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_load[g]) begin
        slot_q[g] <= '{
            tag: tag_t'({group_t'(g), cpl_index_o[g]}),
            status: cpl_status_i[g],
            lpn: cpl_lpn_i[g],
            worst: cpl_worst_i[g],
            place: cpl_place_i[g]
        };
      end
    end
  end

  // Slots to the completion queue, one a cycle
  assign slot_any  = (slot_valid_q != '0);
  assign cpl_push  = slot_any && cpl_in_ready;
  assign slot_take = cpl_push ? slot_grant : '0;

  aqf_intake_pick #(
      .Width(Groups)
  ) u_slot_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(slot_valid_q),
      .advance_i(cpl_in_ready),
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_o  (slot_grant),
      .index_o  (slot_index)
  );

  assign cpl_built = '{
          cpl: '{
              tag: slot_q[slot_index].tag,
              status: slot_q[slot_index].status,
              lpn: slot_q[slot_index].lpn + HostLpnWidth'(slot_q[slot_index].worst)
          },
          place: slot_q[slot_index].place
      };

  // The queue is sized by its ready alone, so its count is unused.
  /* verilator lint_off PINCONNECTEMPTY */
  aqf_fifo #(
      .T    (cpl_out_t),
      .Depth(OutDepth)
  ) u_cpl_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_push),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_built),
      .out_valid_o(host_cpl_valid_o),
      .out_ready_i(host_cpl_ready_i),
      .out_data_o (cpl_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign host_cpl_o       = cpl_out.cpl;
  assign host_cpl_place_o = cpl_out.place;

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
  for (genvar g = 0; g < Groups; g++) begin : g_slot_checks
    `AQF_ASSERT(done_slot_busy, !slot_valid_q[g] || busy_q[slot_q[g].tag], clk_i, rst_ni)
    `AQF_ASSERT(
        done_slot_released,
        !slot_valid_q[g] || (!table_valid_i[slot_q[g].tag] && !cpl_pending_q[slot_q[g].tag]), clk_i,
        rst_ni)
  end
  `AQF_ASSERT(done_pending_busy, (cpl_pending_q & ~busy_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(done_table_busy, (table_valid_i & ~busy_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(done_release_once, (released & cpl_pending_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(done_pending_out_of_table, (cpl_pending_q & table_valid_i) == '0, clk_i, rst_ni)

endmodule
