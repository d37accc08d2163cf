// Pending programs of the write allocator. Each channel has a pool of
// program slots shared by its dies and streams, with headers in the slot
// table and units in the channel's unit store. This module takes program
// completions, finishes slots and queues their releases, and runs the
// re-issue, takeover and late-lookup drain around the slot table.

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
    output logic    [ 1:0] carry_idle_o,
    output logic    [31:0] gc_durable_o,
    output logic    [31:0] gc_placed_total_o,
    output logic           passed_valid_o,
    output stream_t        passed_stream_o,
    output logic           passed_gen_o,
    output logic           passed_epoch_o,
    output count_t         nand_programmed_o,
    // Map-stream data program passed
    output logic           map_pass_valid_o,
    output superblock_t    map_pass_superblock_o,
    output die_t           map_pass_die_o,
    output page_t          map_pass_page_o,
    output plane_mask_t    map_pass_planes_o,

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

  localparam int unsigned CtxWidth = PoolWidth + StreamWidth + DieWidth + PendingSlotWidth;

  function automatic die_t full_die(die_in_channel_t die, channel_t channel);
    return die_t'({die, channel});
  endfunction

  assign init_done_o = 1'b1;

  // Slot table
  logic                             name_busy          [     Streams] [     Dies] [PendingSlots];
  logic                             name_out           [     Streams] [     Dies] [PendingSlots];
  pool_slot_t                       name_pool          [     Streams] [     Dies] [PendingSlots];
  pool_slot_t                       cur_pool           [     Streams];
  logic                             live               [    Channels] [PoolSlots];
  slot_hdr_t                        hdr                [    Channels] [PoolSlots];
  plane_mask_t                      fail_planes        [    Channels] [PoolSlots];
  logic                             full               [    Channels] [PoolSlots];
  plane_mask_t                      taken              [    Channels] [PoolSlots];
  plane_mask_t                      hidden             [    Channels] [PoolSlots];
  logic                             take_wait          [    Channels] [PoolSlots];
  count_t                           alloc_count;
  logic                             slots_busy;

  // Stores
  logic          [    Channels-1:0] store_room;
  logic          [    Channels-1:0] copy_room;
  logic          [    Channels-1:0] release_room;
  logic          [    Channels-1:0] release_done;
  pool_slot_t                       release_done_slot  [    Channels];
  logic          [   PoolSlots-1:0] wr_slots           [    Channels];
  logic          [    Channels-1:0] copy_valid;
  copy_job_t                        copy_job;
  logic                             re_rd_valid;
  logic          [    Channels-1:0] re_rd_ready;
  store_addr_t                      re_rd_addr;
  logic          [    Channels-1:0] re_data_valid;
  store_entry_t                     re_data            [    Channels];
  logic          [    Channels-1:0] store_busy;
  logic                             release_push_ready;
  logic          [    Channels-1:0] release_push;
  release_job_t                     release_in;
  release_job_t                     fin_job;
  logic          [    Channels-1:0] copy_sent;
  logic                             re_open;
  logic                             take_open;
  logic                             hold_busy;

  // Re-issue
  logic                             re_finish;
  logic                             re_finish_ok;
  pool_slot_t                       re_pool;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t                        re_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  plane_mask_t                      re_fail;
  stream_t                          re_name_stream;
  die_t                             re_name_die;
  pending_slot_t                    re_name_slot;
  logic                             re_busy;
  logic                             carry_add;
  carry_t                           carry_new;
  pool_slot_t                       re_load_pool;
  logic                             re_drain_req;
  logic                             re_drain_ack;
  logic                             re_take_done;

  // Takeover
  stream_t                          tk_stream;
  die_t                             tk_die;
  channel_t                         tk_channel;
  logic                             tk_out             [PendingSlots];
  pool_slot_t                       tk_pool            [PendingSlots];
  slot_hdr_t                        tk_hdr             [PendingSlots];
  logic                             tk_full            [PendingSlots];
  plane_mask_t                      tk_taken           [PendingSlots];
  plane_mask_t                      tk_job_planes;
  logic                             tk_mark;
  logic          [PendingSlots-1:0] tk_mark_slots;
  plane_mask_t                      tk_mark_planes     [PendingSlots];
  pool_slot_t                       tk_mark_pool       [PendingSlots];
  logic                             tk_job_start;
  die_t                             tk_job_die;
  pool_slot_t                       tk_job_pool;
  logic                             tk_finish_valid;
  logic                             tk_finish_ready;
  pool_slot_t                       tk_finish_pool;
  logic                             tk_finish;
  logic                             tk_unmark;
  pool_slot_t                       tk_unmark_pool;
  logic                             tk_drain_req;
  logic                             tk_drain_ack;
  logic                             tk_done;
  logic                             tk_hide;
  logic                             tk_busy;

  // Durable ring
  ring_index_t                      ring_tail;
  logic                             ring_room;

  // Completion decode
  logic                             cpl_fire;
  logic                             cpl_pass;
  pool_slot_t                       cpl_pool;
  stream_t                          cpl_stream;
  die_t                             cpl_die;
  pending_slot_t                    cpl_slot;
  channel_t                         cpl_channel;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t                        cpl_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             fail_push_ready;

  // Slot finish
  logic                             fin_valid;
  channel_t                         fin_channel;
  pool_slot_t                       fin_pool;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t                        fin_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  plane_mask_t                      fin_skip;

  assign {cpl_pool, cpl_stream, cpl_die, cpl_slot} = prog_cpl_i.ctx[CtxWidth-1:0];
  assign cpl_channel = die_channel(cpl_die);
  assign cpl_pass = (prog_cpl_i.status == FlashPass);
  assign cpl_hdr = hdr[cpl_channel][cpl_pool];

  // A slot marked for takeover reports a fail only on planes not taken
  // over, and otherwise completes as passed. While its takeover runs, that
  // completion is held back.
  plane_mask_t cpl_taken;
  plane_mask_t cpl_fail;
  logic        cpl_ok;
  logic        cpl_defer;
  logic        cpl_now;

  assign cpl_taken = taken[cpl_channel][cpl_pool];
  assign cpl_fail  = prog_cpl_i.fail_planes & cpl_hdr.planes & ~cpl_taken;
  assign cpl_ok    = cpl_pass || (cpl_fail == '0);
  assign cpl_defer = cpl_fire && cpl_ok && take_wait[cpl_channel][cpl_pool];
  assign cpl_now   = cpl_fire && cpl_ok && !take_wait[cpl_channel][cpl_pool];

  // Only a completion that reports a fail waits for room in the fail queue,
  // because a takeover that the error handler waits on needs the others
  assign prog_cpl_ready_o = enable_i && release_push_ready && (fail_push_ready || cpl_ok);
  assign cpl_fire = prog_cpl_valid_i && prog_cpl_ready_o;

  // Slot table
  aqf_alloc_slots u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cursor_die_i       (cursor_die_i),
      .store_room_i       (store_room),
      .ring_room_i        (ring_room),
      .start_ok_o         (start_ok_o),
      .start_slot_o       (start_slot_o),
      .room_o             (room_o),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_stream_i     (alloc_stream_i),
      .alloc_die_i        (alloc_die_i),
      .alloc_slot_i       (alloc_slot_i),
      .alloc_superblock_i (alloc_superblock_i),
      .alloc_page_i       (alloc_page_i),
      .alloc_summary_i    (alloc_summary_i),
      .alloc_planes_i     (alloc_planes_i),
      .alloc_gen_i        (alloc_gen_i),
      .alloc_epoch_i      (alloc_epoch_i),
      .ring_tail_i        (ring_tail),
      .alloc_count_o      (alloc_count),
      .unit_wr_valid_i    (unit_wr_valid_i),
      .unit_wr_die_i      (unit_wr_die_i),
      .unit_wr_addr_i     (unit_wr_addr_i),
      .unit_wr_carry_i    (unit_wr_carry_i),
      .issue_valid_i      (issue_valid_i),
      .issue_stream_i     (issue_stream_i),
      .issue_die_i        (issue_die_i),
      .cpl_fire_i         (cpl_fire),
      .cpl_ok_i           (cpl_ok),
      .cpl_stream_i       (cpl_stream),
      .cpl_die_i          (cpl_die),
      .cpl_slot_i         (cpl_slot),
      .cpl_pool_i         (cpl_pool),
      .cpl_fail_i         (cpl_fail),
      .fin_valid_i        (fin_valid),
      .fin_channel_i      (fin_channel),
      .fin_pool_i         (fin_pool),
      .take_channel_i     (tk_channel),
      .mark_i             (tk_mark),
      .mark_slots_i       (tk_mark_slots),
      .mark_planes_i      (tk_mark_planes),
      .mark_pool_i        (tk_mark_pool),
      .take_done_i        (tk_done),
      .take_hide_i        (tk_hide),
      .unmark_i           (tk_unmark),
      .unmark_pool_i      (tk_unmark_pool),
      .release_done_i     (release_done),
      .release_done_slot_i(release_done_slot),
      .query_stream_i     (query_stream_i),
      .query_die_i        (query_die_i),
      .query_superblock_i (query_superblock_i),
      .query_planes_i     (query_planes_i),
      .query_busy_o       (query_busy_o),
      .name_busy_o        (name_busy),
      .name_out_o         (name_out),
      .name_pool_o        (name_pool),
      .cur_pool_o         (cur_pool),
      .live_o             (live),
      .hdr_o              (hdr),
      .fail_planes_o      (fail_planes),
      .full_o             (full),
      .taken_o            (taken),
      .hidden_o           (hidden),
      .take_wait_o        (take_wait),
      .busy_o             (slots_busy)
  );

  // Passed programs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_valid_o    <= 1'b0;
      passed_stream_o   <= '0;
      passed_gen_o      <= 1'b0;
      passed_epoch_o    <= 1'b0;
      nand_programmed_o <= '0;
      map_pass_valid_o      <= 1'b0;
      map_pass_superblock_o <= '0;
      map_pass_die_o        <= '0;
      map_pass_page_o       <= '0;
      map_pass_planes_o     <= '0;
    end else begin
      passed_valid_o    <= fin_valid;
      passed_stream_o   <= fin_hdr.stream;
      passed_gen_o      <= fin_hdr.gen;
      passed_epoch_o    <= fin_hdr.epoch;
      nand_programmed_o <= (cpl_fire && cpl_pass) ? cpl_hdr.count : '0;
      map_pass_valid_o      <= cpl_fire && cpl_pass && (cpl_stream == stream_t'(StreamMap)) &&
                               !cpl_hdr.summary;
      map_pass_superblock_o <= cpl_hdr.superblock;
      map_pass_die_o        <= cpl_die;
      map_pass_page_o       <= cpl_hdr.page;
      map_pass_planes_o     <= cpl_hdr.planes;
    end
  end

  // GC durable count and re-issue carry counts

  aqf_alloc_durable u_durable (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(alloc_valid_i && (alloc_stream_i == stream_t'(StreamGc)) && !alloc_summary_i),
      .push_count_i(alloc_count),
      .tail_o(ring_tail),
      .room_o(ring_room),
      .mark_i(cpl_now && (cpl_stream == stream_t'(StreamGc)) && !cpl_hdr.summary),
      .mark_ring_i(cpl_hdr.ring),
      .mark_failed_i(fin_valid && !cpl_now && (fin_hdr.stream == stream_t'(StreamGc)) &&
                     !fin_hdr.summary),
      .mark_failed_ring_i(fin_hdr.ring),
      .carry_add_i(carry_add),
      .carry_i(carry_new),
      .done_valid_i(fin_valid),
      .done_hdr_i(fin_hdr),
      .carry_idle_o(carry_idle_o),
      .gc_durable_o(gc_durable_o),
      .gc_placed_total_o(gc_placed_total_o)
  );

  // Slot finish: a completion that passed, the end of a re-issue, or a
  // completion held back by a takeover, one a cycle in that order. A slot
  // keeps the handles of its failed and taken-over planes out of its
  // release, because they now belong to the re-issued units or the scrub.
  assign release_push_ready = (release_room == '1);
  assign re_finish_ok = release_push_ready && !cpl_now;
  assign tk_finish_ready = release_push_ready && !cpl_now && !re_finish;
  assign tk_finish = tk_finish_valid && tk_finish_ready;
  assign fin_valid = cpl_now || re_finish || tk_finish;

  always_comb begin
    if (cpl_now) begin
      fin_channel = cpl_channel;
      fin_pool    = cpl_pool;
      fin_skip    = cpl_taken;
    end else if (re_finish) begin
      fin_channel = die_channel(re_name_die);
      fin_pool    = re_pool;
      fin_skip    = re_fail | taken[die_channel(re_name_die)][re_pool];
    end else begin
      fin_channel = tk_channel;
      fin_pool    = tk_finish_pool;
      fin_skip    = taken[tk_channel][tk_finish_pool];
    end
    fin_hdr = re_finish && !cpl_now ? re_hdr : hdr[fin_channel][fin_pool];
    fin_job = '{
        slot: fin_pool,
        count: fin_hdr.count,
        planes: fin_hdr.planes,
        skip: fin_skip,
        map: (fin_hdr.stream == stream_t'(StreamMap)) && !fin_hdr.summary
    };
  end

  // Releases of slots that carry re-issued units wait for their sources
  for (genvar c = 0; c < Channels; c++) begin : g_copy_sent
    assign copy_sent[c] = result_valid_o[c] && result_ready_i[c] && (result_o[c].op == BufCopy);
  end

  aqf_alloc_hold u_hold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .unit_wr_valid_i  (unit_wr_valid_i),
      .unit_wr_channel_i(die_channel(unit_wr_die_i)),
      .unit_wr_pool_i   (cur_pool[unit_wr_addr_i.stream]),
      .unit_wr_carry_i  (unit_wr_carry_i),
      .re_leave_i       (re_finish),
      .re_channel_i     (die_channel(re_name_die)),
      .take_leave_i     (tk_hide),
      .take_channel_i   (tk_channel),
      .re_open_o        (re_open),
      .take_open_o      (take_open),
      .copy_push_i      (copy_valid),
      .copy_sent_i      (copy_sent),
      .fin_valid_i      (fin_valid),
      .fin_channel_i    (fin_channel),
      .fin_job_i        (fin_job),
      .release_room_i   (release_room),
      .hdr_i            (hdr),
      .release_push_o   (release_push),
      .release_o        (release_in),
      .busy_o           (hold_busy)
  );

  // Issue and fail queues
  aqf_alloc_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_valid_i    (issue_valid_i),
      .issue_stream_i   (issue_stream_i),
      .issue_die_i      (issue_die_i),
      .issue_slot_i     (issue_slot_i),
      .issue_wait_i     (issue_wait_i),
      .issue_target_i   (issue_target_i),
      .writes_done_i    (writes_done_i),
      .issue_count_o    (issue_count_o),
      .cur_pool_i       (cur_pool),
      .wr_slots_i       (wr_slots),
      .hdr_i            (hdr),
      .prog_req_valid_o (prog_req_valid_o),
      .prog_req_ready_i (prog_req_ready_i),
      .prog_req_o       (prog_req_o),
      .cpl_fail_valid_i (cpl_fire && !cpl_ok),
      .cpl_fail_ready_o (fail_push_ready),
      .cpl_stream_i     (cpl_stream),
      .cpl_die_i        (cpl_die),
      .cpl_slot_i       (cpl_slot),
      .cpl_hdr_i        (cpl_hdr),
      .cpl_fail_planes_i(cpl_fail),
      .fail_valid_o     (fail_valid_o),
      .fail_ready_i     (fail_ready_i),
      .fail_stream_o    (fail_stream_o),
      .fail_die_o       (fail_die_o),
      .fail_slot_o      (fail_slot_o),
      .fail_superblock_o(fail_superblock_o),
      .fail_page_o      (fail_page_o),
      .fail_summary_o   (fail_summary_o),
      .fail_planes_o    (fail_planes_o)
  );

  // Re-issue reader. A new re-issue or takeover waits until the copies of
  // the last one of its kind have drained.
  logic       re_ready;
  pool_slot_t re_lookup_pool;
  assign reissue_ready_o = re_ready && re_open;
  assign re_lookup_pool  = name_pool[re_name_stream][re_name_die][re_name_slot];

  aqf_alloc_reissue u_reissue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .reissue_valid_i     (reissue_valid_i && re_open),
      .reissue_ready_o     (re_ready),
      .reissue_stream_i    (reissue_stream_i),
      .reissue_die_i       (reissue_die_i),
      .reissue_slot_i      (reissue_slot_i),
      .reissue_done_valid_o(reissue_done_valid_o),
      .reissue_done_ready_i(reissue_done_ready_i),
      .reissue_handles_o   (reissue_handles_o),
      .take_start_i        (tk_job_start),
      .take_die_i          (tk_job_die),
      .take_pool_i         (tk_job_pool),
      .take_planes_i       (tk_job_planes),
      .take_clear_i        (tk_mark),
      .take_read_done_o    (re_take_done),
      .name_stream_o       (re_name_stream),
      .name_die_o          (re_name_die),
      .name_slot_o         (re_name_slot),
      .load_pool_o         (re_load_pool),
      .pool_i              (re_lookup_pool),
      .hdr_i               (hdr[die_channel(re_name_die)][re_load_pool]),
      .fail_i              (fail_planes[die_channel(re_name_die)][re_load_pool]),
      .drain_req_o         (re_drain_req),
      .drain_ack_i         (re_drain_ack),
      .rd_valid_o          (re_rd_valid),
      .rd_ready_i          (re_rd_ready[die_channel(re_name_die)]),
      .rd_addr_o           (re_rd_addr),
      .rd_data_valid_i     (re_data_valid[die_channel(re_name_die)]),
      .rd_data_i           (re_data[die_channel(re_name_die)]),
      .reunit_valid_o      (reunit_valid_o),
      .reunit_ready_i      (reunit_ready_i),
      .reunit_o            (reunit_o),
      .reunit_owned_o      (reunit_owned_o),
      .reunit_carry_o      (reunit_carry_o),
      .carry_add_o         (carry_add),
      .carry_o             (carry_new),
      .finish_ok_i         (re_finish_ok),
      .finish_o            (re_finish),
      .pool_o              (re_pool),
      .hdr_o               (re_hdr),
      .fail_o              (re_fail),
      .busy_o              (re_busy)
  );

  assign take_handles_o = reissue_handles_o;

  // Takeover
  assign tk_channel = die_channel(tk_die);

  for (genvar k = 0; k < PendingSlots; k++) begin : g_take_names
    assign tk_out[k]   = name_out[tk_stream][tk_die][k];
    assign tk_pool[k]  = name_pool[tk_stream][tk_die][k];
    assign tk_hdr[k]   = hdr[tk_channel][tk_pool[k]];
    assign tk_full[k]  = full[tk_channel][tk_pool[k]];
    assign tk_taken[k] = taken[tk_channel][tk_pool[k]];
  end

  aqf_alloc_take u_take (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_valid_i     (take_valid_i && take_open),
      .take_ready_o     (take_ready_o),
      .take_stream_i    (take_stream_i),
      .take_die_i       (take_die_i),
      .take_superblock_i(take_superblock_i),
      .take_planes_i    (take_planes_i),
      .take_done_valid_o(take_done_valid_o),
      .take_done_ready_i(take_done_ready_i),
      .take_summary_o   (take_summary_o),
      .name_stream_o    (tk_stream),
      .name_die_o       (tk_die),
      .name_out_i       (tk_out),
      .name_pool_i      (tk_pool),
      .name_hdr_i       (tk_hdr),
      .name_full_i      (tk_full),
      .name_taken_i     (tk_taken),
      .cpl_fire_i       (cpl_fire),
      .mark_o           (tk_mark),
      .mark_slots_o     (tk_mark_slots),
      .mark_planes_o    (tk_mark_planes),
      .mark_pool_o      (tk_mark_pool),
      .pad_o            (take_pad_o),
      .reader_idle_i    (!re_busy),
      .job_start_o      (tk_job_start),
      .job_die_o        (tk_job_die),
      .job_pool_o       (tk_job_pool),
      .job_planes_o     (tk_job_planes),
      .job_done_i       (re_take_done),
      .reunit_busy_i    (reunit_valid_o),
      .defer_i          (cpl_defer),
      .defer_pool_i     (cpl_pool),
      .finish_valid_o   (tk_finish_valid),
      .finish_pool_o    (tk_finish_pool),
      .finish_ready_i   (tk_finish_ready),
      .unmark_o         (tk_unmark),
      .unmark_pool_o    (tk_unmark_pool),
      .drain_req_o      (tk_drain_req),
      .drain_ack_i      (tk_drain_ack),
      .done_o           (tk_done),
      .hide_o           (tk_hide),
      .busy_o           (tk_busy)
  );

  // Late-lookup drain. One flip of the read router's drain epoch serves
  // every request raised before it, and the acknowledge comes once every
  // host read that was in the map before the flip has passed the pending
  // lookup.
  logic       drain_wait_q;
  logic [1:0] drain_served_q;
  logic [1:0] drain_req;
  logic [1:0] drain_ack;

  assign drain_req    = {tk_drain_req, re_drain_req};
  assign drain_flip_o = !drain_wait_q && (drain_req != '0);
  assign drain_ack    = (drain_wait_q && drain_done_i) ? drain_served_q : 2'b00;
  assign re_drain_ack = drain_ack[0];
  assign tk_drain_ack = drain_ack[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q   <= 1'b0;
      drain_served_q <= '0;
    end else if (drain_flip_o) begin
      drain_wait_q   <= 1'b1;
      drain_served_q <= drain_req;
    end else if (drain_wait_q && drain_done_i) begin
      drain_wait_q <= 1'b0;
    end
  end

  // Channel stores
  for (genvar c = 0; c < Channels; c++) begin : g_store
    store_addr_t ds_addr;
    pending_addr_t rd_name;
    logic re_valid;

    assign rd_name = pend_rd_addr_i[c];
    assign ds_addr = '{
            slot: name_pool[rd_name.stream][full_die(rd_name.die, channel_t'(c))][rd_name.slot],
            beat: rd_name.unit
        };
    assign re_valid = re_rd_valid && (die_channel(re_name_die) == channel_t'(c));

    aqf_alloc_store u_store (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .pad_handle_i(pad_handle_i),
        .ds_en_i(pend_rd_en_i[c]),
        .ds_addr_i(ds_addr),
        .ds_data_o(pend_rd_data_o[c]),
        .wr_valid_i(unit_wr_valid_i && (die_channel(unit_wr_die_i) == channel_t'(c))),
        .wr_addr_i('{slot: cur_pool[unit_wr_addr_i.stream], beat: unit_wr_addr_i.unit}),
        .wr_data_i(
        '{
            owned: unit_wr_owned_i,
            carry_host: unit_wr_carry_i.host,
            carry_epoch: unit_wr_carry_i.epoch,
            carry_gc: unit_wr_carry_i.gc,
            unit: unit_wr_data_i
        }
        ),
        .wr_room_o(store_room[c]),
        .wr_slots_o(wr_slots[c]),
        .copy_valid_i(copy_valid[c]),
        .copy_room_o(copy_room[c]),
        .copy_i(copy_job),
        .release_valid_i(release_push[c]),
        .release_room_o(release_room[c]),
        .release_i(release_in),
        .release_done_o(release_done[c]),
        .release_done_slot_o(release_done_slot[c]),
        .re_valid_i(re_valid),
        .re_ready_o(re_rd_ready[c]),
        .re_addr_i(re_rd_addr),
        .re_data_valid_o(re_data_valid[c]),
        .re_data_o(re_data[c]),
        .out_valid_o(result_valid_o[c]),
        .out_ready_i(result_ready_i[c]),
        .out_o(result_o[c]),
        .busy_o(store_busy[c])
    );
  end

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
      .live_i             (live),
      .hidden_i           (hidden),
      .hdr_i              (hdr),
      .copy_valid_o       (copy_valid),
      .copy_room_i        (copy_room),
      .copy_o             (copy_job)
  );

  // Anything held
  assign slots_busy_o = re_busy || tk_busy || drain_wait_q || (store_busy != '0) || slots_busy ||
                        hold_busy;

  `AQF_ASSERT_KNOWN(pend_cpl_ready_known, prog_cpl_ready_o, clk_i, rst_ni)
  logic reissue_name_failed;
  assign reissue_name_failed = name_busy[reissue_stream_i][reissue_die_i][reissue_slot_i] &&
                               !name_out[reissue_stream_i][reissue_die_i][reissue_slot_i];
  `AQF_ASSERT(pend_reissue_failed_slot,
              (reissue_valid_i && reissue_ready_o) |-> reissue_name_failed, clk_i, rst_ni)
  `AQF_ASSERT(pend_cpl_status, cpl_fire |-> (cpl_pass || prog_cpl_i.status == FlashProgramFail),
              clk_i, rst_ni)
  // A slot leaves the lookups only after the drain of the reads that could
  // still carry its PUA
  `AQF_ASSERT(pend_finish_one, $onehot0({cpl_now, re_finish, tk_finish}), clk_i, rst_ni)
  `AQF_ASSERT(pend_drain_flip_idle, drain_flip_o |-> !drain_wait_q, clk_i, rst_ni)

endmodule
