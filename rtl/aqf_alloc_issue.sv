// Program queues of the pending table towards the die scheduler and the
// error handler. Full programs wait here until their units are in the channel
// store, and a summary program also waits for the buffer writes pushed ahead
// of it. Failed completions queue for the error handler, or wait in their
// slots while the queue is full.

`include "aqf_assert.svh"

module aqf_alloc_issue
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Full programs
    input  logic                issue_valid_i,
    input  stream_t             issue_stream_i,
    input  die_t                issue_die_i,
    input  pending_slot_t       issue_slot_i,
    input  logic                issue_wait_i,
    input  logic          [7:0] issue_target_i,
    input  logic          [7:0] writes_done_i,
    output logic          [2:0] issue_count_o,

    // Filling program of each stream, from its first unit
    input  logic       alloc_valid_i,
    input  stream_t    alloc_stream_i,
    input  pool_slot_t alloc_pool_i,
    input  program_t   alloc_prog_i,
    output pool_slot_t cur_pool_o    [Streams],

    // Head program, still being written into its channel store
    output die_t       head_die_o,
    output pool_slot_t head_pool_o,
    input  logic       head_writing_i,

    // Die scheduler
    output logic     prog_req_valid_o,
    input  logic     prog_req_ready_i,
    output die_req_t prog_req_o,

    // Failed completions, and fails that waited in their slots for room
    input  logic          cpl_fail_valid_i,
    output logic          fail_room_o,
    input  stream_t       cpl_stream_i,
    input  die_t          cpl_die_i,
    input  pending_slot_t cpl_slot_i,
    input  pool_slot_t    cpl_pool_i,
    // Only the placement fields of a header are reported
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_hdr_t     cpl_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  plane_mask_t   cpl_fail_planes_i,
    input  logic          owed_valid_i,
    input  fail_t         owed_i,
    output logic          owed_take_o,

    // Program fails to the error handler
    output logic          fail_valid_o,
    input  logic          fail_ready_i,
    output stream_t       fail_stream_o,
    output die_t          fail_die_o,
    output pending_slot_t fail_slot_o,
    output superblock_t   fail_superblock_o,
    output page_t         fail_page_o,
    output logic          fail_summary_o,
    output plane_mask_t   fail_planes_o,
    output pool_slot_t    fail_pool_o
);

  localparam int unsigned IssueDepth = 4;

  typedef struct packed {
    stream_t       stream;
    die_t          die;
    pending_slot_t slot;
    pool_slot_t    pool;
    program_t      prog;
    logic          wait_writes;
    logic [7:0]    target;
  } issue_t;

  // Pool slot and program fields of each stream's filling program
  pool_slot_t cur_pool_q[Streams];
  program_t   cur_prog_q[Streams];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        cur_pool_q[s] <= '0;
        cur_prog_q[s] <= '0;
      end
    end else if (alloc_valid_i) begin
      cur_pool_q[alloc_stream_i] <= alloc_pool_i;
      cur_prog_q[alloc_stream_i] <= alloc_prog_i;
    end
  end

  assign cur_pool_o = cur_pool_q;

  // Issue queue
  logic issue_out_valid;
  logic issue_out_ready;
  issue_t issue_out;
  logic issue_go;
  logic issue_push_ready;
  logic req_valid_q;
  die_req_t req_q;
  logic [2:0] issue_fill;

  aqf_fifo #(
      .T    (issue_t),
      .Depth(IssueDepth)
  ) u_issue_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(issue_valid_i),
      .in_ready_o(issue_push_ready),
      .in_data_i(
      '{
          stream: issue_stream_i,
          die: issue_die_i,
          slot: issue_slot_i,
          pool: cur_pool_q[issue_stream_i],
          prog: cur_prog_q[issue_stream_i],
          wait_writes: issue_wait_i,
          target: issue_target_i
      }
      ),
      .out_valid_o(issue_out_valid),
      .out_ready_i(issue_out_ready),
      .out_data_o(issue_out),
      .count_o(issue_fill)
  );

  assign issue_count_o = 3'(issue_fill);

  // A program leaves once its units are in the store, and a summary once
  // every buffer write pushed before it was taken
  logic [7:0] writes_ahead;
  assign writes_ahead = issue_out.target - writes_done_i;
  assign head_die_o = issue_out.die;
  assign head_pool_o = issue_out.pool;
  assign issue_go = issue_out_valid && (!req_valid_q || prog_req_ready_i) && !head_writing_i &&
                    (!issue_out.wait_writes || writes_ahead[7] || (writes_ahead == '0));
  assign issue_out_ready = issue_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (issue_go) begin
        req_valid_q <= 1'b1;
        req_q <= '{
            cls:
            (
            issue_out.stream == StreamHot || issue_out.stream == StreamCold
            ) ?
            ClassHostProg
            :
            ClassGcProg,
            die: issue_out.die,
            planes: issue_out.prog.planes,
            block: issue_out.prog.superblock,
            page: issue_out.prog.page,
            unit: '0,
            count: issue_out.prog.count,
            to_host: 1'b0,
            handle: handle_t'({issue_out.stream, issue_out.slot}),
            ctx: die_ctx_t'({issue_out.pool, issue_out.stream, issue_out.die, issue_out.slot})
        };
      end else if (prog_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign prog_req_valid_o = req_valid_q;
  assign prog_req_o       = req_q;

  // Program fails. A fail that finds the queue full waits in its slot, so
  // completions never wait for the error handler, and joins the queue in a
  // cycle without a direct push.
  fail_t fail_in;
  fail_t fail_out;
  logic  fail_room;

  assign owed_take_o = owed_valid_i && !cpl_fail_valid_i && fail_room;
  assign fail_room_o = fail_room;
  assign fail_in = cpl_fail_valid_i ?
      '{
          stream: cpl_stream_i,
          die: cpl_die_i,
          slot: cpl_slot_i,
          pool: cpl_pool_i,
          superblock: cpl_hdr_i.superblock,
          page: cpl_hdr_i.page,
          summary: cpl_hdr_i.summary,
          planes: cpl_fail_planes_i
      }
      : owed_i;

  aqf_fifo #(
      .T    (fail_t),
      .Depth(4)
  ) u_fail_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i((cpl_fail_valid_i && fail_room) || owed_take_o),
      .in_ready_o(fail_room),
      .in_data_i(fail_in),
      .out_valid_o(fail_valid_o),
      .out_ready_i(fail_ready_i),
      .out_data_o(fail_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fail_stream_o     = fail_out.stream;
  assign fail_die_o        = fail_out.die;
  assign fail_slot_o       = fail_out.slot;
  assign fail_superblock_o = fail_out.superblock;
  assign fail_page_o       = fail_out.page;
  assign fail_summary_o    = fail_out.summary;
  assign fail_planes_o     = fail_out.planes;
  assign fail_pool_o       = fail_out.pool;

  `AQF_ASSERT_KNOWN(issue_push_valid_known, {issue_valid_i, cpl_fail_valid_i, owed_valid_i}, clk_i,
                    rst_ni)
  `AQF_ASSERT_HANDSHAKE(pend_prog_req, prog_req_valid_o, prog_req_ready_i, prog_req_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_KNOWN(pend_prog_req_valid_known, prog_req_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pend_issue_full, issue_valid_i, !issue_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(pend_fail, fail_valid_o, fail_ready_i, fail_out, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pend_fail_valid_known, fail_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pend_fail_full, owed_take_o, !fail_room, clk_i, rst_ni)

endmodule
