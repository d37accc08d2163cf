// Re-issue reader of the write allocator. For a failed program named by the
// error handler, or for one slot of a takeover, it walks the slot's beats in
// order, reads those on the chosen planes from the channel's unit store and
// hands data units back to placement for the GC stream. The handles of a
// summary program are kept for the scrub. Units of a map-stream program are
// not placed again here: the map engine sends the page again from the same
// handles, so we only name each failed page by the PUA of its unit 0.

`include "aqf_assert.svh"

module aqf_alloc_reissue
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic          reissue_valid_i,
    output logic          reissue_ready_o,
    input  stream_t       reissue_stream_i,
    input  die_t          reissue_die_i,
    input  pending_slot_t reissue_slot_i,
    output logic          reissue_done_valid_o,
    input  logic          reissue_done_ready_i,
    output handle_t       reissue_handles_o   [Planes][SummaryHandles],
    output handle_t       take_handles_o      [Planes][SummaryHandles],

    // One slot of a takeover, named by its pool slot. Its handles add up
    // over the slots of one takeover until take_clear_i.
    input  logic        take_start_i,
    input  die_t        take_die_i,
    input  pool_slot_t  take_pool_i,
    input  plane_mask_t take_planes_i,
    input  logic        take_clear_i,
    output logic        take_read_done_o,

    // Slot of the failed program, looked up from its name by the channel
    // slice, or named by the takeover. The slice returns it registered.
    output stream_t       name_stream_o,
    output die_t          name_die_o,
    output pending_slot_t name_slot_o,
    output logic          take_o,
    input  pool_slot_t    pool_i,
    input  slot_hdr_t     hdr_i,
    input  plane_mask_t   fail_i,

    // Late lookups drained before the failed slot leaves the lookups
    output logic drain_req_o,
    input  logic drain_ack_i,

    // Store reads
    output logic         rd_valid_o,
    input  logic         rd_ready_i,
    output store_addr_t  rd_addr_o,
    input  logic         rd_data_valid_i,
    // The GC carry of a unit follows from its slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  store_entry_t rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Units back to placement
    output logic     reunit_valid_o,
    input  logic     reunit_ready_i,
    output gc_unit_t reunit_o,
    output logic     reunit_owned_o,
    output carry_t   reunit_carry_o,

    // Failed map-stream pages, by the PUA of unit 0
    output logic map_failed_valid_o,
    output pua_t map_failed_o,

    // Units that now wait for a new program
    output logic   carry_add_o,
    output carry_t carry_o,

    // Slot free, as if the program had passed
    input  logic        finish_ok_i,
    output logic        finish_o,
    output pool_slot_t  pool_o,
    output plane_mask_t fail_o,
    output logic        busy_o
);

  localparam int unsigned ReunitDepth = 4;
  localparam int unsigned ReunitCountWidth = $clog2(ReunitDepth + 1);

  typedef struct packed {
    pua_t pua;
    logic summary_handle;
  } re_read_t;

  typedef struct packed {
    logic     owned;
    carry_t   carry;
    gc_unit_t unit;
  } reunit_t;

  logic                                 active_q;
  logic          [                 1:0] load_q;
  logic                                 loading;
  stream_t                              stream_q;
  die_t                                 die_q;
  pending_slot_t                        slot_q;
  pool_slot_t                           pool_q;
  // Only the placement fields of the header are used
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t                            hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  plane_mask_t                          fail_q;
  count_t                               beat_q;
  logic          [                 2:0] rank_q;
  logic          [                 1:0] page_q;
  logic                                 wait_q;
  re_read_t                             rd_q;
  logic                                 done_q;
  logic                                 drained_q;
  logic                                 take_q;
  // Summary handles of the re-issue and of the takeover, kept apart because
  // a re-issue can start while a takeover that has read a summary program
  // waits for its end
  handle_t                              handles_q       [Planes][SummaryHandles];
  handle_t                              take_handles_q  [Planes][SummaryHandles];

  logic                                 walking;
  logic                                 beat_fail;
  plane_t                               plane;
  pua_t                                 pua;
  logic                                 room;
  logic                                 step;
  logic                                 unit_push;
  logic                                 unit_push_ready;
  logic          [ReunitCountWidth-1:0] unit_count;
  logic          [                 2:0] good;
  reunit_t                              reunit_out;

  assign name_stream_o = stream_q;
  assign name_die_o = die_q;
  assign name_slot_o = slot_q;
  assign take_o = take_q;
  assign loading = (load_q != '0);

  assign walking = active_q && !loading && (beat_q != hdr_q.count);
  assign plane = plane_of_rank(hdr_q.planes, rank_q);
  assign beat_fail = fail_q[plane];
  assign good = plane_count(hdr_q.planes);
  assign pua = '{
          superblock: hdr_q.superblock,
          page: hdr_q.page + page_t'(page_q),
          die: die_q,
          plane: plane,
          unit: unit_t'(beat_q[1:0])
      };
  // One read at a time, with room for its unit
  assign room = (32'(unit_count) + 32'(wait_q)) < ReunitDepth;
  assign rd_valid_o = walking && beat_fail && !wait_q && room;
  assign rd_addr_o = '{slot: pool_q, beat: program_unit_t'(beat_q)};
  assign step = walking && (!beat_fail || (rd_valid_o && rd_ready_i));

  logic map_slot;
  logic map_beat;

  assign map_slot = (hdr_q.stream == stream_t'(StreamMap));
  assign map_beat = rd_data_valid_i && wait_q && !hdr_q.summary && map_slot;
  assign unit_push = rd_data_valid_i && wait_q && !hdr_q.summary && !map_slot &&
                     (rd_data_i.unit.lpn != PadLpn);

  // A host unit keeps the epoch of its first program
  carry_t carry;
  logic   host_slot;
  assign host_slot = (hdr_q.stream == stream_t'(StreamHot)) ||
                     (hdr_q.stream == stream_t'(StreamCold));
  assign carry = '{
          host: host_slot || rd_data_i.carry_host,
          epoch: host_slot ? hdr_q.epoch : rd_data_i.carry_epoch,
          gc: !host_slot && !rd_data_i.carry_host,
          take: take_q
      };
  assign carry_add_o = unit_push;
  assign carry_o = carry;

  aqf_fifo #(
      .T    (reunit_t),
      .Depth(ReunitDepth)
  ) u_reunit_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(unit_push),
      .in_ready_o(unit_push_ready),
      .in_data_i(
      '{
          owned: rd_data_i.owned,
          carry: carry,
          unit: '{
              lpn: lpn_t'(rd_data_i.unit.lpn),
              seq: rd_data_i.unit.seq,
              handle: rd_data_i.unit.handle,
              victim: rd_q.pua,
              slot: '0
          }
      }
      ),
      .out_valid_o(reunit_valid_o),
      .out_ready_i(reunit_ready_i),
      .out_data_o(reunit_out),
      .count_o(unit_count)
  );

  assign reunit_o       = reunit_out.unit;
  assign reunit_owned_o = reunit_out.owned;
  assign reunit_carry_o = reunit_out.carry;

  // Once every unit has left for placement and two cycles have passed for its
  // swap to reach the error map queue, the end is offered to the error
  // handler, which takes it when every swap is answered. Until then the slot
  // stays visible to lookups, because a read can still find the failed PUA in
  // the map.
  logic       placed;
  logic [1:0] settle_q;

  // A takeover slot is done once its reads are back, and the takeover
  // waits for the units to be placed.
  logic       read_done;

  assign read_done = active_q && !loading && !walking && !wait_q;
  assign placed = read_done && !take_q && !reunit_valid_o && !done_q;
  assign take_read_done_o = read_done && take_q;
  // No map entry names a map-stream unit, so such a slot needs no drain of
  // late lookups. Waiting for one could hang, because a host read in the map
  // engine can wait for a write-back whose program is this slot's.
  assign finish_o = done_q && (drained_q || map_slot) && finish_ok_i;
  assign drain_req_o = done_q && !drained_q && !map_slot;
  assign reissue_ready_o = enable_i && !active_q && !take_start_i;
  assign reissue_done_valid_o = placed && (settle_q == 2'd2);
  assign reissue_handles_o = handles_q;
  assign take_handles_o    = take_handles_q;
  assign pool_o = pool_q;
  assign fail_o = fail_q;
  assign busy_o = active_q || reunit_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q           <= 1'b0;
      load_q             <= '0;
      stream_q           <= '0;
      die_q              <= '0;
      slot_q             <= '0;
      pool_q             <= '0;
      hdr_q              <= '0;
      fail_q             <= '0;
      beat_q             <= '0;
      rank_q             <= '0;
      page_q             <= '0;
      wait_q             <= 1'b0;
      rd_q               <= '0;
      done_q             <= 1'b0;
      drained_q          <= 1'b0;
      take_q             <= 1'b0;
      settle_q           <= '0;
      map_failed_valid_o <= 1'b0;
      map_failed_o       <= '0;
      for (int unsigned p = 0; p < Planes; p++) begin
        for (int unsigned index = 0; index < SummaryHandles; index++) begin
          handles_q[p][index]      <= '0;
          take_handles_q[p][index] <= '0;
        end
      end
    end else begin
      load_q <= {load_q[0], 1'b0};
      if (reissue_valid_i && reissue_ready_o) begin
        active_q <= 1'b1;
        load_q   <= 2'b01;
        stream_q <= reissue_stream_i;
        die_q    <= reissue_die_i;
        slot_q   <= reissue_slot_i;
        take_q   <= 1'b0;
        beat_q   <= '0;
        rank_q   <= '0;
        page_q   <= '0;
      end
      if (take_start_i) begin
        active_q <= 1'b1;
        load_q   <= 2'b01;
        take_q   <= 1'b1;
        die_q    <= take_die_i;
        pool_q   <= take_pool_i;
        fail_q   <= take_planes_i;
        beat_q   <= '0;
        rank_q   <= '0;
        page_q   <= '0;
      end
      if (reissue_valid_i && reissue_ready_o) begin
        for (int unsigned p = 0; p < Planes; p++) begin
          for (int unsigned index = 0; index < SummaryHandles; index++) begin
            handles_q[p][index] <= '0;
          end
        end
      end
      if (take_clear_i) begin
        for (int unsigned p = 0; p < Planes; p++) begin
          for (int unsigned index = 0; index < SummaryHandles; index++) begin
            take_handles_q[p][index] <= '0;
          end
        end
      end
      if (take_read_done_o) begin
        active_q <= 1'b0;
        take_q   <= 1'b0;
      end
      // The slice reads the slot from the registered name, and its view is
      // taken two cycles after the handshake
      if (load_q[1]) begin
        pool_q <= pool_i;
        hdr_q  <= hdr_i;
        if (!take_q) begin
          fail_q <= fail_i;
        end
      end

      // Beat position: unit, then good plane, then page
      if (step) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q[1:0] == 2'd3) begin
          if (rank_q + 1'b1 == good) begin
            rank_q <= '0;
            page_q <= page_q + 1'b1;
          end else begin
            rank_q <= rank_q + 1'b1;
          end
        end
      end

      if (rd_valid_o && rd_ready_i) begin
        wait_q <= 1'b1;
        rd_q   <= '{pua: pua, summary_handle: 32'(beat_q[1:0]) < SummaryHandles};
      end else if (rd_data_valid_i) begin
        wait_q <= 1'b0;
      end
      if (rd_data_valid_i && wait_q && hdr_q.summary && rd_q.summary_handle) begin
        if (take_q) begin
          take_handles_q[rd_q.pua.plane][rd_q.pua.unit] <= rd_data_i.unit.handle;
        end else begin
          handles_q[rd_q.pua.plane][rd_q.pua.unit] <= rd_data_i.unit.handle;
        end
      end

      map_failed_valid_o <= map_beat && (rd_q.pua.unit == '0) && (rd_data_i.unit.lpn != PadLpn);
      map_failed_o       <= rd_q.pua;

      if (!placed) begin
        settle_q <= '0;
      end else if (settle_q != 2'd2) begin
        settle_q <= settle_q + 1'b1;
      end

      if (reissue_done_valid_o && reissue_done_ready_i) begin
        done_q <= 1'b1;
      end else if (finish_o) begin
        done_q    <= 1'b0;
        drained_q <= 1'b0;
        active_q  <= 1'b0;
      end
      if (drain_req_o && drain_ack_i) begin
        drained_q <= 1'b1;
      end
    end
  end

  `AQF_ASSERT_HANDSHAKE(reissue_reunit, reunit_valid_o, reunit_ready_i, reunit_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(reissue_valid_known, {reunit_valid_o, reissue_done_valid_o, rd_valid_o}, clk_i,
                    rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(reissue_reunit_full, unit_push, !unit_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(reissue_data_expected, rd_data_valid_i |-> wait_q, clk_i, rst_ni)
  `AQF_ASSERT(reissue_take_idle, take_start_i |-> !active_q, clk_i, rst_ni)
  `AQF_ASSERT(reissue_finish_drained, finish_o |-> (drained_q || map_slot), clk_i, rst_ni)

endmodule
