// GC engine. Once the block is formatted it runs from the free count falling
// below the start watermark until it rises above the stop watermark, taking
// one victim at a time from the block manager. The walker turns the victim's
// summaries into entries, the slots check and relocate them with up to 64 in
// flight, and once the walk is over and every victim slot is free the victim
// moves to the erase fence while the next one starts. A scrub has its own
// walker and shares the slots with the victim. Owned handles are counted
// per purpose against fixed shares of the buffer manager's owned pool.

`include "aqf_assert.svh"

module aqf_gc
  import aqf_pkg::*;
#(
    parameter int unsigned PlacedCountWidth = 32,
    localparam int unsigned BalanceWidth = 2 * ValidCountWidth + 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Only the watermarks of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  superblock_count_t free_count_i,
    input  logic              enable_i,
    input  logic              hold_i,
    input  logic              scrub_hold_i,
    input  logic              stop_i,
    // A format drops a pending wear-leveling pair
    input  logic              format_i,
    input  logic              host_offered_i,
    output logic              quiet_o,

    // Victims
    output logic    victim_req_valid_o,
    input  logic    victim_req_ready_i,
    input  logic    victim_valid_i,
    output logic    victim_ready_o,
    input  victim_t victim_i,
    input  logic    victim_avail_i,

    // Map victims and load-dirty (/C)
    input  superblock_count_t     map_closed_count_i,
    output logic                  map_victim_req_valid_o,
    input  logic                  map_victim_req_ready_i,
    input  logic                  map_victim_valid_i,
    output logic                  map_victim_ready_o,
    input  victim_t               map_victim_i,
    input  logic                  map_victim_zero_i,
    output logic                  dir_req_valid_o,
    input  logic                  dir_req_ready_i,
    output aqf_gc_pkg::map_page_t dir_req_page_o,
    input  logic                  dir_rsp_valid_i,
    input  map_entry_t            dir_rsp_i,
    output logic                  load_dirty_valid_o,
    input  logic                  load_dirty_ready_i,
    output aqf_gc_pkg::map_page_t load_dirty_page_o,
    input  logic                  map_placed_i,
    output logic                  map_flush_o,

    // Erases
    output logic        erase_req_valid_o,
    input  logic        erase_req_ready_i,
    output superblock_t erase_req_o,
    input  logic        erase_done_valid_i,
    output logic        erase_done_ready_o,
    // Erase status goes to the registers from the block manager, GC only
    // counts the answers
    /* verilator lint_off UNUSEDSIGNAL */
    input  erase_done_t erase_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Summary and relocation reads
    output logic     die_req_valid_o,
    input  logic     die_req_ready_i,
    output die_req_t die_req_o,
    input  logic     die_cpl_valid_i,
    output logic     die_cpl_ready_o,
    input  die_cpl_t die_cpl_i,

    // Map checks and lost swaps
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    input  map_rsp_t map_rsp_i,

    // Swap results of placed GC units
    input  logic     place_rsp_valid_i,
    output logic     place_rsp_ready_o,
    input  map_rsp_t place_rsp_i,

    // GC units to the allocator. A unit taken while gc_drop_i is high was
    // not placed and is released here.
    output logic     gc_unit_valid_o,
    input  logic     gc_unit_ready_i,
    output gc_unit_t gc_unit_o,
    input  logic     gc_drop_i,

    // Pacing and durability
    output logic                        host_pace_ok_o,
    input  logic                        host_taken_i,
    input  logic                        gc_placed_i,
    input  logic [PlacedCountWidth-1:0] gc_durable_i,
    input  logic [PlacedCountWidth-1:0] gc_placed_total_i,

    // Scrub of a failed block from its buffered summary
    input  logic        scrub_valid_i,
    output logic        scrub_ready_o,
    input  superblock_t scrub_superblock_i,
    input  die_t        scrub_die_i,
    input  plane_mask_t scrub_planes_i,
    input  handle_t     scrub_handles_i   [Planes][SummaryHandles],
    input  page_t       scrub_pages_i     [Planes],
    output logic        scrub_done_o,

    // Read fence
    output logic read_fence_flip_o,
    input  logic read_fence_drained_i,

    // Buffer commands, responses and owned handles
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    input  logic     buf_rsp_valid_i,
    output logic     buf_rsp_ready_o,
    // Read responses carry no destination
    /* verilator lint_off UNUSEDSIGNAL */
    input  buf_rsp_t buf_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     own_valid_i,
    output logic     own_ready_o,
    input  handle_t  own_handle_i,
    // One pulse per GC data handle the allocator releases
    input  logic     gc_data_release_i,

    // Status and error log
    output logic                            gc_active_o,
    output valid_count_t                    victim_valid_count_o,
    output valid_count_t                    victim_units_o,
    output logic signed  [BalanceWidth-1:0] credit_balance_o,
    output logic                            lost_valid_o,
    output pua_t                            lost_pua_o,
    output host_lpn_t                       lost_lpn_o
);

  import aqf_gc_pkg::*;

  localparam int unsigned HandleDepth = 2;
  localparam int unsigned HandleCountWidth = $clog2(HandleDepth + 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned FenceDepth = 2;
  localparam int unsigned FenceCountWidth = $clog2(FenceDepth + 1);

  typedef logic [PlacedCountWidth-1:0] placed_count_t;
  typedef logic [ShareCountWidth-1:0] share_count_t;

  // Victim sequencing
  logic                                running;
  logic                                below_start;
  logic                                no_victim;
  logic                                collecting;
  logic                                latch;
  logic                                collected;
  logic                                data_done;
  superblock_t                         victim_sb;
  placed_count_t                       target;
  logic                                walk_start;
  logic                                walk_done;
  logic                                victim_slots_empty;
  logic                                fence_push_ready;
  logic          [FenceCountWidth-1:0] fence_count;
  logic                                unknown;
  logic                                sweep_start;
  logic                                sweep_busy;
  logic          [  FenceCountWidth:0] erases_q;

  aqf_gc_victim #(
      .PlacedCountWidth(PlacedCountWidth),
      .FenceDepth      (FenceDepth)
  ) u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .gc_start_i        (cfg_i.gc_start),
      .gc_stop_i         (cfg_i.gc_stop),
      .free_count_i      (free_count_i),
      .erasing_i         (erases_q),
      .enable_i          (enable_i),
      .hold_i            (hold_i),
      .stop_i            (stop_i),
      .running_o         (running),
      .below_start_o     (below_start),
      .no_victim_o       (no_victim),
      .victim_req_valid_o(victim_req_valid_o),
      .victim_req_ready_i(victim_req_ready_i),
      .victim_valid_i    (victim_valid_i),
      .victim_ready_o    (victim_ready_o),
      .victim_i          (victim_i),
      .victim_avail_i    (victim_avail_i),
      .latch_o           (latch),
      .walk_start_o      (walk_start),
      .walk_done_i       (walk_done),
      .slots_empty_i     (victim_slots_empty),
      .unknown_i         (unknown),
      .sweep_start_o     (sweep_start),
      .sweep_busy_i      (sweep_busy),
      .collecting_o      (collecting),
      .data_done_o       (data_done),
      .collected_o       (collected),
      .fence_push_ready_i(fence_push_ready),
      .fence_count_i     (fence_count),
      .place_rsp_valid_i (place_rsp_valid_i),
      .gc_durable_i      (gc_durable_i),
      .gc_placed_total_i (gc_placed_total_i),
      .victim_sb_o       (victim_sb),
      .target_o          (target)
  );

  // Scrubs run beside the victim, with their own walker
  logic     scrubbing;
  logic     map_scrub_idle;
  logic     map_active;
  logic     scrub_slots_empty;
  logic     scrub_cmd_valid;
  logic     scrub_cmd_ready;
  buf_cmd_t scrub_cmd;
  logic     scrub_rsp_valid;
  logic     scrub_entry_valid;
  logic     scrub_entry_ready;
  entry_t   scrub_entry;

  aqf_gc_scrub u_scrub (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .scrub_valid_i     (scrub_valid_i),
      .scrub_ready_o     (scrub_ready_o),
      .scrub_superblock_i(scrub_superblock_i),
      .scrub_die_i       (scrub_die_i),
      .scrub_planes_i    (scrub_planes_i),
      .scrub_handles_i   (scrub_handles_i),
      .scrub_pages_i     (scrub_pages_i),
      .scrub_done_o      (scrub_done_o),
      .hold_i            (scrub_hold_i),
      .slots_empty_i     (scrub_slots_empty && map_scrub_idle),
      .scrubbing_o       (scrubbing),
      .buf_cmd_valid_o   (scrub_cmd_valid),
      .buf_cmd_ready_i   (scrub_cmd_ready),
      .buf_cmd_o         (scrub_cmd),
      .buf_rsp_valid_i   (scrub_rsp_valid),
      .buf_rsp_data_i    (buf_rsp_i.data),
      .entry_valid_o     (scrub_entry_valid),
      .entry_ready_i     (scrub_entry_ready),
      .entry_o           (scrub_entry)
  );

  // Nothing relocated is in flight, so the map and the valid counts agree. A
  // victim asked for and not yet taken does not count, because the request
  // can wait for a closed superblock indefinitely. Under hold_i the victim
  // is left at the block manager until the hold ends.
  assign quiet_o = !collecting && !scrubbing && !map_active;

  // Owned handles and their shares. A handle is counted from the stock
  // until its purpose is known, and the stock only fills while the shares
  // have room for it.
  logic                                handle_valid;
  logic                                handle_ready;
  logic                                handle_push_ready;
  handle_t                             handle;
  logic         [HandleCountWidth-1:0] stock_count;
  logic         [                 2:0] map_held;
  logic                                map_sum_valid;
  logic                                map_sum_ready;
  die_req_t                            map_sum_req;
  logic                                map_cpl_valid;
  logic                                map_cmd_valid;
  logic                                map_cmd_ready;
  buf_cmd_t                            map_cmd;
  logic                                map_rsp_valid;
  logic                                map_push_valid;
  superblock_t                         map_push_sb;
  share_count_t                        walker_held_q;
  share_count_t                        data_held_q;
  logic                                walker_room;
  logic                                data_room;
  logic                                pool_room;

  assign walker_room = walker_held_q < share_count_t'(WalkerShare);
  assign data_room = data_held_q < share_count_t'(DataShare);
  assign pool_room   = (share_count_t'(stock_count) + walker_held_q + data_held_q +
                        share_count_t'(map_held)) <
                       share_count_t'(WalkerShare + DataShare + MapWalkerShare);
  assign own_ready_o = (collecting || scrubbing || map_active) && handle_push_ready && pool_room;

  aqf_fifo #(
      .T    (handle_t),
      .Depth(HandleDepth)
  ) u_handles (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (own_valid_i && own_ready_o),
      .in_ready_o (handle_push_ready),
      .in_data_i  (own_handle_i),
      .out_valid_o(handle_valid),
      .out_ready_i(handle_ready),
      .out_data_o (handle),
      .count_o    (stock_count)
  );

  // Victim walker
  logic     sum_req_valid;
  logic     sum_req_ready;
  die_req_t sum_req;
  logic     sum_cpl_valid;
  logic     walk_cmd_valid;
  logic     walk_cmd_ready;
  buf_cmd_t walk_cmd;
  logic     walk_rsp_valid;
  logic     entry_valid;
  logic     entry_ready;
  entry_t   entry;

  aqf_gc_walk #(
      .ReadTag(WalkTagVictim)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (walk_start),
      .scrub_i        (1'b0),
      .scrub_handles_i(scrub_handles_i),
      .scrub_pages_i  ('{default: '0}),
      .victim_sb_i    (victim_i.superblock),
      .retired_i      (victim_i.retired),
      .done_o         (walk_done),
      .sum_req_valid_o(sum_req_valid),
      .sum_req_ready_i(sum_req_ready),
      .sum_req_o      (sum_req),
      .sum_handle_i   (handle),
      .sum_cpl_valid_i(sum_cpl_valid),
      .sum_cpl_i      (die_cpl_i),
      .buf_cmd_valid_o(walk_cmd_valid),
      .buf_cmd_ready_i(walk_cmd_ready),
      .buf_cmd_o      (walk_cmd),
      .buf_rsp_valid_i(walk_rsp_valid),
      .buf_rsp_data_i (buf_rsp_i.data),
      .entry_valid_o  (entry_valid),
      .entry_ready_i  (entry_ready),
      .entry_o        (entry)
  );

  // Entries into the slots, scrubs first. A scrub of a map block checks its
  // translation pages against the directory in the map context instead.
  logic   slot_entry_valid;
  logic   slot_entry_ready;
  entry_t slot_entry;
  logic   scrub_data_valid;
  logic   map_scrub_ready;

  assign scrub_data_valid  = scrub_entry_valid && !scrub_entry.map;
  assign slot_entry_valid  = scrub_data_valid || entry_valid;
  assign slot_entry        = scrub_data_valid ? scrub_entry : entry;
  assign scrub_entry_ready = scrub_entry.map ? map_scrub_ready : slot_entry_ready;
  assign entry_ready       = slot_entry_ready && !scrub_data_valid;

  // Slots
  logic                slot_map_valid;
  logic                slot_map_ready;
  map_req_t            slot_map_req;
  logic                slot_rsp_valid;
  logic                read_req_valid;
  logic                read_req_ready;
  die_req_t            read_req;
  logic                read_cpl_valid;
  logic                release_valid;
  logic                release_ready;
  handle_t             release_handle;
  logic                slot_lost_valid;
  pua_t                slot_lost_pua;
  host_lpn_t           slot_lost_lpn;
  map_ctx_kind_e       rsp_kind;
  logic                reloc_ok;
  logic                reloc_start;
  logic          [1:0] reloc_ends;

  assign rsp_kind = map_ctx_kind_e'(map_rsp_i.ctx[RelocationSlotWidth+:MapCtxKindWidth]);
  assign slot_rsp_valid = map_rsp_valid_i && (rsp_kind inside {MapKindCheck, MapKindLost});

  aqf_gc_slots u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_valid_i    (slot_entry_valid),
      .entry_ready_o    (slot_entry_ready),
      .entry_i          (slot_entry),
      .map_req_valid_o  (slot_map_valid),
      .map_req_ready_i  (slot_map_ready),
      .map_req_o        (slot_map_req),
      .map_rsp_valid_i  (slot_rsp_valid),
      .map_rsp_i        (map_rsp_i),
      .read_req_valid_o (read_req_valid),
      .read_req_ready_i (read_req_ready),
      .read_req_o       (read_req),
      .read_handle_i    (handle),
      .read_cpl_valid_i (read_cpl_valid),
      .read_cpl_i       (die_cpl_i),
      .reloc_ok_i       (reloc_ok),
      .reloc_start_o    (reloc_start),
      .reloc_ends_o     (reloc_ends),
      .unit_valid_o     (gc_unit_valid_o),
      .unit_ready_i     (gc_unit_ready_i),
      .unit_o           (gc_unit_o),
      .unit_drop_i      (gc_drop_i),
      .place_rsp_valid_i(place_rsp_valid_i),
      .place_rsp_i      (place_rsp_i),
      .release_valid_o  (release_valid),
      .release_ready_i  (release_ready),
      .release_handle_o (release_handle),
      .lost_valid_o     (slot_lost_valid),
      .lost_pua_o       (slot_lost_pua),
      .lost_lpn_o       (slot_lost_lpn),
      .unknown_o        (unknown),
      .victim_empty_o   (victim_slots_empty),
      .scrub_empty_o    (scrub_slots_empty)
  );

  assign map_rsp_ready_o   = 1'b1;
  assign place_rsp_ready_o = 1'b1;

  // Map check port with the map sweep and the lost log
  aqf_gc_check u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sweep_start_i    (sweep_start),
      .victim_sb_i      (victim_sb),
      .sweep_busy_o     (sweep_busy),
      .slot_valid_i     (slot_map_valid),
      .slot_ready_o     (slot_map_ready),
      .slot_req_i       (slot_map_req),
      .slot_lost_valid_i(slot_lost_valid),
      .slot_lost_pua_i  (slot_lost_pua),
      .slot_lost_lpn_i  (slot_lost_lpn),
      .map_req_valid_o  (map_req_valid_o),
      .map_req_ready_i  (map_req_ready_i),
      .map_req_o        (map_req_o),
      .map_rsp_valid_i  (map_rsp_valid_i),
      .map_rsp_i        (map_rsp_i),
      .lost_valid_o     (lost_valid_o),
      .lost_pua_o       (lost_pua_o),
      .lost_lpn_o       (lost_lpn_o)
  );

  // Die reads, summaries first, each with the next owned handle and only
  // while its purpose is under its share
  logic                             die_push_ready;
  logic                             die_push;
  logic                             sum_go;
  logic                             read_go;
  die_req_t                         die_push_req;
  die_ctx_kind_e                    cpl_kind;
  logic          [CtxKindWidth-1:0] cpl_kind_bits;

  assign sum_go         = sum_req_valid && walker_room;
  assign read_go        = read_req_valid && data_room && !sum_go && !map_sum_valid;
  assign sum_req_ready  = handle_valid && die_push_ready && walker_room;
  assign map_sum_ready  = handle_valid && die_push_ready && !sum_go;
  assign read_req_ready = handle_valid && die_push_ready && data_room && !sum_go && !map_sum_valid;
  assign die_push       = (sum_go || map_sum_valid || read_go) && handle_valid && die_push_ready;
  assign handle_ready   = die_push;

  always_comb begin
    die_push_req        = sum_go ? sum_req : (map_sum_valid ? map_sum_req : read_req);
    die_push_req.handle = handle;
  end

  aqf_fifo #(
      .T    (die_req_t),
      .Depth(OutDepth)
  ) u_die_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (die_push),
      .in_ready_o (die_push_ready),
      .in_data_i  (die_push_req),
      .out_valid_o(die_req_valid_o),
      .out_ready_i(die_req_ready_i),
      .out_data_o (die_req_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cpl_kind_bits = die_cpl_i.ctx[RelocationSlotWidth+:CtxKindWidth];
  assign cpl_kind = die_ctx_kind_e'(cpl_kind_bits);
  assign die_cpl_ready_o = 1'b1;
  assign sum_cpl_valid   = die_cpl_valid_i && (cpl_kind == DieKindSummary) &&
                           !die_cpl_i.ctx[DieCtxMapBit];
  assign map_cpl_valid   = die_cpl_valid_i && (cpl_kind == DieKindSummary) &&
                           die_cpl_i.ctx[DieCtxMapBit];
  assign read_cpl_valid = die_cpl_valid_i && (cpl_kind != DieKindSummary);

  // Buffer commands and read data. A summary handle is held until its release
  // leaves the block, not when it enters the output queue, because the buffer
  // manager counts it until then.
  localparam logic [BufCtxWidth-1:0] WalkCtx = {BufOwnerGc, (BufCtxWidth - 2)'(WalkTagVictim)};

  logic walk_release;

  assign walk_release = buf_cmd_valid_o && buf_cmd_ready_i && (buf_cmd_o.op == BufRelease) &&
                        (buf_cmd_o.ctx == WalkCtx);
  assign buf_rsp_ready_o = 1'b1;

  aqf_gc_bufport u_bufport (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .release_valid_i  (release_valid),
      .release_ready_o  (release_ready),
      .release_handle_i (release_handle),
      .walk_valid_i     (walk_cmd_valid),
      .walk_ready_o     (walk_cmd_ready),
      .walk_cmd_i       (walk_cmd),
      .scrub_valid_i    (scrub_cmd_valid),
      .scrub_ready_o    (scrub_cmd_ready),
      .scrub_cmd_i      (scrub_cmd),
      .map_valid_i      (map_cmd_valid),
      .map_ready_o      (map_cmd_ready),
      .map_cmd_i        (map_cmd),
      .buf_cmd_valid_o  (buf_cmd_valid_o),
      .buf_cmd_ready_i  (buf_cmd_ready_i),
      .buf_cmd_o        (buf_cmd_o),
      .buf_rsp_valid_i  (buf_rsp_valid_i),
      .buf_rsp_i        (buf_rsp_i),
      .walk_rsp_valid_o (walk_rsp_valid),
      .scrub_rsp_valid_o(scrub_rsp_valid),
      .map_rsp_valid_o  (map_rsp_valid)
  );

  // Share counts. Summary handles of the victim walker are released by the
  // walker. GC data handles are released by the slots (dead spares, pads
  // and lost units) or by the allocator once their GC program passes. A
  // count never wraps below zero, and an assertion flags a release that
  // would take it there.
  logic [1:0] data_released;
  logic       walker_take;
  logic       data_take;

  assign walker_take   = die_push && sum_go;
  assign data_take     = die_push && !sum_go && !map_sum_valid;
  assign data_released = 2'(release_valid && release_ready) + 2'(gc_data_release_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_held_q <= '0;
      data_held_q   <= '0;
    end else begin
      if (walker_take && !walk_release) begin
        walker_held_q <= walker_held_q + 1'b1;
      end else if (!walker_take && walk_release && (walker_held_q != '0)) begin
        walker_held_q <= walker_held_q - 1'b1;
      end
      if ((data_held_q + share_count_t'(data_take)) < share_count_t'(data_released)) begin
        data_held_q <= '0;
      end else begin
        data_held_q <= data_held_q + share_count_t'(data_take) - share_count_t'(data_released);
      end
    end
  end

  // Map victims of /C. They share the stock, the die read port, the buffer
  // port and the erase fence, where data victims go first. A map victim
  // needs no durability wait, because its count only reaches zero once the
  // programs of its moved pages have passed.
  aqf_gc_map u_map (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .hold_i            (hold_i),
      .limit_i           (cfg_i.map_footprint_limit),
      .closed_count_i    (map_closed_count_i),
      .active_o          (map_active),
      .victim_req_valid_o(map_victim_req_valid_o),
      .victim_req_ready_i(map_victim_req_ready_i),
      .victim_valid_i    (map_victim_valid_i),
      .victim_ready_o    (map_victim_ready_o),
      .victim_i          (map_victim_i),
      .victim_zero_i     (map_victim_zero_i),
      .sum_req_valid_o   (map_sum_valid),
      .sum_req_ready_i   (map_sum_ready),
      .sum_req_o         (map_sum_req),
      .sum_handle_i      (handle),
      .sum_cpl_valid_i   (map_cpl_valid),
      .sum_cpl_i         (die_cpl_i),
      .held_o            (map_held),
      .buf_cmd_valid_o   (map_cmd_valid),
      .buf_cmd_ready_i   (map_cmd_ready),
      .buf_cmd_o         (map_cmd),
      .buf_rsp_valid_i   (map_rsp_valid),
      .buf_rsp_data_i    (buf_rsp_i.data),
      .dir_req_valid_o   (dir_req_valid_o),
      .dir_req_ready_i   (dir_req_ready_i),
      .dir_req_page_o    (dir_req_page_o),
      .dir_rsp_valid_i   (dir_rsp_valid_i),
      .dir_rsp_i         (dir_rsp_i),
      .load_dirty_valid_o(load_dirty_valid_o),
      .load_dirty_ready_i(load_dirty_ready_i),
      .load_dirty_page_o (load_dirty_page_o),
      .scrub_valid_i     (scrub_entry_valid && scrub_entry.map),
      .scrub_ready_o     (map_scrub_ready),
      .scrub_entry_i     (scrub_entry),
      .scrub_idle_o      (map_scrub_idle),
      .flush_o           (map_flush_o),
      .push_valid_o      (map_push_valid),
      .push_ready_i      (fence_push_ready && !data_done),
      .push_superblock_o (map_push_sb)
  );

  // Erase fence
  aqf_gc_fence #(
      .PlacedCountWidth(PlacedCountWidth),
      .Depth           (FenceDepth)
  ) u_fence (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_valid_i        (collected || (map_push_valid && !data_done)),
      .push_ready_o        (fence_push_ready),
      .push_superblock_i   (data_done ? victim_sb : map_push_sb),
      .push_target_i       (data_done ? target : gc_durable_i),
      .count_o             (fence_count),
      .read_fence_flip_o   (read_fence_flip_o),
      .read_fence_drained_i(read_fence_drained_i),
      .gc_durable_i        (gc_durable_i),
      .erase_req_valid_o   (erase_req_valid_o),
      .erase_req_ready_i   (erase_req_ready_i),
      .erase_req_o         (erase_req_o)
  );

  // Erases in flight, counted as free by the watermarks. The block manager
  // answers every erase it takes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erases_q <= '0;
    end else begin
      erases_q <= erases_q + (FenceCountWidth + 1)'(erase_req_valid_o && erase_req_ready_i) -
                  (FenceCountWidth + 1)'(erase_done_valid_i);
    end
  end

  assign erase_done_ready_o = 1'b1;

  // Pacing. Map units free no data space, so they earn the host nothing,
  // and GC runs free one superblock above the reserve to win back what the
  // exact pacing cannot, such as pads and scrubs.
  logic near_reserve;

  assign near_reserve = {1'b0, free_count_i} <= ({1'b0, cfg_i.reserve} + 1'b1);

  aqf_gc_credit u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .latch_i       (latch),
      .valid_i       (victim_i.valid),
      .units_i       (victim_i.units),
      .wear_i        (victim_i.wear),
      .pair_valid_i  (victim_i.pair_valid),
      .pair_units_i  (victim_i.pair_units),
      .format_i      (format_i),
      .running_i     (running),
      .idle_i        (no_victim || sweep_busy),
      .below_start_i (below_start),
      .host_taken_i  (host_taken_i),
      .gc_placed_i   (gc_placed_i),
      .hold_i        (hold_i),
      .floor_i       (near_reserve),
      .host_offered_i(host_offered_i),
      .reloc_start_i (reloc_start),
      .reloc_ends_i  (reloc_ends),
      .reloc_ok_o    (reloc_ok),
      .pace_valid_o  (victim_valid_count_o),
      .pace_units_o  (victim_units_o),
      .pace_ok_o     (host_pace_ok_o),
      .balance_o     (credit_balance_o)
  );

  // Status
  assign gc_active_o = collecting;

  `AQF_ASSERT(gc_entries_while_collecting, entry_valid |-> collecting, clk_i, rst_ni)
  `AQF_ASSERT(gc_walker_share, walker_held_q <= share_count_t'(WalkerShare), clk_i, rst_ni)
  `AQF_ASSERT(gc_data_share, data_held_q <= share_count_t'(DataShare), clk_i, rst_ni)
  `AQF_ASSERT(
      gc_pool_share,
      (share_count_t'(stock_count) + walker_held_q + data_held_q) <= share_count_t'(WalkerShare + DataShare),
      clk_i, rst_ni)
  `AQF_ASSERT(gc_walker_no_underflow, walk_release |-> (walker_held_q != '0) || walker_take, clk_i,
              rst_ni)
  `AQF_ASSERT(gc_data_no_underflow,
              (data_held_q + share_count_t'(data_take)) >= share_count_t'(data_released), clk_i,
              rst_ni)
  `AQF_ASSERT(gc_placed_one_stream, !(gc_placed_i && map_placed_i), clk_i, rst_ni)
  `AQF_ASSERT(gc_cpl_kind, die_cpl_valid_i |-> (cpl_kind_bits != 2'd3), clk_i, rst_ni)
  `AQF_ASSERT(gc_erase_done_expected, erase_done_valid_i |-> (erases_q != '0), clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_erase_req, erase_req_valid_o, erase_req_ready_i, erase_req_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_die_req, die_req_valid_o, die_req_ready_i, die_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_map_req, map_req_valid_o, map_req_ready_i, map_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_unit, gc_unit_valid_o, gc_unit_ready_i, gc_unit_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_buf_cmd, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(gc_valids_known, {victim_req_valid_o, victim_ready_o, erase_req_valid_o,
                                      die_req_valid_o, map_req_valid_o, gc_unit_valid_o,
                                      buf_cmd_valid_o, own_ready_o, host_pace_ok_o,
                                      read_fence_flip_o, lost_valid_o, gc_active_o, scrub_ready_o,
                                      scrub_done_o}, clk_i, rst_ni)

endmodule
