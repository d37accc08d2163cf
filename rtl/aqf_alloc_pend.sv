// Pending programs of the write allocator. Each channel has a pool of
// program slots shared by its dies and streams, kept in its own channel
// slice with the channel's unit store. This module holds what the channels
// share: the completion stage, the issue and fail queues, the durable count,
// the re-issue, takeover and late-lookup drain. It reaches a slot through
// requests broadcast to the slices and registered views selected by channel.

`include "aqf_assert.svh"

module aqf_alloc_pend
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input handle_t pad_handle_i,

    output logic init_done_o,
    input  logic enable_i,

    // Slot check for the die under each stream cursor
    input  die_t          cursor_die_i[Streams],
    output logic          start_ok_o  [Streams],
    output pending_slot_t start_slot_o[Streams],
    output logic          room_o      [Streams],

    // Slot allocation at the first unit of a program
    input logic          alloc_valid_i,
    input stream_t       alloc_stream_i,
    input die_t          alloc_die_i,
    input pending_slot_t alloc_slot_i,
    input superblock_t   alloc_superblock_i,
    input page_t         alloc_page_i,
    input logic          alloc_summary_i,
    input plane_mask_t   alloc_planes_i,
    input logic          alloc_gen_i,
    input logic          alloc_epoch_i,

    // Unit writes into the channel stores
    input logic          unit_wr_valid_i,
    input die_t          unit_wr_die_i,
    // The name fields are known here already
    /* verilator lint_off UNUSEDSIGNAL */
    input pending_addr_t unit_wr_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pending_unit_t unit_wr_data_i,
    input logic          unit_wr_owned_i,
    input carry_t        unit_wr_carry_i,
    // Re-issued unit dropped instead of placed
    input logic          carry_drop_i,
    input carry_t        carry_drop_kind_i,

    // Full programs, a summary waits for its buffer writes
    input  logic                issue_valid_i,
    input  stream_t             issue_stream_i,
    input  die_t                issue_die_i,
    input  pending_slot_t       issue_slot_i,
    input  logic                issue_wait_i,
    input  logic          [7:0] issue_target_i,
    input  logic          [7:0] writes_done_i,
    output logic          [2:0] issue_count_o,

    // Die scheduler
    output logic     prog_req_valid_o,
    input  logic     prog_req_ready_i,
    output die_req_t prog_req_o,
    input  logic     prog_cpl_valid_i,
    output logic     prog_cpl_ready_o,
    // Only the context and status of a program completion are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t prog_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          [Channels-1:0] pend_rd_en_i,
    input  pending_addr_t                pend_rd_addr_i[Channels],
    output pending_unit_t                pend_rd_data_o[Channels],

    // Passed programs
    output logic        [ 1:0] carry_idle_o,
    output logic        [31:0] gc_durable_o,
    output logic        [31:0] gc_placed_total_o,
    output logic               passed_valid_o,
    output stream_t            passed_stream_o,
    output logic               passed_gen_o,
    output logic               passed_epoch_o,
    output count_t             nand_programmed_o,
    // Map-stream data program passed
    output logic               map_pass_valid_o,
    output superblock_t        map_pass_superblock_o,
    output die_t               map_pass_die_o,
    output page_t              map_pass_page_o,
    output plane_mask_t        map_pass_planes_o,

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
    // With the handshake: the fail goes back to its slot and comes again
    input  logic          fail_defer_i,

    // Re-issue of a failed slot
    input  logic          reissue_valid_i,
    output logic          reissue_ready_o,
    input  stream_t       reissue_stream_i,
    input  die_t          reissue_die_i,
    input  pending_slot_t reissue_slot_i,
    output logic          reunit_valid_o,
    input  logic          reunit_ready_i,
    output gc_unit_t      reunit_o,
    output logic          reunit_owned_o,
    output carry_t        reunit_carry_o,
    output logic          map_failed_valid_o,
    output pua_t          map_failed_o,
    output logic          reissue_done_valid_o,
    input  logic          reissue_done_ready_i,
    output handle_t       reissue_handles_o   [Planes][SummaryHandles],

    // Takeover of the other programs on the failed blocks
    input  logic                      take_valid_i,
    output logic                      take_ready_o,
    input  stream_t                   take_stream_i,
    input  die_t                      take_die_i,
    input  superblock_t               take_superblock_i,
    input  plane_mask_t               take_planes_i,
    output logic                      take_done_valid_o,
    input  logic                      take_done_ready_i,
    output logic                      take_summary_o,
    output handle_t                   take_handles_o   [Planes][SummaryHandles],
    output logic        [Streams-1:0] take_pad_o,

    // Late-lookup drain at the read router
    output logic drain_flip_o,
    input  logic drain_done_i,

    // Slots still held on a block, for the scrub start
    input  stream_t     query_stream_i,
    input  die_t        query_die_i,
    input  superblock_t query_superblock_i,
    input  plane_mask_t query_planes_i,
    output logic        query_busy_o,

    // Pending lookup
    input  logic            pend_lookup_valid_i,
    output logic            pend_lookup_ready_o,
    input  pending_lookup_t pend_lookup_i,
    output logic            pend_result_valid_o,
    input  logic            pend_result_ready_i,
    output pending_result_t pend_result_o,

    // Copies and releases read out of the stores
    output logic          [Channels-1:0] result_valid_o,
    input  logic          [Channels-1:0] result_ready_i,
    output store_result_t                result_o      [Channels],

    output logic slots_busy_o
);

  assign init_done_o = 1'b1;

  // Slice results
  logic                               start_ok_c          [    Channels] [     Streams];
  pending_slot_t                      start_slot_c        [    Channels] [     Streams];
  logic            [    Channels-1:0] room_c;
  pool_slot_t                         pick_c              [    Channels];
  logic            [    Channels-1:0] head_writing_c;
  slot_hdr_t                          cpl_hdr_c           [    Channels];
  plane_mask_t                        cpl_taken_c         [    Channels];
  logic            [    Channels-1:0] cpl_wait_c;
  logic            [    Channels-1:0] cpl_park_c;
  slot_hdr_t                          fin_hdr_c           [    Channels];
  name_view_t                         view_c              [    Channels] [PendingSlots];
  logic            [    Channels-1:0] park_valid_c;
  name_view_t                         park_view_c         [    Channels];
  logic            [    Channels-1:0] park_held_c;
  logic            [    Channels-1:0] re_park_c;
  logic                               re_park;
  logic            [    Channels-1:0] finish_park_c;
  pool_slot_t                         re_pool_c           [    Channels];
  slot_hdr_t                          re_hdr_c            [    Channels];
  plane_mask_t                        re_fail_c           [    Channels];
  logic            [    Channels-1:0] re_rd_ready_c;
  logic            [    Channels-1:0] re_data_valid_c;
  store_entry_t                       re_data_c           [    Channels];
  logic            [    Channels-1:0] query_busy_c;
  logic            [    Channels-1:0] check_failed_c;
  logic            [    Channels-1:0] match_c;
  logic            [    Channels-1:0] copy_room;
  ticket_t                            pushed_c            [    Channels];
  ticket_t                            sent_c              [    Channels];
  logic            [    Channels-1:0] release_room;
  logic            [    Channels-1:0] busy_c;

  // Stream state
  pool_slot_t                         cur_pool            [     Streams];
  count_t                             alloc_count;
  channel_t                           alloc_channel;

  // Re-issue, takeover and query requests
  logic                               re_finish;
  logic                               re_finish_ok;
  pool_slot_t                         re_pool;
  plane_mask_t                        re_fail;
  channel_t                           re_channel;
  stream_t                            re_stream;
  die_in_channel_t                    re_die;
  pending_slot_t                      re_slot;
  logic                               re_take;
  logic                               carry_add;
  carry_t                             carry_new;
  logic                               re_rd_valid;
  store_addr_t                        re_rd_addr;
  logic                               re_open;
  logic                               take_open;
  logic            [             1:0] drained;
  stream_t                            tk_stream;
  die_in_channel_t                    tk_die;
  superblock_t                        tk_superblock;
  plane_mask_t                        tk_planes;
  channel_t                           tk_channel;
  logic                               tk_mark;
  logic            [PendingSlots-1:0] tk_mark_slots;
  plane_mask_t                        tk_mark_planes      [PendingSlots];
  pool_slot_t                         tk_mark_pool        [PendingSlots];
  logic                               tk_mark_park;
  plane_mask_t                        tk_mark_park_planes;
  pool_slot_t                         tk_mark_park_pool;
  logic                               tk_park;
  logic                               tk_finish_valid;
  logic                               tk_finish_ready;
  pool_slot_t                         tk_finish_pool;
  logic                               tk_unmark;
  pool_slot_t                         tk_unmark_pool;
  logic                               tk_done;
  logic                               tk_hide;
  logic                               recover_busy;
  stream_t                            query_stream;
  die_in_channel_t                    query_die;
  superblock_t                        query_superblock;
  plane_mask_t                        query_planes;

  // Completion stage, finish and the durable ring
  ring_index_t                        ring_tail;
  logic                               ring_room;
  logic                               cpl_load;
  channel_t                           cpl_load_channel;
  pool_slot_t                         cpl_load_pool;
  logic                               cpl_fire;
  logic                               cpl_ok;
  logic                               cpl_defer;
  channel_t                           cpl_channel;
  pool_slot_t                         cpl_pool;
  stream_t                            cpl_stream;
  die_t                               cpl_die;
  pending_slot_t                      cpl_slot;
  plane_mask_t                        cpl_fail;
  slot_hdr_t                          cpl_hdr;
  logic                               fail_room;
  logic                               fin_valid;
  channel_t                           fin_channel;
  pool_slot_t                         fin_pool;
  plane_mask_t                        fin_skip;
  logic                               finish_busy;
  pua_t                               look_pua;
  logic            [    Channels-1:0] copy_valid;
  host_dest_t                         copy_dest;

  // Stream state and the slot check of each cursor
  assign alloc_count   = program_count(alloc_summary_i, alloc_planes_i);
  assign alloc_channel = die_channel(alloc_die_i);

  for (genvar s = 0; s < Streams; s++) begin : g_start
    channel_t channel;
    assign channel         = die_channel(cursor_die_i[s]);
    assign start_ok_o[s]   = start_ok_c[channel][s];
    assign start_slot_o[s] = start_slot_c[channel][s];
    assign room_o[s]       = room_c[channel];
  end

  // A failed summary program that a waiting takeover still needs is parked
  // at its re-issue end instead of finished
  assign re_park = re_finish && re_park_c[re_channel];

  // Completion stage, slot finish and the durable count
  aqf_alloc_finish u_finish (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .prog_cpl_valid_i(prog_cpl_valid_i),
      .prog_cpl_ready_o(prog_cpl_ready_o),
      .prog_cpl_i(prog_cpl_i),
      .load_o(cpl_load),
      .load_channel_o(cpl_load_channel),
      .load_pool_o(cpl_load_pool),
      .release_room_i(release_room),
      .cpl_hdr_i(cpl_hdr_c),
      .cpl_taken_i(cpl_taken_c),
      .cpl_wait_i(cpl_wait_c),
      .cpl_fire_o(cpl_fire),
      .cpl_ok_o(cpl_ok),
      .cpl_defer_o(cpl_defer),
      .cpl_channel_o(cpl_channel),
      .cpl_pool_o(cpl_pool),
      .cpl_stream_o(cpl_stream),
      .cpl_die_o(cpl_die),
      .cpl_slot_o(cpl_slot),
      .cpl_fail_o(cpl_fail),
      .cpl_hdr_o(cpl_hdr),
      .re_finish_i(re_finish && !re_park),
      .re_finish_ok_o(re_finish_ok),
      .re_channel_i(re_channel),
      .re_pool_i(re_pool),
      .re_fail_i(re_fail),
      .tk_finish_valid_i(tk_finish_valid),
      .tk_finish_ready_o(tk_finish_ready),
      .tk_channel_i(tk_channel),
      .tk_finish_pool_i(tk_finish_pool),
      .fin_valid_o(fin_valid),
      .fin_channel_o(fin_channel),
      .fin_pool_o(fin_pool),
      .fin_skip_o(fin_skip),
      .fin_hdr_i(fin_hdr_c),
      .push_i(alloc_valid_i && (alloc_stream_i == stream_t'(StreamGc)) && !alloc_summary_i),
      .push_count_i(alloc_count),
      .ring_tail_o(ring_tail),
      .ring_room_o(ring_room),
      .carry_add_i(carry_add),
      .carry_i(carry_new),
      .carry_drop_i(carry_drop_i),
      .carry_drop_kind_i(carry_drop_kind_i),
      .carry_idle_o(carry_idle_o),
      .gc_durable_o(gc_durable_o),
      .gc_placed_total_o(gc_placed_total_o),
      .passed_valid_o(passed_valid_o),
      .passed_stream_o(passed_stream_o),
      .passed_gen_o(passed_gen_o),
      .passed_epoch_o(passed_epoch_o),
      .nand_programmed_o(nand_programmed_o),
      .map_pass_valid_o(map_pass_valid_o),
      .map_pass_superblock_o(map_pass_superblock_o),
      .map_pass_die_o(map_pass_die_o),
      .map_pass_page_o(map_pass_page_o),
      .map_pass_planes_o(map_pass_planes_o),
      .busy_o(finish_busy)
  );

  // Fails waiting in their slots: the next channel that has one, in turn
  logic        [Channels-1:0] owed_valid_c;
  pool_slot_t                 owed_pool_c  [Channels];
  slot_hdr_t                  owed_hdr_c   [Channels];
  plane_mask_t                owed_planes_c[Channels];
  logic                       owed_found;
  channel_t                   owed_channel;
  logic                       owed_take;
  fail_t                      owed;
  pool_slot_t                 fail_pool;
  logic                       fail_defer;

  channel_t                   owed_turn_q;

  always_comb begin
    owed_found   = 1'b0;
    owed_channel = '0;
    for (int unsigned offset = 0; offset < Channels; offset++) begin
      int unsigned c;
      c = int'(owed_turn_q) + offset;
      if (c >= Channels) begin
        c = c - Channels;
      end
      if (!owed_found && owed_valid_c[c]) begin
        owed_found   = 1'b1;
        owed_channel = channel_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_turn_q <= '0;
    end else if (owed_take) begin
      owed_turn_q <= (int'(owed_channel) + 1 < Channels) ? owed_channel + 1'b1 : '0;
    end
  end

  assign owed = '{
          stream: owed_hdr_c[owed_channel].stream,
          die: {owed_hdr_c[owed_channel].die, owed_channel},
          slot: owed_hdr_c[owed_channel].name,
          pool: owed_pool_c[owed_channel],
          superblock: owed_hdr_c[owed_channel].superblock,
          page: owed_hdr_c[owed_channel].page,
          summary: owed_hdr_c[owed_channel].summary,
          planes: owed_planes_c[owed_channel]
      };
  assign fail_defer = fail_valid_o && fail_ready_i && fail_defer_i;

  // Issue and fail queues
  die_t       head_die;
  pool_slot_t head_pool;

  aqf_alloc_issue u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .issue_valid_i(issue_valid_i),
      .issue_stream_i(issue_stream_i),
      .issue_die_i(issue_die_i),
      .issue_slot_i(issue_slot_i),
      .issue_wait_i(issue_wait_i),
      .issue_target_i(issue_target_i),
      .writes_done_i(writes_done_i),
      .issue_count_o(issue_count_o),
      .alloc_valid_i(alloc_valid_i),
      .alloc_stream_i(alloc_stream_i),
      .alloc_pool_i(pick_c[alloc_channel]),
      .alloc_prog_i(
      '{
          superblock: alloc_superblock_i,
          page: alloc_page_i,
          planes: alloc_planes_i,
          count: alloc_count
      }
      ),
      .cur_pool_o(cur_pool),
      .head_die_o(head_die),
      .head_pool_o(head_pool),
      .head_writing_i(head_writing_c[die_channel(head_die)]),
      .prog_req_valid_o(prog_req_valid_o),
      .prog_req_ready_i(prog_req_ready_i),
      .prog_req_o(prog_req_o),
      .cpl_fail_valid_i(cpl_fire && !cpl_ok),
      .fail_room_o(fail_room),
      .cpl_stream_i(cpl_stream),
      .cpl_die_i(cpl_die),
      .cpl_slot_i(cpl_slot),
      .cpl_pool_i(cpl_pool),
      .cpl_hdr_i(cpl_hdr),
      .cpl_fail_planes_i(cpl_fail),
      .owed_valid_i(owed_found),
      .owed_i(owed),
      .owed_take_o(owed_take),
      .fail_valid_o(fail_valid_o),
      .fail_ready_i(fail_ready_i),
      .fail_stream_o(fail_stream_o),
      .fail_die_o(fail_die_o),
      .fail_slot_o(fail_slot_o),
      .fail_superblock_o(fail_superblock_o),
      .fail_page_o(fail_page_o),
      .fail_summary_o(fail_summary_o),
      .fail_planes_o(fail_planes_o),
      .fail_pool_o(fail_pool)
  );

  // Re-issue, takeover and held-slot query
  aqf_alloc_recover u_recover (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .reissue_valid_i     (reissue_valid_i),
      .reissue_ready_o     (reissue_ready_o),
      .reissue_stream_i    (reissue_stream_i),
      .reissue_die_i       (reissue_die_i),
      .reissue_slot_i      (reissue_slot_i),
      .reunit_valid_o      (reunit_valid_o),
      .reunit_ready_i      (reunit_ready_i),
      .reunit_o            (reunit_o),
      .reunit_owned_o      (reunit_owned_o),
      .reunit_carry_o      (reunit_carry_o),
      .map_failed_valid_o  (map_failed_valid_o),
      .map_failed_o        (map_failed_o),
      .reissue_done_valid_o(reissue_done_valid_o),
      .reissue_done_ready_i(reissue_done_ready_i),
      .reissue_handles_o   (reissue_handles_o),
      .take_valid_i        (take_valid_i),
      .take_ready_o        (take_ready_o),
      .take_stream_i       (take_stream_i),
      .take_die_i          (take_die_i),
      .take_superblock_i   (take_superblock_i),
      .take_planes_i       (take_planes_i),
      .take_done_valid_o   (take_done_valid_o),
      .take_done_ready_i   (take_done_ready_i),
      .take_summary_o      (take_summary_o),
      .take_handles_o      (take_handles_o),
      .take_pad_o          (take_pad_o),
      .drain_flip_o        (drain_flip_o),
      .drain_done_i        (drain_done_i),
      .query_stream_i      (query_stream_i),
      .query_die_i         (query_die_i),
      .query_superblock_i  (query_superblock_i),
      .query_planes_i      (query_planes_i),
      .query_busy_o        (query_busy_o),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_stream_i      (alloc_stream_i),
      .alloc_die_i         (alloc_die_i),
      .alloc_superblock_i  (alloc_superblock_i),
      .cpl_busy_i          (cpl_fire || cpl_load),
      .cpl_defer_i         (cpl_defer && !cpl_park_c[cpl_channel]),
      .cpl_pool_i          (cpl_pool),
      .re_finish_ok_i      (re_finish_ok),
      .re_finish_o         (re_finish),
      .re_channel_o        (re_channel),
      .re_pool_o           (re_pool),
      .re_fail_o           (re_fail),
      .tk_finish_valid_o   (tk_finish_valid),
      .tk_finish_ready_i   (tk_finish_ready),
      .tk_channel_o        (tk_channel),
      .tk_finish_pool_o    (tk_finish_pool),
      .carry_add_o         (carry_add),
      .carry_o             (carry_new),
      .re_stream_o         (re_stream),
      .re_die_o            (re_die),
      .re_slot_o           (re_slot),
      .re_take_o           (re_take),
      .re_pool_i           (re_pool_c),
      .re_hdr_i            (re_hdr_c),
      .re_fail_i           (re_fail_c),
      .re_rd_valid_o       (re_rd_valid),
      .re_rd_addr_o        (re_rd_addr),
      .re_rd_ready_i       (re_rd_ready_c),
      .re_data_valid_i     (re_data_valid_c),
      .re_data_i           (re_data_c),
      .tk_stream_o         (tk_stream),
      .tk_die_o            (tk_die),
      .tk_superblock_o     (tk_superblock),
      .tk_planes_o         (tk_planes),
      .view_i              (view_c),
      .park_valid_i        (park_valid_c),
      .park_view_i         (park_view_c),
      .park_held_i         (park_held_c),
      .mark_o              (tk_mark),
      .mark_slots_o        (tk_mark_slots),
      .mark_planes_o       (tk_mark_planes),
      .mark_pool_o         (tk_mark_pool),
      .mark_park_o         (tk_mark_park),
      .mark_park_planes_o  (tk_mark_park_planes),
      .mark_park_pool_o    (tk_mark_park_pool),
      .finish_park_i       (finish_park_c),
      .park_o              (tk_park),
      .take_done_o         (tk_done),
      .take_hide_o         (tk_hide),
      .unmark_o            (tk_unmark),
      .unmark_pool_o       (tk_unmark_pool),
      .query_stream_o      (query_stream),
      .query_die_o         (query_die),
      .query_superblock_o  (query_superblock),
      .query_planes_o      (query_planes),
      .query_busy_i        (query_busy_c),
      .pushed_i            (pushed_c),
      .sent_i              (sent_c),
      .drained_o           (drained),
      .re_open_o           (re_open),
      .take_open_o         (take_open),
      .busy_o              (recover_busy)
  );

  // Lookup
  aqf_alloc_lookup u_lookup (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .pend_lookup_valid_i(pend_lookup_valid_i),
      .pend_lookup_ready_o(pend_lookup_ready_o),
      .pend_lookup_i      (pend_lookup_i),
      .pend_result_valid_o(pend_result_valid_o),
      .pend_result_ready_i(pend_result_ready_i),
      .pend_result_o      (pend_result_o),
      .look_pua_o         (look_pua),
      .match_i            (match_c),
      .copy_valid_o       (copy_valid),
      .copy_room_i        (copy_room),
      .copy_dest_o        (copy_dest)
  );

  // Channel slices
  for (genvar c = 0; c < Channels; c++) begin : g_chan
    aqf_alloc_chan u_chan (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .pad_handle_i      (pad_handle_i),
        .cursor_die_i      (cursor_die_i),
        .ring_room_i       (ring_room),
        .start_ok_o        (start_ok_c[c]),
        .start_slot_o      (start_slot_c[c]),
        .room_o            (room_c[c]),
        .pick_o            (pick_c[c]),
        .alloc_valid_i     (alloc_valid_i && (alloc_channel == channel_t'(c))),
        .alloc_stream_i    (alloc_stream_i),
        .alloc_die_i       (die_in_channel(alloc_die_i)),
        .alloc_slot_i      (alloc_slot_i),
        .alloc_superblock_i(alloc_superblock_i),
        .alloc_page_i      (alloc_page_i),
        .alloc_summary_i   (alloc_summary_i),
        .alloc_planes_i    (alloc_planes_i),
        .alloc_count_i     (alloc_count),
        .alloc_gen_i       (alloc_gen_i),
        .alloc_epoch_i     (alloc_epoch_i),
        .alloc_ring_i      (ring_tail),
        .unit_wr_valid_i   (unit_wr_valid_i && (die_channel(unit_wr_die_i) == channel_t'(c))),
        .unit_wr_pool_i    (cur_pool[unit_wr_addr_i.stream]),
        .unit_wr_beat_i    (unit_wr_addr_i.unit),
        .unit_wr_data_i    (unit_wr_data_i),
        .unit_wr_owned_i   (unit_wr_owned_i),
        .unit_wr_carry_i   (unit_wr_carry_i),
        .issue_valid_i     (issue_valid_i && (die_channel(issue_die_i) == channel_t'(c))),
        .issue_pool_i      (cur_pool[issue_stream_i]),
        .head_pool_i       (head_pool),
        .head_writing_o    (head_writing_c[c]),
        .cpl_load_i        (cpl_load && (cpl_load_channel == channel_t'(c))),
        .cpl_load_pool_i   (cpl_load_pool),
        .cpl_hdr_o         (cpl_hdr_c[c]),
        .cpl_pool_i        (cpl_pool),
        .cpl_taken_o       (cpl_taken_c[c]),
        .cpl_wait_o        (cpl_wait_c[c]),
        .cpl_park_o        (cpl_park_c[c]),
        .cpl_fire_i        (cpl_fire && (cpl_channel == channel_t'(c))),
        .cpl_ok_i          (cpl_ok),
        .cpl_stream_i      (cpl_stream),
        .cpl_die_i         (die_in_channel(cpl_die)),
        .cpl_slot_i        (cpl_slot),
        .cpl_fail_i        (cpl_fail),
        .cpl_park_i        (!fail_room),
        .defer_i           (fail_defer && (die_channel(fail_die_o) == channel_t'(c))),
        .defer_pool_i      (fail_pool),
        .owed_take_i       (owed_take && (owed_channel == channel_t'(c))),
        .owed_valid_o      (owed_valid_c[c]),
        .owed_pool_o       (owed_pool_c[c]),
        .owed_hdr_o        (owed_hdr_c[c]),
        .owed_planes_o     (owed_planes_c[c]),
        .fin_valid_i       (fin_valid && (fin_channel == channel_t'(c))),
        .fin_pool_i        (fin_pool),
        .fin_skip_i        (fin_skip),
        .fin_hdr_o         (fin_hdr_c[c]),
        .view_stream_i     (tk_stream),
        .view_die_i        (tk_die),
        .view_superblock_i (tk_superblock),
        .view_planes_i     (tk_planes),
        .view_o            (view_c[c]),
        .park_valid_o      (park_valid_c[c]),
        .park_view_o       (park_view_c[c]),
        .park_held_o       (park_held_c[c]),
        .mark_i            (tk_mark && (tk_channel == channel_t'(c))),
        .mark_slots_i      (tk_mark_slots),
        .mark_planes_i     (tk_mark_planes),
        .mark_pool_i       (tk_mark_pool),
        .mark_park_i       (tk_mark_park),
        .mark_park_planes_i(tk_mark_park_planes),
        .mark_park_pool_i  (tk_mark_park_pool),
        .take_done_i       (tk_done && (tk_channel == channel_t'(c))),
        .take_hide_i       (tk_hide && (tk_channel == channel_t'(c))),
        .unmark_i          (tk_unmark && (tk_channel == channel_t'(c))),
        .unmark_pool_i     (tk_unmark_pool),
        .finish_pool_i     (tk_unmark_pool),
        .finish_park_o     (finish_park_c[c]),
        .park_i            (tk_park && (tk_channel == channel_t'(c))),
        .re_stream_i       (re_stream),
        .re_die_i          (re_die),
        .re_slot_i         (re_slot),
        .re_take_i         (re_take),
        .re_pool_i         (re_pool),
        .re_pool_o         (re_pool_c[c]),
        .re_park_o         (re_park_c[c]),
        .re_park_i         (re_park && (re_channel == channel_t'(c))),
        .re_hdr_o          (re_hdr_c[c]),
        .re_fail_o         (re_fail_c[c]),
        .re_rd_valid_i     (re_rd_valid && (re_channel == channel_t'(c))),
        .re_rd_ready_o     (re_rd_ready_c[c]),
        .re_rd_addr_i      (re_rd_addr),
        .re_data_valid_o   (re_data_valid_c[c]),
        .re_data_o         (re_data_c[c]),
        .query_stream_i    (query_stream),
        .query_die_i       (query_die),
        .query_superblock_i(query_superblock),
        .query_planes_i    (query_planes),
        .query_busy_o      (query_busy_c[c]),
        .check_stream_i    (reissue_stream_i),
        .check_die_i       (die_in_channel(reissue_die_i)),
        .check_slot_i      (reissue_slot_i),
        .check_failed_o    (check_failed_c[c]),
        .look_pua_i        (look_pua),
        .match_o           (match_c[c]),
        .copy_valid_i      (copy_valid[c]),
        .copy_dest_i       (copy_dest),
        .copy_room_o       (copy_room[c]),
        .ds_en_i           (pend_rd_en_i[c]),
        .ds_addr_i         (pend_rd_addr_i[c]),
        .ds_data_o         (pend_rd_data_o[c]),
        .drained_i         (drained),
        .pushed_o          (pushed_c[c]),
        .sent_o            (sent_c[c]),
        .release_room_o    (release_room[c]),
        .result_valid_o    (result_valid_o[c]),
        .result_ready_i    (result_ready_i[c]),
        .result_o          (result_o[c]),
        .busy_o            (busy_c[c])
    );
  end

  // Anything held
  assign slots_busy_o = (busy_c != '0) || finish_busy || recover_busy;

  `AQF_ASSERT(pend_reissue_failed_slot,
              (reissue_valid_i && reissue_ready_o) |-> check_failed_c[die_channel(reissue_die_i)],
              clk_i, rst_ni)
  // A source takes no units while it drains
  `AQF_ASSERT(
      hold_unit_open,
      (unit_wr_valid_i && (unit_wr_carry_i.host || unit_wr_carry_i.gc)) |-> (unit_wr_carry_i.take ? take_open : re_open),
      clk_i, rst_ni)
  // One lookup copy at a time, into the channel that was asked
  `AQF_ASSERT(pend_copy_channel, $onehot0(copy_valid), clk_i, rst_ni)

endmodule
