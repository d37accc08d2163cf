// Error handler. Program fails from the allocator are taken one block at a
// time: the open superblock's plane mask is cleared, the units of the failed
// planes are re-issued, and once every program placed on the block has ended
// and every re-issue swap has returned, the block's buffered summary is
// scrubbed by GC and the block is retired. Every error event also leaves one
// record on the log stream.

`include "aqf_assert.svh"

module aqf_errhdl
  import aqf_pkg::*;
#(
    parameter int unsigned LogDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Program fails from the allocator
    input  logic          fail_valid_i,
    output logic          fail_ready_o,
    input  stream_t       fail_stream_i,
    input  die_t          fail_die_i,
    input  pending_slot_t fail_slot_i,
    input  superblock_t   fail_superblock_i,
    input  page_t         fail_page_i,
    input  logic          fail_summary_i,
    input  plane_mask_t   fail_planes_i,

    // Plane-mask clear in the allocator
    output logic        clear_valid_o,
    input  logic        clear_ready_i,
    output stream_t     clear_stream_o,
    output superblock_t clear_superblock_o,
    output die_t        clear_die_o,
    output plane_mask_t clear_planes_o,
    input  logic        clear_table_ok_i,
    input  handle_t     clear_handles_i   [Planes][SummaryHandles],

    // Re-issue of the failed slot
    output logic          reissue_valid_o,
    input  logic          reissue_ready_i,
    output stream_t       reissue_stream_o,
    output die_t          reissue_die_o,
    output pending_slot_t reissue_slot_o,
    input  logic          reissue_done_valid_i,
    output logic          reissue_done_ready_o,
    input  handle_t       reissue_handles_i   [Planes][SummaryHandles],

    // Slots still held on the block
    output stream_t     query_stream_o,
    output die_t        query_die_o,
    output superblock_t query_superblock_o,
    output plane_mask_t query_planes_o,
    input  logic        query_busy_i,

    // Re-issue swaps, passed through to the map engine and counted
    input  logic     alloc_map_valid_i,
    output logic     alloc_map_ready_o,
    input  map_req_t alloc_map_i,
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    // Only the arrival of a swap result matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t map_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scrub by GC
    output logic        scrub_valid_o,
    input  logic        scrub_ready_i,
    output superblock_t scrub_superblock_o,
    output die_t        scrub_die_o,
    output plane_mask_t scrub_planes_o,
    output handle_t     scrub_handles_o   [Planes][SummaryHandles],
    input  logic        scrub_done_i,

    // Retire to the block manager
    output logic    retire_valid_o,
    input  logic    retire_ready_i,
    output retire_t retire_o,

    // Superblock close, held while its failed block is handled
    input  logic        closed_valid_i,
    output logic        closed_ready_o,
    input  superblock_t closed_i,
    output logic        closed_valid_o,
    input  logic        closed_ready_i,
    output superblock_t closed_o,

    // Other error events, one-cycle pulses
    input logic      erase_fail_valid_i,
    input retire_t   erase_fail_i,
    input logic      lost_valid_i,
    // The unit field is not part of a record
    /* verilator lint_off UNUSEDSIGNAL */
    input pua_t      lost_pua_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input host_lpn_t lost_lpn_i,
    input logic      host_error_valid_i,
    input host_lpn_t host_error_lpn_i,

    // Error log
    output logic               log_valid_o,
    input  logic               log_ready_i,
    output err_record_t        log_o,
    output logic        [31:0] log_overflow_o
);

  localparam int unsigned SwapCountWidth = 8;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqClear,
    SeqReissue,
    SeqReissueWait,
    SeqQuiet,
    SeqScrub,
    SeqScrubWait,
    SeqRetire
  } seq_state_e;

  // Block being handled
  seq_state_e                         state_q;
  stream_t                            stream_q;
  die_t                               die_q;
  pending_slot_t                      slot_q;
  superblock_t                        superblock_q;
  logic                               summary_q;
  plane_mask_t                        fail_q;
  plane_mask_t                        planes_q;
  logic                               table_ok_q;
  handle_t                            handles_q      [Planes][SummaryHandles];
  logic                               take_fail;
  logic                               log_fail_ready;
  logic                               same_block;
  logic                               lost_summary;

  // Re-issue swaps in flight
  logic          [SwapCountWidth-1:0] swaps_q;
  logic                               swap_issue;

  assign map_req_valid_o   = alloc_map_valid_i;
  assign alloc_map_ready_o = map_req_ready_i;
  assign map_req_o         = alloc_map_i;
  assign map_rsp_ready_o   = 1'b1;
  assign swap_issue        = alloc_map_valid_i && map_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swaps_q <= '0;
    end else begin
      swaps_q <= swaps_q + SwapCountWidth'(swap_issue) - SwapCountWidth'(map_rsp_valid_i);
    end
  end

  // A fail is taken when idle, or while waiting on a block for a second fail
  // of that block, whose slot would otherwise keep the block busy for good
  assign same_block = (fail_superblock_i == superblock_q) && (fail_die_i == die_q) &&
                      (fail_stream_i == stream_q);
  assign take_fail = fail_valid_i && log_fail_ready &&
                     ((state_q == SeqIdle) || ((state_q == SeqQuiet) && same_block));
  assign fail_ready_o = take_fail;

  // Quiet: no program left on the block and every re-issue swap answered,
  // including those still queued in the allocator. The failed slot leaves
  // the lookups only once its swaps are answered.
  logic quiet;
  logic swaps_answered;
  assign swaps_answered = (swaps_q == '0) && !alloc_map_valid_i;
  assign quiet = !query_busy_i && swaps_answered;
  assign lost_summary = (state_q == SeqQuiet) && quiet && !table_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SeqIdle;
      stream_q     <= '0;
      die_q        <= '0;
      slot_q       <= '0;
      superblock_q <= '0;
      summary_q    <= 1'b0;
      fail_q       <= '0;
      planes_q     <= '0;
      table_ok_q   <= 1'b0;
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        for (int unsigned index = 0; index < SummaryHandles; index++) begin
          handles_q[plane][index] <= '0;
        end
      end
    end else begin
      case (state_q)
        SeqIdle, SeqQuiet: begin
          if (take_fail) begin
            stream_q     <= fail_stream_i;
            die_q        <= fail_die_i;
            slot_q       <= fail_slot_i;
            superblock_q <= fail_superblock_i;
            summary_q    <= fail_summary_i;
            fail_q       <= fail_planes_i;
            if (state_q == SeqIdle) begin
              planes_q   <= fail_planes_i;
              table_ok_q <= 1'b0;
            end else begin
              planes_q <= planes_q | fail_planes_i;
            end
            state_q <= SeqClear;
          end else if ((state_q == SeqQuiet) && quiet) begin
            state_q <= table_ok_q ? SeqScrub : SeqRetire;
          end
        end
        SeqClear: begin
          if (clear_ready_i) begin
            // Handles of blocks cleared earlier are kept
            for (int unsigned plane = 0; plane < Planes; plane++) begin
              if (fail_q[plane] && !summary_q) begin
                handles_q[plane] <= clear_handles_i[plane];
              end
            end
            if (!summary_q) begin
              table_ok_q <= clear_table_ok_i || (table_ok_q && ((planes_q & ~fail_q) != '0));
            end
            state_q <= SeqReissue;
          end
        end
        SeqReissue: begin
          if (reissue_ready_i) begin
            state_q <= SeqReissueWait;
          end
        end
        SeqReissueWait: begin
          if (reissue_done_valid_i && swaps_answered) begin
            // A failed summary program carries the block's summary handles
            if (summary_q) begin
              for (int unsigned plane = 0; plane < Planes; plane++) begin
                if (fail_q[plane]) begin
                  handles_q[plane] <= reissue_handles_i[plane];
                end
              end
              table_ok_q <= 1'b1;
            end
            state_q <= SeqQuiet;
          end
        end
        SeqScrub: begin
          if (scrub_ready_i) begin
            state_q <= SeqScrubWait;
          end
        end
        SeqScrubWait: begin
          if (scrub_done_i) begin
            state_q <= SeqRetire;
          end
        end
        default: begin
          if (retire_ready_i) begin
            state_q <= SeqIdle;
          end
        end
      endcase
    end
  end

  assign clear_valid_o        = (state_q == SeqClear);
  assign clear_stream_o       = stream_q;
  assign clear_superblock_o   = superblock_q;
  assign clear_die_o          = die_q;
  assign clear_planes_o       = fail_q;

  assign reissue_valid_o      = (state_q == SeqReissue);
  assign reissue_stream_o     = stream_q;
  assign reissue_die_o        = die_q;
  assign reissue_slot_o       = slot_q;
  assign reissue_done_ready_o = (state_q == SeqReissueWait) && swaps_answered;

  assign query_stream_o       = stream_q;
  assign query_die_o          = die_q;
  assign query_superblock_o   = superblock_q;
  assign query_planes_o       = planes_q;

  assign scrub_valid_o        = (state_q == SeqScrub);
  assign scrub_superblock_o   = superblock_q;
  assign scrub_die_o          = die_q;
  assign scrub_planes_o       = planes_q;
  assign scrub_handles_o      = handles_q;

  assign retire_valid_o       = (state_q == SeqRetire);
  assign retire_o             = '{superblock: superblock_q, die: die_q, planes: planes_q};

  // Close gate. The close of the superblock being handled is taken into a
  // holding register and sent on after its retire. Holding it in the
  // allocator instead would stop every other close, and with them the
  // streams and GC that the scrub waits for.
  logic        close_match;
  logic        pass_valid;
  logic        held_q;
  superblock_t held_sb_q;
  logic        held_free;
  logic        send_held;
  logic        send_held_q;

  assign close_match    = (state_q != SeqIdle) && (closed_i == superblock_q);
  assign pass_valid     = closed_valid_i && !close_match;
  assign held_free      = held_q && !((state_q != SeqIdle) && (held_sb_q == superblock_q));
  assign send_held      = send_held_q || (held_free && !pass_valid);

  assign closed_valid_o = send_held || pass_valid;
  assign closed_o       = send_held ? held_sb_q : closed_i;
  assign closed_ready_o = !send_held && (close_match ? !held_q : closed_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      held_sb_q   <= '0;
      send_held_q <= 1'b0;
    end else begin
      if (send_held && closed_ready_i) begin
        held_q      <= 1'b0;
        send_held_q <= 1'b0;
      end else if (send_held) begin
        send_held_q <= 1'b1;
      end
      if (closed_valid_i && closed_ready_o && close_match) begin
        held_q    <= 1'b1;
        held_sb_q <= closed_i;
      end
    end
  end

  // Log sources: program fails wait for room, pulses are queued and counted
  // when their queue is full
  localparam int unsigned Sources = 5;
  localparam int unsigned PulseDepth = 2;

  logic        [Sources-1:0] source_valid;
  logic        [Sources-1:0] source_ready;
  err_record_t               source_record[Sources];
  logic        [Sources-1:0] pulse_push;
  logic        [Sources-1:0] pulse_room;
  err_record_t               pulse_record [Sources];
  logic                      log_in_valid;
  logic                      log_in_ready;
  err_record_t               log_in;

  always_comb begin
    pulse_push = '0;
    pulse_push[0] = take_fail;
    pulse_push[1] = erase_fail_valid_i;
    pulse_push[2] = lost_valid_i;
    pulse_push[3] = lost_summary;
    pulse_push[4] = host_error_valid_i;
    pulse_record[0] = '{
        kind: ErrProgramFail,
        die: fail_die_i,
        planes: fail_planes_i,
        block: fail_superblock_i,
        page: fail_page_i,
        lpn: '0
    };
    pulse_record[1] = '{
        kind: ErrEraseFail,
        die: erase_fail_i.die,
        planes: erase_fail_i.planes,
        block: erase_fail_i.superblock,
        page: '0,
        lpn: '0
    };
    pulse_record[2] = '{
        kind: ErrGcLost,
        die: lost_pua_i.die,
        planes: plane_mask_t'(1) << lost_pua_i.plane,
        block: lost_pua_i.superblock,
        page: lost_pua_i.page,
        lpn: lost_lpn_i
    };
    pulse_record[3] = '{
        kind: ErrSummaryLost,
        die: die_q,
        planes: planes_q,
        block: superblock_q,
        page: page_t'(SummaryPage),
        lpn: '0
    };
    pulse_record[4] = '{
        kind: ErrHostUncorrectable,
        die: '0,
        planes: '0,
        block: '0,
        page: '0,
        lpn: host_error_lpn_i
    };
  end

  assign log_fail_ready = pulse_room[0];

  for (genvar source = 0; source < Sources; source++) begin : g_source
    aqf_fifo #(
        .T    (err_record_t),
        .Depth(PulseDepth)
    ) u_source (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (pulse_push[source]),
        .in_ready_o (pulse_room[source]),
        .in_data_i  (pulse_record[source]),
        .out_valid_o(source_valid[source]),
        .out_ready_i(source_ready[source]),
        .out_data_o (source_record[source]),
        /* verilator lint_off PINCONNECTEMPTY */
        // Fill level not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  aqf_rr_arb #(
      .T     (err_record_t),
      .Inputs(Sources)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (source_valid),
      .in_ready_o (source_ready),
      .in_data_i  (source_record),
      .out_valid_o(log_in_valid),
      .out_ready_i(log_in_ready),
      .out_data_o (log_in),
      /* verilator lint_off PINCONNECTEMPTY */
      // Source index not needed
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aqf_fifo #(
      .T    (err_record_t),
      .Depth(LogDepth)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (log_in_valid),
      .in_ready_o (log_in_ready),
      .in_data_i  (log_in),
      .out_valid_o(log_valid_o),
      .out_ready_i(log_ready_i),
      .out_data_o (log_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Records lost at a full pulse queue
  logic [31:0] overflow_q;
  logic [ 2:0] dropped;

  assign dropped = 3'(pulse_push[1] && !pulse_room[1]) + 3'(pulse_push[2] && !pulse_room[2]) +
                   3'(pulse_push[3] && !pulse_room[3]) + 3'(pulse_push[4] && !pulse_room[4]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if ((dropped != '0) && (overflow_q != '1)) begin
      overflow_q <= overflow_q + 32'(dropped);
    end
  end

  assign log_overflow_o = overflow_q;

  `AQF_ASSERT_HANDSHAKE(errhdl_clear, clear_valid_o, clear_ready_i, {
                        clear_stream_o, clear_superblock_o, clear_die_o, clear_planes_o}, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_reissue, reissue_valid_o, reissue_ready_i, {
                        reissue_stream_o, reissue_die_o, reissue_slot_o}, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_scrub, scrub_valid_o, scrub_ready_i, {
                        scrub_superblock_o, scrub_die_o, scrub_planes_o}, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_retire, retire_valid_o, retire_ready_i, retire_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_log, log_valid_o, log_ready_i, log_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(errhdl_valids_known, {clear_valid_o, reissue_valid_o, scrub_valid_o,
                                          retire_valid_o, log_valid_o, closed_valid_o, fail_ready_o
                    }, clk_i, rst_ni)
  `AQF_ASSERT(errhdl_swap_underflow, map_rsp_valid_i |-> (swaps_q != '0), clk_i, rst_ni)
  `AQF_ASSERT(errhdl_swap_overflow, swap_issue |-> (swaps_q != '1), clk_i, rst_ni)
  `AQF_ASSERT(errhdl_fail_has_planes, (fail_valid_i && fail_ready_o) |-> (fail_planes_i != '0),
              clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_closed, closed_valid_o, closed_ready_i, closed_o, clk_i, rst_ni)
  `AQF_ASSERT(errhdl_held_once, (closed_valid_i && closed_ready_o && close_match) |-> !held_q,
              clk_i, rst_ni)
  `AQF_ASSERT(errhdl_lost_summary_room, lost_summary |-> pulse_room[3], clk_i, rst_ni)

endmodule
