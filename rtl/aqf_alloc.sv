// Write allocator. Host and GC units are placed into one-shot programs of
// each stream's open superblock, written into the pending-program table and
// mapped, and full programs go to the die scheduler. Handles are released when
// their program passes. This level holds the flush fence and the superblock
// close bookkeeping.

`include "aqf_assert.svh"

module aqf_alloc
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    // The assertions also sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the pad fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic init_done_o,
    output logic idle_o,

    // Units
    input  logic              host_unit_valid_i,
    output logic              host_unit_ready_o,
    input  host_unit_t        host_unit_i,
    input  logic              gc_unit_valid_i,
    output logic              gc_unit_ready_o,
    input  gc_unit_t          gc_unit_i,
    input  logic              host_pace_ok_i,
    // A host stream asks for a superblock only while the block manager can
    // grant it, so a request it must hold back never blocks the GC stream
    input  superblock_count_t free_count_i,
    input  logic              fatal_i,
    // Host streams whose next unit must be dropped, because the fatal AXI
    // error has been taken and they have no superblock and none is free
    output logic [Streams-1:0] host_drop_o,
    // The same for the GC stream. The GC engine then takes back every unit
    // it offers, and re-issued units are swapped to lost instead of placed.
    output logic               gc_drop_o,

    output logic                 host_placed_o,
    output logic                 gc_placed_o,
    output logic   [Streams-1:0] stream_placed_o,
    output count_t               nand_programmed_o,
    // GC units durable and placed, in placement order, for the erase rule
    output logic   [       31:0] gc_durable_o,
    output logic   [       31:0] gc_placed_total_o,

    // Map updates
    output logic     host_map_valid_o,
    input  logic     host_map_ready_i,
    output map_req_t host_map_o,
    output logic     gc_map_valid_o,
    input  logic     gc_map_ready_i,
    output map_req_t gc_map_o,
    output logic     err_map_valid_o,
    input  logic     err_map_ready_i,
    output map_req_t err_map_o,

    // Error handler
    output logic          fail_valid_o,
    input  logic          fail_ready_i,
    output stream_t       fail_stream_o,
    output die_t          fail_die_o,
    output pending_slot_t fail_slot_o,
    output superblock_t   fail_superblock_o,
    output page_t         fail_page_o,
    output logic          fail_summary_o,
    output plane_mask_t   fail_planes_o,
    input  logic          fail_defer_i,
    input  logic          clear_valid_i,
    output logic          clear_ready_o,
    input  stream_t       clear_stream_i,
    input  superblock_t   clear_superblock_i,
    input  die_t          clear_die_i,
    input  plane_mask_t   clear_planes_i,
    output logic          clear_table_ok_o,
    output handle_t       clear_handles_o     [Planes][SummaryHandles],
    output page_t         clear_extent_o,
    input  logic          reissue_valid_i,
    output logic          reissue_ready_o,
    input  stream_t       reissue_stream_i,
    input  die_t          reissue_die_i,
    input  pending_slot_t reissue_slot_i,
    output logic          reissue_done_valid_o,
    input  logic          reissue_done_ready_i,
    output handle_t       reissue_handles_o   [Planes][SummaryHandles],
    input  logic          take_valid_i,
    output logic          take_ready_o,
    input  stream_t       take_stream_i,
    input  die_t          take_die_i,
    input  superblock_t   take_superblock_i,
    input  plane_mask_t   take_planes_i,
    output logic          take_done_valid_o,
    input  logic          take_done_ready_i,
    output logic          take_summary_o,
    output handle_t       take_handles_o      [Planes][SummaryHandles],
    input  stream_t       query_stream_i,
    input  die_t          query_die_i,
    input  superblock_t   query_superblock_i,
    input  plane_mask_t   query_planes_i,
    output logic          query_busy_o,

    // Flush fence
    input  logic fence_valid_i,
    output logic fence_ready_o,
    input  tag_t fence_tag_i,
    output logic fence_done_valid_o,
    input  logic fence_done_ready_i,
    output tag_t fence_done_tag_o,
    // A host unit of the fenced writes was dropped after a fatal AXI error
    output logic fence_done_lost_o,

    // Block manager
    output logic        sb_req_valid_o,
    input  logic        sb_req_ready_i,
    output stream_t     sb_req_stream_o,
    input  logic        sb_grant_valid_i,
    output logic        sb_grant_ready_o,
    input  sb_grant_t   sb_grant_i,
    output logic        sb_closed_valid_o,
    input  logic        sb_closed_ready_i,
    output superblock_t sb_closed_o,

    // Die scheduler
    output logic     prog_req_valid_o,
    input  logic     prog_req_ready_i,
    output die_req_t prog_req_o,
    input  logic     prog_cpl_valid_i,
    output logic     prog_cpl_ready_o,
    input  die_cpl_t prog_cpl_i,

    input  logic          [Channels-1:0] pend_rd_en_i,
    input  pending_addr_t                pend_rd_addr_i[Channels],
    output pending_unit_t                pend_rd_data_o[Channels],

    // Pending lookup from the read router
    input  logic            pend_lookup_valid_i,
    output logic            pend_lookup_ready_o,
    input  pending_lookup_t pend_lookup_i,
    output logic            pend_result_valid_o,
    input  logic            pend_result_ready_i,
    output pending_result_t pend_result_o,
    // Drain of the host reads that could still name a slot leaving the
    // lookups
    output logic            drain_flip_o,
    input  logic            drain_done_i,

    // Buffer commands and owned handles
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    input  logic     own_valid_i,
    output logic     own_ready_o,
    input  handle_t  own_handle_i,
    // One owned GC data handle released after its program passed
    output logic     gc_data_release_o,

    // Map stream (/C): translation-page units, each page's placement and pass
    input  logic          map_unit_valid_i,
    output logic          map_unit_ready_o,
    input  pending_unit_t map_unit_i,
    // Pad the map stream's filling program whenever no map unit waits, so a
    // quiesce need not wait for the pad timer
    input  logic          map_pad_i,
    output logic          map_placed_valid_o,
    output pua_t          map_placed_o,
    output logic          map_passed_valid_o,
    output pua_t          map_passed_o,
    // Pages of a failed map-stream program, sent again by the map engine
    output logic          map_failed_valid_o,
    output pua_t          map_failed_o,
    // One map-stream handle released after its program passed
    output logic          map_data_release_o
);

  localparam int unsigned HandleIndexWidth = index_width(SummaryHandles);
  localparam int unsigned TableAddrWidth = StreamWidth + DieWidth + PlaneWidth + HandleIndexWidth;
  localparam int unsigned ProgramCountWidth = $clog2(Streams * Dies * PendingSlots + 1);

  typedef logic [ProgramCountWidth-1:0] program_count_t;

  logic init_pend;
  logic init_summary;
  logic enable;

  assign enable      = init_pend && init_summary;
  assign init_done_o = enable;

  // Placement to pending table
  die_t                               cursor_die         [ Streams];
  logic                               start_ok           [ Streams];
  pending_slot_t                      start_slot         [ Streams];
  logic                               store_room         [ Streams];
  logic                               alloc_valid;
  stream_t                            alloc_stream;
  die_t                               alloc_die;
  pending_slot_t                      alloc_slot;
  superblock_t                        alloc_superblock;
  page_t                              alloc_page;
  logic                               alloc_summary;
  plane_mask_t                        alloc_planes;
  logic                               alloc_gen;
  logic                               alloc_epoch;
  logic                               unit_wr_valid;
  die_t                               unit_wr_die;
  pending_addr_t                      unit_wr_addr;
  pending_unit_t                      unit_wr_data;
  logic                               unit_wr_owned;
  logic                               issue_valid;
  stream_t                            issue_stream;
  die_t                               issue_die;
  pending_slot_t                      issue_slot;
  logic                               issue_wait;
  logic          [               7:0] issue_target;
  logic          [               2:0] issue_count;

  // Placement to buffer side
  logic                               write_valid;
  buf_cmd_t                           write_cmd;
  logic          [               3:0] write_count;
  logic          [               7:0] writes_pushed;
  logic          [               7:0] writes_done;

  // Summary walk
  logic                               walk_start;
  stream_t                            walk_stream;
  block_mask_t                        good               [ Streams];
  logic          [       Streams-1:0] walk_waiting;
  logic                               walk_active;
  stream_t                            walk_active_stream;
  die_t                               walk_die;
  logic                               table_rd_en;
  logic          [TableAddrWidth-1:0] table_rd_addr;
  handle_t                            table_rd_data;
  logic                               table_busy;

  // Completions, releases and copies
  logic                               passed_valid;
  stream_t                            passed_stream;
  logic                               passed_gen;
  logic                               passed_epoch;
  logic                               reunit_valid;
  logic                               reunit_ready;
  gc_unit_t                           reunit;
  logic                               reunit_owned;
  carry_t                             reunit_carry;
  carry_t                             unit_wr_carry;
  logic          [               1:0] carry_idle;
  logic          [      Channels-1:0] result_valid;
  logic          [      Channels-1:0] result_ready;
  store_result_t                      result             [Channels];
  logic                               slots_busy;
  logic                               place_busy;
  logic                               cpl_busy;
  logic                               mappass_busy;
  logic                               map_pass_valid;
  superblock_t                        map_pass_superblock;
  die_t                               map_pass_die;
  page_t                              map_pass_page;
  plane_mask_t                        map_pass_planes;

  // Bookkeeping with placement
  logic          [       Streams-1:0] close_busy;
  logic          [       Streams-1:0] pad_request;
  logic          [       Streams-1:0] take_pad;
  logic                               epoch_q;
  logic          [       Streams-1:0] partial;
  logic          [       Streams-1:0] gen;
  logic                               done_valid;
  stream_t                            done_stream;
  logic                               done_gen;
  superblock_t                        done_superblock;

  // Host streams and the reserve. GC frees no superblock after a fatal AXI
  // error, so the host streams may then take the reserve too.
  logic               free_none;
  logic               host_sb_ok;
  logic               gc_sb_ok;
  logic               drop_valid;
  carry_t             drop_carry;
  // The map stream's bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Streams-1:0] stream_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  assign free_none  = (free_count_i == '0);
  assign host_sb_ok = fatal_i ? !free_none : (free_count_i > cfg_i.reserve);
  assign gc_sb_ok   = !(fatal_i && free_none);
  assign gc_drop_o  = fatal_i && free_none && stream_empty[StreamGc];

  always_comb begin
    host_drop_o             = '0;
    host_drop_o[StreamHot]  = fatal_i && free_none && stream_empty[StreamHot];
    host_drop_o[StreamCold] = fatal_i && free_none && stream_empty[StreamCold];
  end

  aqf_alloc_place u_place (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pad_handle_i      (cfg_i.pad_handle),
      .pad_timeout_i     (cfg_i.pad_timeout),
      .enable_i          (enable),
      .host_unit_valid_i (host_unit_valid_i),
      .host_unit_ready_o (host_unit_ready_o),
      .host_unit_i       (host_unit_i),
      .gc_unit_valid_i   (gc_unit_valid_i),
      .gc_unit_ready_o   (gc_unit_ready_o),
      .gc_unit_i         (gc_unit_i),
      .reunit_valid_i    (reunit_valid),
      .reunit_ready_o    (reunit_ready),
      .reunit_i          (reunit),
      .reunit_owned_i    (reunit_owned),
      .reunit_carry_i    (reunit_carry),
      .map_unit_valid_i  (map_unit_valid_i),
      .map_unit_ready_o  (map_unit_ready_o),
      .map_unit_i        (map_unit_i),
      .host_pace_ok_i    (host_pace_ok_i),
      .host_sb_ok_i      (host_sb_ok),
      .gc_sb_ok_i        (gc_sb_ok),
      .gc_drop_i         (gc_drop_o),
      .drop_valid_o      (drop_valid),
      .drop_carry_o      (drop_carry),
      .host_placed_o     (host_placed_o),
      .gc_placed_o       (gc_placed_o),
      .stream_placed_o   (stream_placed_o),
      .map_placed_valid_o(map_placed_valid_o),
      .map_placed_o      (map_placed_o),
      .host_map_valid_o  (host_map_valid_o),
      .host_map_ready_i  (host_map_ready_i),
      .host_map_o        (host_map_o),
      .gc_map_valid_o    (gc_map_valid_o),
      .gc_map_ready_i    (gc_map_ready_i),
      .gc_map_o          (gc_map_o),
      .err_map_valid_o   (err_map_valid_o),
      .err_map_ready_i   (err_map_ready_i),
      .err_map_o         (err_map_o),
      .clear_valid_i     (clear_valid_i),
      .clear_ready_o     (clear_ready_o),
      .clear_stream_i    (clear_stream_i),
      .clear_superblock_i(clear_superblock_i),
      .clear_die_i       (clear_die_i),
      .clear_planes_i    (clear_planes_i),
      .clear_table_ok_o  (clear_table_ok_o),
      .clear_handles_o   (clear_handles_o),
      .clear_extent_o    (clear_extent_o),
      .sb_req_valid_o    (sb_req_valid_o),
      .sb_req_ready_i    (sb_req_ready_i),
      .sb_req_stream_o   (sb_req_stream_o),
      .sb_withdraw_i     (fatal_i && free_none),
      .sb_grant_valid_i  (sb_grant_valid_i),
      .sb_grant_ready_o  (sb_grant_ready_o),
      .sb_grant_i        (sb_grant_i),
      .close_busy_i      (close_busy),
      .pad_request_i     (pad_request),
      .epoch_i           (epoch_q),
      .partial_o         (partial),
      .gen_o             (gen),
      .done_valid_o      (done_valid),
      .done_stream_o     (done_stream),
      .done_gen_o        (done_gen),
      .done_superblock_o (done_superblock),
      .walk_start_o      (walk_start),
      .walk_stream_o     (walk_stream),
      .good_o            (good),
      .walk_waiting_i    (walk_waiting),
      .walk_active_i     (walk_active),
      .walk_stream_i     (walk_active_stream),
      .walk_die_i        (walk_die),
      .table_rd_en_o     (table_rd_en),
      .table_rd_addr_o   (table_rd_addr),
      .table_rd_data_i   (table_rd_data),
      .table_busy_i      (table_busy),
      .cursor_die_o      (cursor_die),
      .start_ok_i        (start_ok),
      .start_slot_i      (start_slot),
      .room_i            (store_room),
      .alloc_valid_o     (alloc_valid),
      .alloc_stream_o    (alloc_stream),
      .alloc_die_o       (alloc_die),
      .alloc_slot_o      (alloc_slot),
      .alloc_superblock_o(alloc_superblock),
      .alloc_page_o      (alloc_page),
      .alloc_summary_o   (alloc_summary),
      .alloc_planes_o    (alloc_planes),
      .alloc_gen_o       (alloc_gen),
      .alloc_epoch_o     (alloc_epoch),
      .unit_wr_valid_o   (unit_wr_valid),
      .unit_wr_die_o     (unit_wr_die),
      .unit_wr_addr_o    (unit_wr_addr),
      .unit_wr_data_o    (unit_wr_data),
      .unit_wr_owned_o   (unit_wr_owned),
      .unit_wr_carry_o   (unit_wr_carry),
      .issue_valid_o     (issue_valid),
      .issue_stream_o    (issue_stream),
      .issue_die_o       (issue_die),
      .issue_slot_o      (issue_slot),
      .issue_wait_o      (issue_wait),
      .issue_target_o    (issue_target),
      .issue_count_i     (issue_count),
      .write_valid_o     (write_valid),
      .write_o           (write_cmd),
      .write_count_i     (write_count),
      .writes_pushed_i   (writes_pushed),
      .empty_o           (stream_empty),
      .busy_o            (place_busy)
  );

  aqf_alloc_summary u_summary (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_summary),
      .start_valid_i  (walk_start),
      .start_stream_i (walk_stream),
      .good_i         (good),
      .waiting_o      (walk_waiting),
      .active_o       (walk_active),
      .active_stream_o(walk_active_stream),
      .active_die_o   (walk_die),
      .own_valid_i    (own_valid_i),
      .own_ready_o    (own_ready_o),
      .own_handle_i   (own_handle_i),
      .rd_en_i        (table_rd_en),
      .rd_addr_i      (table_rd_addr),
      .rd_data_o      (table_rd_data),
      .write_busy_o   (table_busy)
  );

  aqf_alloc_pend u_pend (
      .clk_i               (clk_i),
      .carry_drop_i        (drop_valid),
      .carry_drop_kind_i   (drop_carry),
      .carry_idle_o        (carry_idle),
      .gc_durable_o        (gc_durable_o),
      .gc_placed_total_o   (gc_placed_total_o),
      .rst_ni              (rst_ni),
      .pad_handle_i        (cfg_i.pad_handle),
      .init_done_o         (init_pend),
      .enable_i            (enable),
      .cursor_die_i        (cursor_die),
      .start_ok_o          (start_ok),
      .start_slot_o        (start_slot),
      .room_o              (store_room),
      .alloc_valid_i       (alloc_valid),
      .alloc_stream_i      (alloc_stream),
      .alloc_die_i         (alloc_die),
      .alloc_slot_i        (alloc_slot),
      .alloc_superblock_i  (alloc_superblock),
      .alloc_page_i        (alloc_page),
      .alloc_summary_i     (alloc_summary),
      .alloc_planes_i      (alloc_planes),
      .alloc_gen_i         (alloc_gen),
      .alloc_epoch_i       (alloc_epoch),
      .unit_wr_valid_i     (unit_wr_valid),
      .unit_wr_die_i       (unit_wr_die),
      .unit_wr_addr_i      (unit_wr_addr),
      .unit_wr_data_i      (unit_wr_data),
      .unit_wr_owned_i     (unit_wr_owned),
      .unit_wr_carry_i     (unit_wr_carry),
      .issue_valid_i       (issue_valid),
      .issue_stream_i      (issue_stream),
      .issue_die_i         (issue_die),
      .issue_slot_i        (issue_slot),
      .issue_wait_i        (issue_wait),
      .issue_target_i      (issue_target),
      .writes_done_i       (writes_done),
      .issue_count_o       (issue_count),
      .prog_req_valid_o    (prog_req_valid_o),
      .prog_req_ready_i    (prog_req_ready_i),
      .prog_req_o          (prog_req_o),
      .prog_cpl_valid_i    (prog_cpl_valid_i),
      .prog_cpl_ready_o    (prog_cpl_ready_o),
      .prog_cpl_i          (prog_cpl_i),
      .pend_rd_en_i        (pend_rd_en_i),
      .pend_rd_addr_i      (pend_rd_addr_i),
      .pend_rd_data_o      (pend_rd_data_o),
      .passed_valid_o      (passed_valid),
      .passed_stream_o     (passed_stream),
      .passed_gen_o        (passed_gen),
      .passed_epoch_o      (passed_epoch),
      .map_pass_valid_o    (map_pass_valid),
      .map_pass_superblock_o(map_pass_superblock),
      .map_pass_die_o      (map_pass_die),
      .map_pass_page_o     (map_pass_page),
      .map_pass_planes_o   (map_pass_planes),
      .nand_programmed_o   (nand_programmed_o),
      .fail_valid_o        (fail_valid_o),
      .fail_ready_i        (fail_ready_i),
      .fail_stream_o       (fail_stream_o),
      .fail_die_o          (fail_die_o),
      .fail_slot_o         (fail_slot_o),
      .fail_superblock_o   (fail_superblock_o),
      .fail_page_o         (fail_page_o),
      .fail_summary_o      (fail_summary_o),
      .fail_planes_o       (fail_planes_o),
      .fail_defer_i        (fail_defer_i),
      .reissue_valid_i     (reissue_valid_i),
      .reissue_ready_o     (reissue_ready_o),
      .reissue_stream_i    (reissue_stream_i),
      .reissue_die_i       (reissue_die_i),
      .reissue_slot_i      (reissue_slot_i),
      .reunit_valid_o      (reunit_valid),
      .reunit_ready_i      (reunit_ready),
      .reunit_o            (reunit),
      .reunit_owned_o      (reunit_owned),
      .reunit_carry_o      (reunit_carry),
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
      .take_pad_o          (take_pad),
      .drain_flip_o        (drain_flip_o),
      .drain_done_i        (drain_done_i),
      .query_stream_i      (query_stream_i),
      .query_die_i         (query_die_i),
      .query_superblock_i  (query_superblock_i),
      .query_planes_i      (query_planes_i),
      .query_busy_o        (query_busy_o),
      .pend_lookup_valid_i (pend_lookup_valid_i),
      .pend_lookup_ready_o (pend_lookup_ready_o),
      .pend_lookup_i       (pend_lookup_i),
      .pend_result_valid_o (pend_result_valid_o),
      .pend_result_ready_i (pend_result_ready_i),
      .pend_result_o       (pend_result_o),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result),
      .slots_busy_o        (slots_busy)
  );

  // Map-stream pass reports
  aqf_alloc_mappass u_mappass (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .prog_valid_i      (map_pass_valid),
      .prog_superblock_i (map_pass_superblock),
      .prog_die_i        (map_pass_die),
      .prog_page_i       (map_pass_page),
      .prog_planes_i     (map_pass_planes),
      .map_passed_valid_o(map_passed_valid_o),
      .map_passed_o      (map_passed_o),
      .busy_o            (mappass_busy)
  );

  aqf_alloc_cpl u_cpl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_i         (result),
      .write_valid_i    (write_valid),
      .write_i          (write_cmd),
      .write_count_o    (write_count),
      .writes_pushed_o  (writes_pushed),
      .writes_done_o    (writes_done),
      .buf_cmd_valid_o  (buf_cmd_valid_o),
      .buf_cmd_ready_i  (buf_cmd_ready_i),
      .buf_cmd_o        (buf_cmd_o),
      .gc_data_release_o(gc_data_release_o),
      .map_data_release_o(map_data_release_o),
      .busy_o           (cpl_busy)
  );


  // Host programs not yet passed, per fence epoch
  program_count_t host_open_q [2];
  logic           alloc_host;
  logic           passed_host;

  assign alloc_host = alloc_valid && ((alloc_stream == StreamHot) || (alloc_stream == StreamCold));
  assign passed_host = passed_valid && ((passed_stream == StreamHot) ||
                                        (passed_stream == StreamCold));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_open_q[0] <= '0;
      host_open_q[1] <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        host_open_q[e] <= host_open_q[e] +
                          program_count_t'(alloc_host && (alloc_epoch == e[0])) -
                          program_count_t'(passed_host && (passed_epoch == e[0]));
      end
    end
  end

  // Flush fence: flip the epoch, pad the partly filled host programs, then
  // wait for every host program of the old epoch. The pad request goes out
  // one cycle after the flip so that it also sees a program opened in the
  // cycle of the flip, which still belongs to the old epoch.
  logic fence_active_q;
  logic fence_arm_q;
  tag_t fence_tag_q;

  assign fence_ready_o = enable && !fence_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_active_q <= 1'b0;
      fence_arm_q    <= 1'b0;
      fence_tag_q    <= '0;
      epoch_q        <= 1'b0;
    end else begin
      fence_arm_q <= 1'b0;
      if (fence_valid_i && fence_ready_o) begin
        fence_active_q <= 1'b1;
        fence_arm_q    <= 1'b1;
        fence_tag_q    <= fence_tag_i;
        epoch_q        <= !epoch_q;
      end else if (fence_done_valid_o && fence_done_ready_i) begin
        fence_active_q <= 1'b0;
      end
    end
  end

  always_comb begin
    pad_request = take_pad;
    pad_request[StreamHot] = fence_arm_q || take_pad[StreamHot];
    pad_request[StreamCold] = fence_arm_q || take_pad[StreamCold];
    for (int unsigned s = 0; s < Streams; s++) begin
      if (stream_e'(s) == StreamMap) begin
        pad_request[s] = take_pad[s] || (map_pad_i && !map_unit_valid_i);
      end
    end
  end

  // Host units re-issued after a program fail count until their new programs
  // pass, wherever they were placed
  assign fence_done_valid_o = fence_active_q && !fence_arm_q && (host_open_q[!epoch_q] == '0) &&
                              carry_idle[!epoch_q];
  assign fence_done_tag_o = fence_tag_q;

  // Host units dropped after a fatal AXI error, per fence epoch. The carry
  // counts such a unit as finished so that the fence is not held for good,
  // but its data never reaches NAND, so the flush must not complete ok. The
  // mark then passes to the next epoch and stays until reset, because every
  // later flush covers the same write.
  logic dropped_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q[0] <= 1'b0;
      dropped_q[1] <= 1'b0;
    end else begin
      if (drop_valid && drop_carry.host) begin
        dropped_q[drop_carry.epoch] <= 1'b1;
      end
      if (fence_done_valid_o && fence_done_ready_i && dropped_q[!epoch_q]) begin
        dropped_q[epoch_q] <= 1'b1;
      end
    end
  end

  assign fence_done_lost_o = dropped_q[!epoch_q];

  // Superblock close: every program of a finished superblock has passed
  program_count_t open_programs_q[Streams][2];
  logic           finished_q     [Streams][2];
  superblock_t    finished_sb_q  [Streams][2];
  logic           closed_valid_q;
  superblock_t    closed_q;
  logic           close_pick;
  stream_t        close_stream;
  logic           close_gen;

  always_comb begin
    close_pick   = 1'b0;
    close_stream = '0;
    close_gen    = 1'b0;
    for (int s = Streams - 1; s >= 0; s--) begin
      for (int g = 1; g >= 0; g--) begin
        if (finished_q[s][g] && (open_programs_q[s][g] == '0)) begin
          close_pick   = 1'b1;
          close_stream = stream_t'(s);
          close_gen    = g[0];
        end
      end
    end
    close_pick = close_pick && (!closed_valid_q || sb_closed_ready_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        for (int unsigned g = 0; g < 2; g++) begin
          open_programs_q[s][g] <= '0;
          finished_q[s][g]      <= 1'b0;
          finished_sb_q[s][g]   <= '0;
        end
      end
      closed_valid_q <= 1'b0;
      closed_q       <= '0;
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        for (int unsigned g = 0; g < 2; g++) begin
          open_programs_q[s][g] <= open_programs_q[s][g] +
              program_count_t'(alloc_valid && (alloc_stream == stream_t'(s)) &&
                               (alloc_gen == g[0])) -
              program_count_t'(passed_valid && (passed_stream == stream_t'(s)) &&
                               (passed_gen == g[0]));
        end
      end
      if (close_pick) begin
        finished_q[close_stream][close_gen] <= 1'b0;
        closed_valid_q                      <= 1'b1;
        closed_q                            <= finished_sb_q[close_stream][close_gen];
      end else if (sb_closed_ready_i) begin
        closed_valid_q <= 1'b0;
      end
      if (done_valid) begin
        finished_q[done_stream][done_gen]    <= 1'b1;
        finished_sb_q[done_stream][done_gen] <= done_superblock;
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_close_busy
    assign close_busy[s] = finished_q[s][!gen[s]];
  end

  assign sb_closed_valid_o = closed_valid_q;
  assign sb_closed_o = closed_q;

  assign idle_o = enable && !place_busy && !cpl_busy && !slots_busy && !mappass_busy &&
                  !fence_active_q && (partial == '0);

  `AQF_ASSERT_HANDSHAKE(alloc_fence_done, fence_done_valid_o, fence_done_ready_i, {
                        fence_done_tag_o, fence_done_lost_o}, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(alloc_sb_closed, sb_closed_valid_o, sb_closed_ready_i, sb_closed_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_KNOWN(alloc_fence_done_known, fence_done_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(alloc_sb_closed_known, sb_closed_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(alloc_idle_known, idle_o, clk_i, rst_ni)
  logic any_ready;
  assign any_ready = host_unit_ready_o || gc_unit_ready_o || fence_ready_o ||
                     pend_lookup_ready_o || prog_cpl_ready_o || own_ready_o || sb_grant_ready_o;
  `AQF_ASSERT(alloc_closed_before_init, !enable |-> !any_ready, clk_i, rst_ni)
  `AQF_ASSERT(alloc_finish_once, done_valid |-> !finished_q[done_stream][done_gen], clk_i, rst_ni)
  `AQF_ASSERT(
      alloc_drop_before_done,
      (drop_valid && drop_carry.host && (drop_carry.epoch != epoch_q)) |-> !fence_done_valid_o,
      clk_i, rst_ni)
  `AQF_ASSERT(alloc_host_epoch_underflow, passed_host |-> (host_open_q[passed_epoch] != '0), clk_i,
              rst_ni)

endmodule
