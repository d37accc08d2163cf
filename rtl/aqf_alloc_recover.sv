// Re-issue, takeover and held-slot query of the pending table, the work of
// the error handler that names slots from outside their channel. Each of
// them reaches the one channel slice through registered names, and reads the
// slice's answer back through a select by channel. The late-lookup drain and
// the release drain of the re-issue sources are kept here as well.

`include "aqf_assert.svh"

module aqf_alloc_recover
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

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

    // Slots still held on a block
    input  stream_t     query_stream_i,
    input  die_t        query_die_i,
    input  superblock_t query_superblock_i,
    input  plane_mask_t query_planes_i,
    output logic        query_busy_o,
    input  logic        alloc_valid_i,
    input  stream_t     alloc_stream_i,
    input  die_t        alloc_die_i,
    input  superblock_t alloc_superblock_i,

    // Completions: no marks in a cycle with one, and those held back
    input logic       cpl_busy_i,
    input logic       cpl_defer_i,
    input pool_slot_t cpl_pool_i,

    // Slot finish of a re-issue and of a held completion
    input  logic        re_finish_ok_i,
    output logic        re_finish_o,
    output channel_t    re_channel_o,
    output pool_slot_t  re_pool_o,
    output plane_mask_t re_fail_o,
    output logic        tk_finish_valid_o,
    input  logic        tk_finish_ready_i,
    output channel_t    tk_channel_o,
    output pool_slot_t  tk_finish_pool_o,
    output logic        carry_add_o,
    output carry_t      carry_o,

    // Re-issue reads through the slices
    output stream_t                        re_stream_o,
    output die_in_channel_t                re_die_o,
    output pending_slot_t                  re_slot_o,
    output logic                           re_take_o,
    input  pool_slot_t                     re_pool_i      [Channels],
    input  slot_hdr_t                      re_hdr_i       [Channels],
    input  plane_mask_t                    re_fail_i      [Channels],
    output logic                           re_rd_valid_o,
    output store_addr_t                    re_rd_addr_o,
    input  logic            [Channels-1:0] re_rd_ready_i,
    input  logic            [Channels-1:0] re_data_valid_i,
    input  store_entry_t                   re_data_i      [Channels],

    // Takeover names and marks through the slices
    output stream_t                            tk_stream_o,
    output die_in_channel_t                    tk_die_o,
    output superblock_t                        tk_superblock_o,
    output plane_mask_t                        tk_planes_o,
    input  name_view_t                         view_i            [    Channels][PendingSlots],
    input  logic            [    Channels-1:0] park_valid_i,
    input  name_view_t                         park_view_i       [    Channels],
    input  logic            [    Channels-1:0] park_held_i,
    output logic                               mark_o,
    output logic            [PendingSlots-1:0] mark_slots_o,
    output plane_mask_t                        mark_planes_o     [PendingSlots],
    output pool_slot_t                         mark_pool_o       [PendingSlots],
    output logic                               mark_park_o,
    output plane_mask_t                        mark_park_planes_o,
    output pool_slot_t                         mark_park_pool_o,
    input  logic            [    Channels-1:0] finish_park_i,
    output logic                               park_o,
    output logic                               take_done_o,
    output logic                               take_hide_o,
    output logic                               unmark_o,
    output pool_slot_t                         unmark_pool_o,

    // Held-slot query through the slices
    output stream_t                        query_stream_o,
    output die_in_channel_t                query_die_o,
    output superblock_t                    query_superblock_o,
    output plane_mask_t                    query_planes_o,
    input  logic            [Channels-1:0] query_busy_i,

    // Release drain of the re-issue sources
    input  ticket_t       pushed_i   [Channels],
    input  ticket_t       sent_i     [Channels],
    output logic    [1:0] drained_o,
    output logic          re_open_o,
    output logic          take_open_o,

    output logic busy_o
);

  typedef struct packed {
    stream_t     stream;
    die_t        die;
    superblock_t superblock;
    plane_mask_t planes;
  } query_t;

  logic          re_finish;
  pool_slot_t    re_pool;
  plane_mask_t   re_fail;
  stream_t       re_name_stream;
  die_t          re_name_die;
  channel_t      re_channel;
  pending_slot_t re_name_slot;
  logic          re_take;
  logic          re_busy;
  logic          re_drain_req;
  logic          re_drain_ack;
  logic          re_take_done;
  logic          re_open;
  logic          take_open;
  logic          source_busy;

  stream_t       tk_stream;
  die_t          tk_die;
  channel_t      tk_channel;
  plane_mask_t   tk_job_planes;
  logic          tk_mark;
  logic          tk_job_start;
  die_t          tk_job_die;
  pool_slot_t    tk_job_pool;
  logic          tk_drain_req;
  logic          tk_drain_ack;
  logic          tk_hide;
  logic          tk_busy;

  assign re_finish_o  = re_finish;
  assign re_channel_o = re_channel;
  assign re_pool_o    = re_pool;
  assign re_fail_o    = re_fail;
  assign re_stream_o  = re_name_stream;
  assign re_die_o     = die_in_channel(re_name_die);
  assign re_slot_o    = re_name_slot;
  assign re_take_o    = re_take;
  assign tk_channel_o = tk_channel;
  assign tk_stream_o  = tk_stream;
  assign tk_die_o     = die_in_channel(tk_die);
  assign mark_o       = tk_mark;
  assign take_hide_o  = tk_hide;
  assign re_open_o    = re_open;
  assign take_open_o  = take_open;

  // Re-issue reader. A new re-issue or takeover waits until the copies of
  // the last one of its kind have drained.
  logic re_ready;
  assign reissue_ready_o = re_ready && re_open;
  assign re_channel      = die_channel(re_name_die);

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
      .take_handles_o      (take_handles_o),
      .take_start_i        (tk_job_start),
      .take_die_i          (tk_job_die),
      .take_pool_i         (tk_job_pool),
      .take_planes_i       (tk_job_planes),
      .take_clear_i        (tk_mark),
      .take_read_done_o    (re_take_done),
      .name_stream_o       (re_name_stream),
      .name_die_o          (re_name_die),
      .name_slot_o         (re_name_slot),
      .take_o              (re_take),
      .pool_i              (re_pool_i[re_channel]),
      .hdr_i               (re_hdr_i[re_channel]),
      .fail_i              (re_fail_i[re_channel]),
      .drain_req_o         (re_drain_req),
      .drain_ack_i         (re_drain_ack),
      .rd_valid_o          (re_rd_valid_o),
      .rd_ready_i          (re_rd_ready_i[re_channel]),
      .rd_addr_o           (re_rd_addr_o),
      .rd_data_valid_i     (re_data_valid_i[re_channel]),
      .rd_data_i           (re_data_i[re_channel]),
      .reunit_valid_o      (reunit_valid_o),
      .reunit_ready_i      (reunit_ready_i),
      .reunit_o            (reunit_o),
      .reunit_owned_o      (reunit_owned_o),
      .reunit_carry_o      (reunit_carry_o),
      .map_failed_valid_o  (map_failed_valid_o),
      .map_failed_o        (map_failed_o),
      .carry_add_o         (carry_add_o),
      .carry_o             (carry_o),
      .finish_ok_i         (re_finish_ok_i),
      .finish_o            (re_finish),
      .pool_o              (re_pool),
      .fail_o              (re_fail),
      .busy_o              (re_busy)
  );


  // Takeover request, registered before its channel slice sees it. The error
  // handler holds it until the marks are made.
  logic        tk_req_valid_q;
  stream_t     tk_req_stream_q;
  die_t        tk_req_die_q;
  superblock_t tk_req_superblock_q;
  plane_mask_t tk_req_planes_q;
  name_view_t  tk_view             [PendingSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tk_req_valid_q      <= 1'b0;
      tk_req_stream_q     <= '0;
      tk_req_die_q        <= '0;
      tk_req_superblock_q <= '0;
      tk_req_planes_q     <= '0;
    end else if (take_ready_o) begin
      tk_req_valid_q <= 1'b0;
    end else if (take_valid_i && take_open && !tk_req_valid_q && !tk_busy) begin
      tk_req_valid_q      <= 1'b1;
      tk_req_stream_q     <= take_stream_i;
      tk_req_die_q        <= take_die_i;
      tk_req_superblock_q <= take_superblock_i;
      tk_req_planes_q     <= take_planes_i;
    end
  end

  assign tk_planes_o = tk_req_planes_q;
  assign tk_channel  = die_channel(tk_die);
  assign tk_view    = view_i[tk_channel];

  aqf_alloc_take u_take (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .take_valid_i      (tk_req_valid_q),
      .take_ready_o      (take_ready_o),
      .take_stream_i     (tk_req_stream_q),
      .take_die_i        (tk_req_die_q),
      .take_superblock_i (tk_req_superblock_q),
      .take_planes_i     (tk_req_planes_q),
      .take_done_valid_o (take_done_valid_o),
      .take_done_ready_i (take_done_ready_i),
      .take_summary_o    (take_summary_o),
      .name_stream_o     (tk_stream),
      .name_die_o        (tk_die),
      .name_superblock_o (tk_superblock_o),
      .name_i            (tk_view),
      .park_valid_i      (park_valid_i[tk_channel]),
      .park_i            (park_view_i[tk_channel]),
      .park_held_i       (park_held_i[tk_channel]),
      .cpl_fire_i        (cpl_busy_i),
      .mark_o            (tk_mark),
      .mark_slots_o      (mark_slots_o),
      .mark_planes_o     (mark_planes_o),
      .mark_pool_o       (mark_pool_o),
      .mark_park_o       (mark_park_o),
      .mark_park_planes_o(mark_park_planes_o),
      .mark_park_pool_o  (mark_park_pool_o),
      .pad_o             (take_pad_o),
      .reader_idle_i     (!re_busy),
      .job_start_o       (tk_job_start),
      .job_die_o         (tk_job_die),
      .job_pool_o        (tk_job_pool),
      .job_planes_o      (tk_job_planes),
      .job_done_i        (re_take_done),
      .reunit_busy_i     (reunit_valid_o),
      .defer_i           (cpl_defer_i),
      .defer_pool_i      (cpl_pool_i),
      .finish_valid_o    (tk_finish_valid_o),
      .finish_pool_o     (tk_finish_pool_o),
      .finish_ready_i    (tk_finish_ready_i),
      .unmark_o          (unmark_o),
      .unmark_pool_o     (unmark_pool_o),
      .finish_park_i     (finish_park_i[tk_channel]),
      .park_o            (park_o),
      .drain_req_o       (tk_drain_req),
      .drain_ack_i       (tk_drain_ack),
      .done_o            (take_done_o),
      .hide_o            (tk_hide),
      .busy_o            (tk_busy)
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

  // Release hold of the re-issue sources
  aqf_alloc_source u_source (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_leave_i    (re_finish),
      .re_channel_i  (re_channel),
      .take_leave_i  (tk_hide),
      .take_channel_i(tk_channel),
      .re_open_o     (re_open),
      .take_open_o   (take_open),
      .pushed_i      (pushed_i),
      .sent_i        (sent_i),
      .drained_o     (drained_o),
      .busy_o        (source_busy)
  );

  // Held-slot query of a block. The slices answer the query registered two
  // cycles back, so the answer also counts as busy while the query is newer
  // than that or a program of its stream, die and superblock started in the
  // cycle after it.
  query_t      query;
  query_t      query_q;
  query_t      query_last_q;
  logic        alloc_last_q;
  stream_t     alloc_last_stream_q;
  die_t        alloc_last_die_q;
  superblock_t alloc_last_superblock_q;

  assign query = '{
          stream: query_stream_i,
          die: query_die_i,
          superblock: query_superblock_i,
          planes: query_planes_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q                 <= '0;
      query_last_q            <= '0;
      alloc_last_q            <= 1'b0;
      alloc_last_stream_q     <= '0;
      alloc_last_die_q        <= '0;
      alloc_last_superblock_q <= '0;
    end else begin
      query_q                 <= query;
      query_last_q            <= query_q;
      alloc_last_q            <= alloc_valid_i;
      alloc_last_stream_q     <= alloc_stream_i;
      alloc_last_die_q        <= alloc_die_i;
      alloc_last_superblock_q <= alloc_superblock_i;
    end
  end

  assign query_busy_o = query_busy_i[die_channel(
      query_last_q.die
  )] || (query != query_q) || (query_q != query_last_q) ||
      (alloc_last_q && (alloc_last_stream_q == query_stream_i) &&
       (alloc_last_die_q == query_die_i) && (alloc_last_superblock_q == query_superblock_i));


  assign query_stream_o = query_q.stream;
  assign query_die_o = die_in_channel(query_q.die);
  assign query_superblock_o = query_q.superblock;
  assign query_planes_o = query_q.planes;

  assign busy_o = re_busy || tk_busy || drain_wait_q || source_busy || tk_req_valid_q;

  `AQF_ASSERT(pend_drain_flip_idle, drain_flip_o |-> !drain_wait_q, clk_i, rst_ni)
  // The error handler holds a takeover request until the marks are made
  `AQF_ASSERT(
      pend_take_request_held,
      tk_req_valid_q |-> (take_valid_i && (take_stream_i == tk_req_stream_q) && (take_die_i == tk_req_die_q) && (take_superblock_i == tk_req_superblock_q) && (take_planes_i == tk_req_planes_q)),
      clk_i, rst_ni)
  `AQF_ASSERT(pend_take_ready_requested, take_ready_o |-> tk_req_valid_q, clk_i, rst_ni)
  // Re-issue data comes only from the channel that was read
  `AQF_ASSERT(pend_re_data_channel, (re_data_valid_i & ~(Channels'(1) << re_channel)) == '0, clk_i,
              rst_ni)
  `AQF_ASSERT(pend_re_one_read, re_rd_valid_o |-> !re_data_valid_i[re_channel], clk_i, rst_ni)

endmodule
