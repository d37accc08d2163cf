// Completion stage and slot finish of the pending table. A program
// completion is taken in only when it can leave the stage in the next cycle,
// while the slice of its channel reads the slot header. The stage then
// decides pass, fail or a completion held by a takeover, and one finish a
// cycle goes out to the slices, which return the finished header a cycle
// later for the passed reports and the GC durable count.

`include "aqf_assert.svh"

module aqf_alloc_finish
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Die scheduler completions
    input  logic     prog_cpl_valid_i,
    output logic     prog_cpl_ready_o,
    // Only the context and status of a program completion are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t prog_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Header read in the slice of the completion's channel
    output logic       load_o,
    output channel_t   load_channel_o,
    output pool_slot_t load_pool_o,

    // Stage towards the slices
    input  logic          [Channels-1:0] release_room_i,
    input  slot_hdr_t                    cpl_hdr_i     [Channels],
    input  plane_mask_t                  cpl_taken_i   [Channels],
    input  logic          [Channels-1:0] cpl_wait_i,
    output logic                         cpl_fire_o,
    output logic                         cpl_ok_o,
    output logic                         cpl_defer_o,
    output channel_t                     cpl_channel_o,
    output pool_slot_t                   cpl_pool_o,
    output stream_t                      cpl_stream_o,
    output die_t                         cpl_die_o,
    output pending_slot_t                cpl_slot_o,
    output plane_mask_t                  cpl_fail_o,
    output slot_hdr_t                    cpl_hdr_o,

    // Finish of a re-issued slot and of a completion held by a takeover
    input  logic        re_finish_i,
    output logic        re_finish_ok_o,
    input  channel_t    re_channel_i,
    input  pool_slot_t  re_pool_i,
    input  plane_mask_t re_fail_i,
    input  logic        tk_finish_valid_i,
    output logic        tk_finish_ready_o,
    input  channel_t    tk_channel_i,
    input  pool_slot_t  tk_finish_pool_i,

    // Slot finish to the slices, and the finished header a cycle later
    output logic        fin_valid_o,
    output channel_t    fin_channel_o,
    output pool_slot_t  fin_pool_o,
    output plane_mask_t fin_skip_o,
    input  slot_hdr_t   fin_hdr_i    [Channels],

    // GC data programs started and re-issued units read back
    input  logic        push_i,
    input  count_t      push_count_i,
    output ring_index_t ring_tail_o,
    output logic        ring_room_o,
    input  logic        carry_add_i,
    input  carry_t      carry_i,
    input  logic        carry_drop_i,
    input  carry_t      carry_drop_kind_i,

    // Passed programs
    output logic        [ 1:0] carry_idle_o,
    output logic        [31:0] gc_durable_o,
    output logic        [31:0] gc_placed_total_o,
    output logic               passed_valid_o,
    output stream_t            passed_stream_o,
    output logic               passed_gen_o,
    output logic               passed_epoch_o,
    output count_t             nand_programmed_o,
    output logic               map_pass_valid_o,
    output superblock_t        map_pass_superblock_o,
    output die_t               map_pass_die_o,
    output page_t              map_pass_page_o,
    output plane_mask_t        map_pass_planes_o,

    output logic busy_o
);

  localparam int unsigned CtxWidth = PoolWidth + StreamWidth + DieWidth + PendingSlotWidth;

  // Completion stage. The slice of the completion's channel reads the slot
  // header as the completion is taken in, and the stage works from that
  // registered view and the slot's takeover bits.
  logic                         cpl_valid_q;
  logic          [CtxWidth-1:0] cpl_ctx_q;
  logic                         cpl_pass_q;
  plane_mask_t                  cpl_planes_q;
  logic                         cpl_accept;
  logic                         cpl_fire;
  pool_slot_t                   in_pool;
  die_t                         in_die;
  // The stage takes the name of the slot from its own copy of the context
  /* verilator lint_off UNUSEDSIGNAL */
  stream_t                      in_stream;
  pending_slot_t                in_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  pool_slot_t                   cpl_pool;
  stream_t                      cpl_stream;
  die_t                         cpl_die;
  pending_slot_t                cpl_slot;
  channel_t                     cpl_channel;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t                    cpl_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         release_push_ready;

  assign {in_pool, in_stream, in_die, in_slot} = prog_cpl_i.ctx[CtxWidth-1:0];
  assign {cpl_pool, cpl_stream, cpl_die, cpl_slot} = cpl_ctx_q;
  assign cpl_channel = die_channel(cpl_die);
  assign cpl_hdr = cpl_hdr_i[cpl_channel];

  // A slot marked for takeover reports a fail only on planes not taken
  // over, and otherwise completes as passed. While its takeover runs, that
  // completion is held back.
  plane_mask_t cpl_taken;
  plane_mask_t cpl_fail;
  logic        cpl_ok;
  logic        cpl_defer;
  logic        cpl_now;

  assign cpl_taken = cpl_taken_i[cpl_channel];
  assign cpl_fail = cpl_planes_q & cpl_hdr.planes & ~cpl_taken;
  assign cpl_ok = cpl_pass_q || (cpl_fail == '0);
  assign cpl_defer = cpl_fire && cpl_ok && cpl_wait_i[cpl_channel];
  assign cpl_now = cpl_fire && cpl_ok && !cpl_wait_i[cpl_channel];

  // A completion is taken in only when it can leave the stage in the next
  // cycle, because the die scheduler and the lookups count it as done from
  // the handshake, and it never follows a fail straight away. It also waits
  // for room in every release queue, and a slice holds the rare release that
  // still meets a full queue in the next cycle. A fail never waits for the
  // fail queue: one that finds it full waits in its slot instead. Otherwise
  // a takeover that needs the completion of a marked program would wait
  // for the error handler, which waits for the takeover.
  assign release_push_ready = (release_room_i == '1);
  assign cpl_fire = cpl_valid_q && enable_i;
  assign prog_cpl_ready_o = enable_i && release_push_ready &&
                            (!cpl_valid_q || (cpl_fire && cpl_ok));
  assign cpl_accept = prog_cpl_valid_i && prog_cpl_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q  <= 1'b0;
      cpl_ctx_q    <= '0;
      cpl_pass_q   <= 1'b0;
      cpl_planes_q <= '0;
    end else if (cpl_accept) begin
      cpl_valid_q  <= 1'b1;
      cpl_ctx_q    <= prog_cpl_i.ctx[CtxWidth-1:0];
      cpl_pass_q   <= (prog_cpl_i.status == FlashPass);
      cpl_planes_q <= prog_cpl_i.fail_planes;
    end else if (cpl_fire) begin
      cpl_valid_q <= 1'b0;
    end
  end

  // Slot finish: a completion that passed, the end of a re-issue, or a
  // completion held back by a takeover, one a cycle in that order. The slice
  // queues the release and returns the header a cycle later.
  logic        fin_valid;
  logic        tk_finish;
  channel_t    fin_channel;
  pool_slot_t  fin_pool;
  plane_mask_t fin_skip;
  logic        fin_valid_q;
  logic        fin_cpl_q;
  channel_t    fin_channel_q;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t   fin_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign re_finish_ok_o = release_push_ready && !cpl_now;
  assign tk_finish_ready_o = release_push_ready && !cpl_now && !re_finish_i;
  assign tk_finish = tk_finish_valid_i && tk_finish_ready_o;
  assign fin_valid = cpl_now || re_finish_i || tk_finish;

  always_comb begin
    if (cpl_now) begin
      fin_channel = cpl_channel;
      fin_pool    = cpl_pool;
      fin_skip    = '0;
    end else if (re_finish_i) begin
      fin_channel = re_channel_i;
      fin_pool    = re_pool_i;
      fin_skip    = re_fail_i;
    end else begin
      fin_channel = tk_channel_i;
      fin_pool    = tk_finish_pool_i;
      fin_skip    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q   <= 1'b0;
      fin_cpl_q     <= 1'b0;
      fin_channel_q <= '0;
    end else begin
      fin_valid_q   <= fin_valid;
      fin_cpl_q     <= cpl_now;
      fin_channel_q <= fin_channel;
    end
  end

  assign fin_hdr = fin_hdr_i[fin_channel_q];

  // Passed programs. The pages of a map-stream program pass on every plane
  // that neither failed nor was taken over, whatever the other planes did.
  plane_mask_t map_good;

  assign map_good = cpl_hdr.planes & ~cpl_taken & ~(cpl_pass_q ? '0 : cpl_planes_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_valid_o        <= 1'b0;
      passed_stream_o       <= '0;
      passed_gen_o          <= 1'b0;
      passed_epoch_o        <= 1'b0;
      nand_programmed_o     <= '0;
      map_pass_valid_o      <= 1'b0;
      map_pass_superblock_o <= '0;
      map_pass_die_o        <= '0;
      map_pass_page_o       <= '0;
      map_pass_planes_o     <= '0;
    end else begin
      passed_valid_o <= fin_valid_q;
      passed_stream_o <= fin_hdr.stream;
      passed_gen_o <= fin_hdr.gen;
      passed_epoch_o <= fin_hdr.epoch;
      nand_programmed_o <= (cpl_fire && cpl_pass_q) ? cpl_hdr.count : '0;
      map_pass_valid_o      <= cpl_fire && (cpl_stream == stream_t'(StreamMap)) &&
                               !cpl_hdr.summary && (map_good != '0);
      map_pass_superblock_o <= cpl_hdr.superblock;
      map_pass_die_o <= cpl_die;
      map_pass_page_o <= cpl_hdr.page;
      map_pass_planes_o <= map_good;
    end
  end

  // GC durable count and re-issue carry counts. A GC data program that
  // fails or is held by a takeover leaves the durable ring at its completion
  // and holds the durable count until its slot finishes.
  logic        fin_gc_data;
  logic        cpl_wait_q;
  ring_index_t cpl_wait_ring_q;

  assign fin_gc_data = fin_valid_q && (fin_hdr.stream == stream_t'(StreamGc)) && !fin_hdr.summary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_wait_q      <= 1'b0;
      cpl_wait_ring_q <= '0;
    end else begin
      cpl_wait_q      <= cpl_fire && !cpl_now && (cpl_hdr.stream == stream_t'(StreamGc)) &&
                         !cpl_hdr.summary;
      cpl_wait_ring_q <= cpl_hdr.ring;
    end
  end

  aqf_alloc_durable u_durable (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push_i),
      .push_count_i     (push_count_i),
      .tail_o           (ring_tail_o),
      .room_o           (ring_room_o),
      .mark_i           (fin_gc_data && fin_cpl_q),
      .mark_ring_i      (fin_hdr.ring),
      .wait_i           (cpl_wait_q),
      .wait_ring_i      (cpl_wait_ring_q),
      .wait_done_i      (fin_gc_data && !fin_cpl_q),
      .carry_add_i      (carry_add_i),
      .carry_i          (carry_i),
      .carry_drop_i     (carry_drop_i),
      .carry_drop_kind_i(carry_drop_kind_i),
      .done_valid_i     (fin_valid_q),
      .done_hdr_i       (fin_hdr),
      .carry_idle_o     (carry_idle_o),
      .gc_durable_o     (gc_durable_o),
      .gc_placed_total_o(gc_placed_total_o)
  );


  assign load_o         = cpl_accept;
  assign load_channel_o = die_channel(in_die);
  assign load_pool_o    = in_pool;
  assign cpl_fire_o     = cpl_fire;
  assign cpl_ok_o       = cpl_ok;
  assign cpl_defer_o    = cpl_defer;
  assign cpl_channel_o  = cpl_channel;
  assign cpl_pool_o     = cpl_pool;
  assign cpl_stream_o   = cpl_stream;
  assign cpl_die_o      = cpl_die;
  assign cpl_slot_o     = cpl_slot;
  assign cpl_fail_o     = cpl_fail;
  assign cpl_hdr_o      = cpl_hdr;
  assign fin_valid_o    = fin_valid;
  assign fin_channel_o  = fin_channel;
  assign fin_pool_o     = fin_pool;
  assign fin_skip_o     = fin_skip;
  assign busy_o         = cpl_valid_q || fin_valid_q;

  `AQF_ASSERT_KNOWN(pend_cpl_ready_known, prog_cpl_ready_o, clk_i, rst_ni)
  `AQF_ASSERT(
      pend_cpl_status,
      cpl_accept |-> ((prog_cpl_i.status == FlashPass) || (prog_cpl_i.status == FlashProgramFail)),
      clk_i, rst_ni)
  // A slot leaves the lookups only after the drain of the reads that could
  // still carry its PUA
  `AQF_ASSERT(pend_finish_one, $onehot0({cpl_now, re_finish_i, tk_finish}), clk_i, rst_ni)
  // One completion in the stage, and it always leaves in the next cycle
  `AQF_ASSERT(pend_cpl_one, cpl_accept |-> (!cpl_valid_q || cpl_fire), clk_i, rst_ni)
  `AQF_ASSERT(pend_cpl_stage_fires, cpl_valid_q |-> cpl_fire, clk_i, rst_ni)

endmodule
