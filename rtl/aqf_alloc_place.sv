// Stream placement of the write allocator. Each stream has a cursor in its
// open superblock that fills one-shot programs die by die and word line by
// word line, and one stream places one unit a cycle. The first stage picks the
// stream, moves its cursor and reads the summary handle table, and the
// second (aqf_alloc_push) writes the unit and pushes its requests.

`include "aqf_assert.svh"

module aqf_alloc_place
  import aqf_pkg::*;
  import aqf_alloc_pkg::carry_t;
  import aqf_alloc_pkg::item_e;
  import aqf_alloc_pkg::item_t;
  import aqf_alloc_pkg::ItemHost;
  import aqf_alloc_pkg::ItemGc;
  import aqf_alloc_pkg::ItemReissue;
  import aqf_alloc_pkg::ItemMap;
#(
    localparam int unsigned HandleIndexWidth = index_width(SummaryHandles),
    localparam int unsigned TableAddrWidth = StreamWidth + DieWidth + PlaneWidth + HandleIndexWidth
) (
    input logic           clk_i,
    input logic           rst_ni,
    input handle_t        pad_handle_i,
    input logic    [31:0] pad_timeout_i,
    input logic           enable_i,

    // Units
    input  logic          host_unit_valid_i,
    output logic          host_unit_ready_o,
    input  host_unit_t    host_unit_i,
    input  logic          gc_unit_valid_i,
    output logic          gc_unit_ready_o,
    input  gc_unit_t      gc_unit_i,
    input  logic          reunit_valid_i,
    output logic          reunit_ready_o,
    input  gc_unit_t      reunit_i,
    input  logic          reunit_owned_i,
    input  carry_t        reunit_carry_i,
    input  logic          map_unit_valid_i,
    output logic          map_unit_ready_o,
    input  pending_unit_t map_unit_i,
    input  logic          host_pace_ok_i,
    input  logic          host_sb_ok_i,
    input  logic          gc_sb_ok_i,
    input  logic          gc_drop_i,
    // Re-issued unit dropped, with the carry it leaves
    output logic          drop_valid_o,
    output carry_t        drop_carry_o,

    output logic               host_placed_o,
    output logic               gc_placed_o,
    output logic [Streams-1:0] stream_placed_o,
    output logic               map_placed_valid_o,
    output pua_t               map_placed_o,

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

    // Plane-mask clear after a program fail, with the summary handles of the
    // cleared blocks while the table still holds them
    input  logic        clear_valid_i,
    output logic        clear_ready_o,
    input  stream_t     clear_stream_i,
    input  superblock_t clear_superblock_i,
    input  die_t        clear_die_i,
    input  plane_mask_t clear_planes_i,
    output logic        clear_table_ok_o,
    output handle_t     clear_handles_o   [Planes][SummaryHandles],
    output page_t       clear_extent_o,

    // Superblocks
    output logic      sb_req_valid_o,
    input  logic      sb_req_ready_i,
    output stream_t   sb_req_stream_o,
    // No superblock is free after a fatal AXI error, and none ever will be
    input  logic      sb_withdraw_i,
    input  logic      sb_grant_valid_i,
    output logic      sb_grant_ready_o,
    input  sb_grant_t sb_grant_i,

    // Superblock bookkeeping with the top
    input  logic        [Streams-1:0] close_busy_i,
    input  logic        [Streams-1:0] pad_request_i,
    input  logic                      epoch_i,
    output logic        [Streams-1:0] partial_o,
    output logic        [Streams-1:0] gen_o,
    output logic                      done_valid_o,
    output stream_t                   done_stream_o,
    output logic                      done_gen_o,
    output superblock_t               done_superblock_o,

    // Summary handles
    output logic                             walk_start_o,
    output stream_t                          walk_stream_o,
    output block_mask_t                      good_o         [Streams],
    input  logic        [       Streams-1:0] walk_waiting_i,
    input  logic                             walk_active_i,
    input  stream_t                          walk_stream_i,
    input  die_t                             walk_die_i,
    output logic                             table_rd_en_o,
    output logic        [TableAddrWidth-1:0] table_rd_addr_o,
    input  handle_t                          table_rd_data_i,
    input  logic                             table_busy_i,

    // Pending table
    output die_t                cursor_die_o      [Streams],
    input  logic                start_ok_i        [Streams],
    input  pending_slot_t       start_slot_i      [Streams],
    input  logic                room_i            [Streams],
    output logic                alloc_valid_o,
    output stream_t             alloc_stream_o,
    output die_t                alloc_die_o,
    output pending_slot_t       alloc_slot_o,
    output superblock_t         alloc_superblock_o,
    output page_t               alloc_page_o,
    output logic                alloc_summary_o,
    output plane_mask_t         alloc_planes_o,
    output logic                alloc_gen_o,
    output logic                alloc_epoch_o,
    output logic                unit_wr_valid_o,
    output die_t                unit_wr_die_o,
    output pending_addr_t       unit_wr_addr_o,
    output pending_unit_t       unit_wr_data_o,
    output logic                unit_wr_owned_o,
    output carry_t              unit_wr_carry_o,
    output logic                issue_valid_o,
    output stream_t             issue_stream_o,
    output die_t                issue_die_o,
    output pending_slot_t       issue_slot_o,
    output logic                issue_wait_o,
    output logic          [7:0] issue_target_o,
    input  logic          [2:0] issue_count_i,

    // Summary writes
    output logic           write_valid_o,
    output buf_cmd_t       write_o,
    input  logic     [3:0] write_count_i,
    input  logic     [7:0] writes_pushed_i,

    // Streams without a superblock and without a request for one
    output logic [Streams-1:0] empty_o,
    output logic               busy_o
);

  localparam int unsigned LastWordline = Wordlines - 1;

  typedef enum logic [2:0] {
    PhaseEmpty,
    PhaseRequest,
    PhaseGrant,
    PhaseOpening,
    PhaseOpen
  } sb_phase_e;

  function automatic plane_mask_t die_planes(block_mask_t mask, die_t die);
    return mask[int'(die)*Planes+:Planes];
  endfunction

  // First good plane at or above a plane, and whether there is one
  function automatic logic [PlaneWidth:0] plane_from(plane_mask_t mask, int unsigned start);
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      if (plane >= start && mask[plane]) begin
        return {1'b1, plane_t'(plane)};
      end
    end
    return '0;
  endfunction

  // Stream state
  sb_phase_e                   phase_q     [Streams];
  superblock_t                 superblock_q[Streams];
  block_mask_t                 good_q      [Streams];
  logic                        gen_q       [Streams];
  die_t                        die_q       [Streams];
  wordline_t                   wordline_q  [Streams];
  page_t                       base_page_q [Streams];
  logic          [        1:0] page_off_q  [Streams];
  plane_t                      plane_q     [Streams];
  unit_t                       unit_q      [Streams];
  program_unit_t               count_q     [Streams];
  pending_slot_t               slot_q      [Streams];
  logic                        summary_q   [Streams];
  logic                        pad_q       [Streams];
  logic          [       31:0] timer_q     [Streams];
  die_t                        next_die_q  [Streams];
  logic                        next_wrap_q [Streams];
  die_t                        first_die   [Streams];

  // A clear can take every plane of the die that a stream's cursor waits
  // on. That die is then passed over as if its program had been placed. The
  // skip waits for the clear's hold, which covers the registered die search,
  // and never runs in two cycles in a row, so the search sees each new die.
  logic          [Streams-1:0] skip;
  logic          [Streams-1:0] skip_gap_q;
  logic          [Streams-1:0] die_empty;
  logic                        fire_done;
  logic                        fire;
  logic          [Streams-1:0] clear_hold;

  for (genvar s = 0; s < Streams; s++) begin : g_skip
    assign die_empty[s] = (die_planes(good_q[s], die_q[s]) == '0);
    assign skip[s] = (phase_q[s] == PhaseOpen) && (count_q[s] == '0) && die_empty[s] &&
                     !clear_hold[s] && !skip_gap_q[s] && !fire_done;
  end

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    assign cursor_die_o[s] = die_q[s];
    assign good_o[s]       = good_q[s];
    assign partial_o[s]    = (count_q[s] != '0);
    assign gen_o[s]        = gen_q[s];
  end

  // Credits for everything the second stage pushes. A map-stream unit has no
  // map update, so it never waits for map queue room. Otherwise a map engine
  // whose ports are full of operations waiting for a write-back would stop
  // the very placement that completes the write-back.
  logic map_room;
  logic push_room;
  logic credit_ok;
  assign push_room = (write_count_i <= 4'd6) && (issue_count_i <= 3'd2);
  assign credit_ok = map_room && push_room;

  // Plane-mask clear after a program fail
  logic                               clear_read;
  logic                               clear_apply;
  logic        [         Streams-1:0] clear_pad;
  logic                               clear_busy;
  stream_t                            clear_stream;
  die_t                               clear_die;
  plane_mask_t                        clear_planes;
  plane_t                             clear_plane;
  logic        [HandleIndexWidth-1:0] clear_index;
  logic                               stream_open   [Streams];
  logic                               stream_filling[Streams];
  logic                               stream_last_wl[Streams];

  for (genvar s = 0; s < Streams; s++) begin : g_clear_state
    assign stream_open[s]    = (phase_q[s] == PhaseOpen) || (phase_q[s] == PhaseOpening);
    assign stream_filling[s] = (count_q[s] != '0);
    assign stream_last_wl[s] = (wordline_q[s] == wordline_t'(LastWordline));
  end

  aqf_alloc_clear u_clear (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_valid_i     (clear_valid_i),
      .clear_ready_o     (clear_ready_o),
      .clear_stream_i    (clear_stream_i),
      .clear_superblock_i(clear_superblock_i),
      .clear_die_i       (clear_die_i),
      .clear_planes_i    (clear_planes_i),
      .clear_table_ok_o  (clear_table_ok_o),
      .clear_handles_o   (clear_handles_o),
      .clear_extent_o    (clear_extent_o),
      .open_i            (stream_open),
      .superblock_i      (superblock_q),
      .filling_i         (stream_filling),
      .die_i             (die_q),
      .last_wordline_i   (stream_last_wl),
      .base_page_i       (base_page_q),
      .summary_i         (summary_q),
      .fire_i            (fire),
      .table_busy_i      (table_busy_i),
      .table_rd_data_i   (table_rd_data_i),
      .read_o            (clear_read),
      .apply_o           (clear_apply),
      .hold_o            (clear_hold),
      .pad_o             (clear_pad),
      .stream_o          (clear_stream),
      .die_o             (clear_die),
      .planes_o          (clear_planes),
      .plane_o           (clear_plane),
      .index_o           (clear_index),
      .busy_o            (clear_busy)
  );

  // Stream pick
  logic    req_valid_q;
  stream_t req_stream_q;
  logic    grant_wait_q;
  stream_t pick;
  logic    req_start;
  stream_t req_pick;
  logic    open         [Streams];
  logic    empty        [Streams];
  logic    filling      [Streams];

  for (genvar s = 0; s < Streams; s++) begin : g_pick_state
    assign open[s]    = (phase_q[s] == PhaseOpen);
    assign empty[s]   = (phase_q[s] == PhaseEmpty);
    assign filling[s] = (count_q[s] != '0);
    assign empty_o[s] = empty[s];
  end

  aqf_alloc_pick u_pick (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .open_i        (open),
      .empty_i       (empty),
      .good_i        (good_q),
      .die_i         (die_q),
      .filling_i     (filling),
      .summary_i     (summary_q),
      .pad_i         (pad_q),
      .first_die_o   (first_die),
      .next_die_o    (next_die_q),
      .next_wrap_o   (next_wrap_q),
      .host_valid_i  (host_unit_valid_i),
      .host_cold_i   (host_unit_i.cold),
      .host_pace_ok_i(host_pace_ok_i),
      .host_sb_ok_i  (host_sb_ok_i),
      .gc_sb_ok_i    (gc_sb_ok_i),
      .gc_valid_i    (gc_unit_valid_i),
      .reunit_valid_i(reunit_valid_i),
      .map_valid_i   (map_unit_valid_i),
      .push_room_i   (push_room),
      .credit_ok_i   (credit_ok),
      .walk_waiting_i(walk_waiting_i),
      .walk_active_i (walk_active_i),
      .walk_stream_i (walk_stream_i),
      .walk_die_i    (walk_die_i),
      .start_ok_i    (start_ok_i),
      .room_i        (room_i),
      .table_busy_i  (table_busy_i),
      .clear_hold_i  (clear_hold),
      .clear_pad_i   (clear_pad),
      .close_busy_i  (close_busy_i),
      .request_busy_i(req_valid_q || grant_wait_q),
      .fire_o        (fire),
      .pick_o        (pick),
      .req_start_o   (req_start),
      .req_pick_o    (req_pick)
  );

  // Cursor of the picked stream
  plane_mask_t                cur_planes;
  logic                       starting;
  plane_t                     cur_plane;
  logic        [PlaneWidth:0] next_plane;
  logic                       last_unit;
  logic                       page_done;
  logic                       full;
  page_t                      cur_page;
  item_e                      cur_kind;
  logic        [        31:0] entry;

  assign cur_planes = die_planes(good_q[pick], die_q[pick]);
  assign starting = (count_q[pick] == '0);
  assign cur_plane = starting ? plane_t'(plane_from(cur_planes, 0)) : plane_q[pick];
  assign next_plane = plane_from(cur_planes, int'(cur_plane) + 1);
  assign last_unit = (unit_q[pick] == unit_t'(UnitsPerPage - 1));
  assign page_done = last_unit && !next_plane[PlaneWidth];
  assign full = page_done && (summary_q[pick] || (page_off_q[pick] == 2'd2));
  assign cur_page   = summary_q[pick] ? page_t'(SummaryPage)
                                      : base_page_q[pick] + page_t'(page_off_q[pick]);
  assign entry = 32'({cur_page, unit_q[pick]});
  assign fire_done = fire && full && summary_q[pick];

  // Dropped GC-stream units. The GC stream has no superblock here, so it is
  // never picked. A relocated unit goes back to the GC engine, which releases
  // its handle. A re-issued unit is swapped from its failed PUA to lost, so
  // the error handler still gets one answer per unit, and keeps its handle
  // because reads of the failed slot may still copy from it.
  logic     reunit_drop;
  logic     drop_valid_q;
  gc_unit_t drop_unit_q;
  carry_t   drop_carry_q;

  assign reunit_drop = gc_drop_i && reunit_valid_i && map_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
      drop_unit_q  <= '0;
      drop_carry_q <= '0;
    end else begin
      drop_valid_q <= reunit_drop;
      if (reunit_drop) begin
        drop_unit_q  <= reunit_i;
        drop_carry_q <= reunit_carry_i;
      end
    end
  end

  assign drop_valid_o = drop_valid_q;
  assign drop_carry_o = drop_carry_q;

  assign host_unit_ready_o = fire && (cur_kind == ItemHost);
  assign gc_unit_ready_o = (fire && (cur_kind == ItemGc)) || (gc_drop_i && !reunit_valid_i);
  assign reunit_ready_o = (fire && (cur_kind == ItemReissue)) || reunit_drop;
  assign map_unit_ready_o = fire && (cur_kind == ItemMap);

  // Slot allocation at the first unit of a program
  assign alloc_valid_o = fire && starting;
  assign alloc_stream_o = pick;
  assign alloc_die_o = die_q[pick];
  assign alloc_slot_o = start_slot_i[pick];
  assign alloc_superblock_o = superblock_q[pick];
  assign alloc_page_o = summary_q[pick] ? page_t'(SummaryPage) : base_page_q[pick];
  assign alloc_summary_o = summary_q[pick];
  assign alloc_planes_o = cur_planes;
  assign alloc_gen_o = gen_q[pick];
  assign alloc_epoch_o = epoch_i;

  // Summary handle of the unit, or of the summary program beat
  logic [HandleIndexWidth-1:0] table_index;
  assign table_index     = summary_q[pick] ? HandleIndexWidth'(unit_q[pick])
                                           : HandleIndexWidth'(entry >> 10);
  assign table_rd_en_o = fire || clear_read;
  assign table_rd_addr_o = fire ? {pick, die_q[pick], cur_plane, table_index} :
                                  {clear_stream, clear_die, clear_plane, clear_index};

  // Stage B register
  logic  item_valid_q;
  item_t item_q;
  item_t item_d;

  aqf_alloc_item u_item (
      .stream_i(pick),
      .summary_i(summary_q[pick]),
      .pad_i(pad_q[pick]),
      .slot_i(starting ? start_slot_i[pick] : slot_q[pick]),
      .index_i(count_q[pick]),
      .pua_i(
      '{
          superblock: superblock_q[pick],
          page: cur_page,
          die: die_q[pick],
          plane: cur_plane,
          unit: unit_q[pick]
      }
      ),
      .full_i(full),
      .pad_handle_i(pad_handle_i),
      .host_unit_i(host_unit_i),
      .reunit_valid_i(reunit_valid_i),
      .reunit_i(reunit_i),
      .reunit_owned_i(reunit_owned_i),
      .reunit_carry_i(reunit_carry_i),
      .gc_unit_i(gc_unit_i),
      .map_unit_i(map_unit_i),
      .kind_o(cur_kind),
      .item_o(item_d)
  );

  // Cursor, superblock and timer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q       <= 1'b0;
      req_stream_q      <= '0;
      grant_wait_q      <= 1'b0;
      item_valid_q      <= 1'b0;
      item_q            <= '0;
      done_valid_o      <= 1'b0;
      done_stream_o     <= '0;
      done_gen_o        <= 1'b0;
      done_superblock_o <= '0;
      skip_gap_q        <= '0;
      for (int unsigned s = 0; s < Streams; s++) begin
        phase_q[s]      <= PhaseEmpty;
        superblock_q[s] <= '0;
        good_q[s]       <= '0;
        gen_q[s]        <= 1'b0;
        die_q[s]        <= '0;
        wordline_q[s]   <= '0;
        base_page_q[s]  <= '0;
        page_off_q[s]   <= '0;
        plane_q[s]      <= '0;
        unit_q[s]       <= '0;
        count_q[s]      <= '0;
        slot_q[s]       <= '0;
        summary_q[s]    <= 1'b0;
        pad_q[s]        <= 1'b0;
        timer_q[s]      <= '0;
      end
    end else begin
      // Superblock request and grant, one at a time
      if (req_start) begin
        req_valid_q       <= 1'b1;
        req_stream_q      <= req_pick;
        phase_q[req_pick] <= PhaseRequest;
      end else if (req_valid_q && sb_req_ready_i) begin
        req_valid_q           <= 1'b0;
        grant_wait_q          <= 1'b1;
        phase_q[req_stream_q] <= PhaseGrant;
      end else if (req_valid_q && sb_withdraw_i) begin
        // A request made before the fatal error at an empty free list would
        // wait for good. Taking it back leaves the stream empty, so that its
        // units are dropped.
        req_valid_q           <= 1'b0;
        phase_q[req_stream_q] <= PhaseEmpty;
      end
      if (sb_grant_valid_i && sb_grant_ready_o) begin
        grant_wait_q               <= 1'b0;
        phase_q[req_stream_q]      <= PhaseOpening;
        superblock_q[req_stream_q] <= sb_grant_i.superblock;
        good_q[req_stream_q]       <= ~sb_grant_i.retired;
        gen_q[req_stream_q]        <= !gen_q[req_stream_q];
      end
      if (clear_apply) begin
        for (int unsigned plane = 0; plane < Planes; plane++) begin
          if (clear_planes[plane]) begin
            good_q[clear_stream][int'(clear_die)*Planes+plane] <= 1'b0;
          end
        end
      end
      for (int unsigned s = 0; s < Streams; s++) begin
        if (phase_q[s] == PhaseOpening) begin
          phase_q[s]     <= PhaseOpen;
          die_q[s]       <= first_die[s];
          wordline_q[s]  <= '0;
          base_page_q[s] <= '0;
          page_off_q[s]  <= '0;
          unit_q[s]      <= '0;
          count_q[s]     <= '0;
          summary_q[s]   <= 1'b0;
          pad_q[s]       <= 1'b0;
        end
      end

      // Pad timer and pad requests
      for (int unsigned s = 0; s < Streams; s++) begin
        if ((count_q[s] == '0) || (fire && (pick == stream_t'(s)))) begin
          timer_q[s] <= '0;
        end else if (timer_q[s] != '1) begin
          timer_q[s] <= timer_q[s] + 1'b1;
        end
        // A map-stream pad starts only on a page boundary, because the four
        // units of a translation page must share one page
        if ((count_q[s] != '0) && ((stream_e'(s) != StreamMap) || (unit_q[s] == '0)) &&
            (pad_request_i[s] || clear_pad[s] || (timer_q[s] >= pad_timeout_i))) begin
          pad_q[s] <= 1'b1;
        end
      end

      // Cursor of the placed stream
      done_valid_o <= 1'b0;
      item_valid_q <= fire;
      if (fire) begin
        item_q <= item_d;
        count_q[pick] <= count_q[pick] + 1'b1;
        if (starting) begin
          slot_q[pick] <= start_slot_i[pick];
        end
        unit_q[pick] <= unit_q[pick] + 1'b1;
        if (page_done) begin
          plane_q[pick]    <= plane_t'(plane_from(cur_planes, 0));
          page_off_q[pick] <= page_off_q[pick] + 1'b1;
        end else if (last_unit) begin
          plane_q[pick] <= plane_t'(next_plane);
        end else begin
          plane_q[pick] <= cur_plane;
        end
        if (full) begin
          count_q[pick]    <= '0;
          page_off_q[pick] <= '0;
          pad_q[pick]      <= 1'b0;
          if (summary_q[pick]) begin
            summary_q[pick] <= 1'b0;
            die_q[pick]     <= next_die_q[pick];
            if (next_wrap_q[pick]) begin
              phase_q[pick]     <= PhaseEmpty;
              done_valid_o      <= 1'b1;
              done_stream_o     <= pick;
              done_gen_o        <= gen_q[pick];
              done_superblock_o <= superblock_q[pick];
            end
          end else if (wordline_q[pick] == wordline_t'(LastWordline)) begin
            summary_q[pick] <= 1'b1;
          end else begin
            die_q[pick] <= next_die_q[pick];
            if (next_wrap_q[pick]) begin
              wordline_q[pick]  <= wordline_q[pick] + 1'b1;
              base_page_q[pick] <= base_page_q[pick] + page_t'(PagesPerWordline);
            end
          end
        end
      end

      // Die without a good plane
      for (int unsigned s = 0; s < Streams; s++) begin
        skip_gap_q[s] <= skip[s];
        if (skip[s]) begin
          die_q[s]     <= next_die_q[s];
          summary_q[s] <= 1'b0;
          if (next_wrap_q[s]) begin
            if (summary_q[s] || (wordline_q[s] == wordline_t'(LastWordline))) begin
              phase_q[s]        <= PhaseEmpty;
              done_valid_o      <= 1'b1;
              done_stream_o     <= stream_t'(s);
              done_gen_o        <= gen_q[s];
              done_superblock_o <= superblock_q[s];
            end else begin
              wordline_q[s]  <= wordline_q[s] + 1'b1;
              base_page_q[s] <= base_page_q[s] + page_t'(PagesPerWordline);
            end
          end
        end
      end
    end
  end

  assign sb_req_valid_o   = req_valid_q;
  assign sb_req_stream_o  = req_stream_q;
  assign sb_grant_ready_o = grant_wait_q;
  assign walk_start_o     = sb_grant_valid_i && sb_grant_ready_o;
  assign walk_stream_o    = req_stream_q;

  // Second stage
  logic push_busy;

  aqf_alloc_push u_push (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pad_handle_i      (pad_handle_i),
      .item_valid_i      (item_valid_q),
      .item_i            (item_q),
      .drop_valid_i      (drop_valid_q),
      .drop_unit_i       (drop_unit_q),
      .table_rd_data_i   (table_rd_data_i),
      .writes_pushed_i   (writes_pushed_i),
      .unit_wr_valid_o   (unit_wr_valid_o),
      .unit_wr_die_o     (unit_wr_die_o),
      .unit_wr_addr_o    (unit_wr_addr_o),
      .unit_wr_data_o    (unit_wr_data_o),
      .unit_wr_owned_o   (unit_wr_owned_o),
      .unit_wr_carry_o   (unit_wr_carry_o),
      .write_valid_o     (write_valid_o),
      .write_o           (write_o),
      .issue_valid_o     (issue_valid_o),
      .issue_stream_o    (issue_stream_o),
      .issue_die_o       (issue_die_o),
      .issue_slot_o      (issue_slot_o),
      .issue_wait_o      (issue_wait_o),
      .issue_target_o    (issue_target_o),
      .host_map_valid_o  (host_map_valid_o),
      .host_map_ready_i  (host_map_ready_i),
      .host_map_o        (host_map_o),
      .gc_map_valid_o    (gc_map_valid_o),
      .gc_map_ready_i    (gc_map_ready_i),
      .gc_map_o          (gc_map_o),
      .err_map_valid_o   (err_map_valid_o),
      .err_map_ready_i   (err_map_ready_i),
      .err_map_o         (err_map_o),
      .map_room_o        (map_room),
      .host_placed_o     (host_placed_o),
      .gc_placed_o       (gc_placed_o),
      .stream_placed_o   (stream_placed_o),
      .map_placed_valid_o(map_placed_valid_o),
      .map_placed_o      (map_placed_o),
      .busy_o            (push_busy)
  );

  always_comb begin
    busy_o = push_busy || clear_busy;
    for (int unsigned s = 0; s < Streams; s++) begin
      busy_o = busy_o || summary_q[s] || pad_q[s] || (count_q[s] != '0);
    end
  end

  `AQF_ASSERT(place_grant_stream,
              (sb_grant_valid_i && sb_grant_ready_o) |-> (sb_grant_i.stream == req_stream_q),
              clk_i, rst_ni)
  // The superblock request handshake, which only a withdrawal may break
  logic sb_req_waiting;
  assign sb_req_waiting = sb_req_valid_o && !sb_req_ready_i;

  `AQF_ASSERT(place_sb_req_hold, (sb_req_waiting && !sb_withdraw_i) |=> sb_req_valid_o, clk_i,
              rst_ni)
  `AQF_ASSERT(place_sb_req_stable,
              sb_req_waiting |=> (!sb_req_valid_o || $stable(sb_req_stream_o)), clk_i, rst_ni)
  `AQF_ASSERT(place_sb_req_withdraw,
              (sb_req_waiting && sb_withdraw_i) |=> (phase_q[req_stream_q] == PhaseEmpty), clk_i,
              rst_ni)
  `AQF_ASSERT_KNOWN(place_err_map_valid_known, {err_map_valid_o, clear_ready_o}, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(place_sb_req_valid_known, sb_req_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(place_unit_ready_known, host_unit_ready_o, clk_i, rst_ni)
  `AQF_ASSERT(place_grant_has_good_die,
              (sb_grant_valid_i && sb_grant_ready_o) |-> (sb_grant_i.retired != '1), clk_i, rst_ni)
  `AQF_ASSERT(place_plane_good, fire |-> cur_planes[cur_plane], clk_i, rst_ni)
  `AQF_ASSERT(place_drop_not_placed, gc_drop_i |-> !(fire && (pick == stream_t'(StreamGc))),
              clk_i, rst_ni)
  `AQF_ASSERT(place_skip_one_done, !(fire_done && (skip != '0)), clk_i, rst_ni)
  `AQF_ASSERT(place_skip_not_picked, fire |-> !skip[pick], clk_i, rst_ni)
  `AQF_ASSERT(place_index_range, fire |-> (32'(count_q[pick]) < UnitsPerProgram), clk_i, rst_ni)
  `AQF_ASSERT_INIT(place_wordlines_check, (PagesPerBlock - 1) % PagesPerWordline == 0)

endmodule
