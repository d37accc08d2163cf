// Map victim context of variant /C. While the closed map superblocks exceed
// the footprint limit it takes a map victim, walks its summaries with its own
// walker and checks unit 0 of every translation page found there against the
// directory. A page the directory still points to is handed to the map
// engine as load-dirty, so that write-back moves it. Once the block manager
// reports the victim's count at zero, the victim joins the erase fence. If a
// summary is unreadable, the whole directory is checked instead. The scrub
// of a failed map block sends its entries here too, so its live pages are
// loaded dirty before the block is retired.

`include "aqf_assert.svh"

module aqf_gc_map
  import aqf_pkg::*;
  import aqf_gc_pkg::*;
(
    // Inputs are unused in /D
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input  logic              enable_i,
    input  logic              hold_i,
    input  superblock_count_t limit_i,
    input  superblock_count_t closed_count_i,
    output logic              active_o,

    // Victims
    output logic    victim_req_valid_o,
    input  logic    victim_req_ready_i,
    input  logic    victim_valid_i,
    output logic    victim_ready_o,
    input  victim_t victim_i,
    input  logic    victim_zero_i,

    // Summary reads, the handle is added by the caller
    output logic           sum_req_valid_o,
    input  logic           sum_req_ready_i,
    output die_req_t       sum_req_o,
    input  handle_t        sum_handle_i,
    input  logic           sum_cpl_valid_i,
    input  die_cpl_t       sum_cpl_i,
    output logic     [2:0] held_o,

    // Summary word reads and releases
    output logic                        buf_cmd_valid_o,
    input  logic                        buf_cmd_ready_i,
    output buf_cmd_t                    buf_cmd_o,
    input  logic                        buf_rsp_valid_i,
    input  logic     [BufDataWidth-1:0] buf_rsp_data_i,

    // Directory reads, one at a time
    output logic       dir_req_valid_o,
    input  logic       dir_req_ready_i,
    output map_page_t  dir_req_page_o,
    input  logic       dir_rsp_valid_i,
    input  map_entry_t dir_rsp_i,

    // Live translation pages to the map engine
    output logic      load_dirty_valid_o,
    input  logic      load_dirty_ready_i,
    output map_page_t load_dirty_page_o,

    // Entries of a map block's scrub, and no check of them left
    input  logic   scrub_valid_i,
    output logic   scrub_ready_o,
    input  entry_t scrub_entry_i,
    output logic   scrub_idle_o,

    // Write back every dirty segment while the victim waits for its count
    output logic flush_o,

    // Collected victims to the erase fence
    output logic        push_valid_o,
    input  logic        push_ready_i,
    output superblock_t push_superblock_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  if (VariantC) begin : g_map
    localparam int unsigned LiveDepth = 4;
    localparam int unsigned LiveCountWidth = $clog2(LiveDepth + 1);

    // Request and latch
    logic                             collecting;
    logic                             latch;
    logic                             collected;
    superblock_t                      victim_sb_q;

    // Walker
    logic                             walk_start;
    logic                             walk_done;
    logic                             walk_sum_valid;
    logic                             walk_sum_ready;
    die_req_t                         walk_sum;
    logic                             walk_cmd_valid;
    buf_cmd_t                         walk_cmd;
    logic                             entry_valid;
    logic                             entry_ready;
    // The scrub flag of a map entry is always clear
    /* verilator lint_off UNUSEDSIGNAL */
    entry_t                           entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                             room;
    logic                             release_done;
    logic        [               2:0] held_q;

    // Checks
    logic                             cand_valid_q;
    map_page_t                        cand_page_q;
    pua_t                             cand_pua_q;
    logic                             cand_any_q;
    logic                             cand_load;
    logic                             wait_q;
    pua_t                             wait_pua_q;
    logic                             wait_any_q;
    map_page_t                        wait_page_q;
    logic                             dir_issue;
    logic                             live;
    map_entry_t                       expected_entry;
    logic                             dir_is_pua;
    superblock_t                      dir_superblock;
    logic                             live_push_ready;
    logic        [LiveCountWidth-1:0] live_count;
    logic                             unit_zero;

    // Directory sweep after an unreadable summary
    logic                             sweep_needed_q;
    logic                             sweeping_q;
    logic                             swept_q;
    map_page_t                        sweep_page_q;
    logic                             sweep_offer;
    logic                             checks_idle;

    assign walk_start = latch && (victim_i.valid != '0);

    aqf_gc_request u_request (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .want_i            (enable_i && (closed_count_i > limit_i)),
        .hold_i            (hold_i),
        .victim_req_valid_o(victim_req_valid_o),
        .victim_req_ready_i(victim_req_ready_i),
        .victim_valid_i    (victim_valid_i),
        .victim_ready_o    (victim_ready_o),
        .done_i            (collected),
        .latch_o           (latch),
        /* verilator lint_off PINCONNECTEMPTY */
        // Not needed by the map context
        .awaiting_o        (),
        /* verilator lint_on PINCONNECTEMPTY */
        .collecting_o      (collecting)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        victim_sb_q <= '0;
      end else if (latch) begin
        victim_sb_q <= victim_i.superblock;
      end
    end

    assign active_o        = collecting;

    // Summary walker, with its own share of summary handles
    assign room            = held_q < 3'(MapWalkerShare);
    assign sum_req_valid_o = walk_sum_valid && room;
    assign walk_sum_ready  = sum_req_ready_i && room;
    assign release_done    = buf_cmd_valid_o && buf_cmd_ready_i && (buf_cmd_o.op == BufRelease);

    always_comb begin
      sum_req_o = walk_sum;
      sum_req_o.ctx[DieCtxMapBit] = 1'b1;
      buf_cmd_o = walk_cmd;
      buf_cmd_o.ctx[BufCtxMapBit] = 1'b1;
    end

    assign buf_cmd_valid_o = walk_cmd_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + 3'(sum_req_valid_o && sum_req_ready_i) - 3'(release_done);
      end
    end

    assign held_o = held_q;

    aqf_gc_walk #(
        .ReadTag(WalkTagVictim),
        .Ring   (MapRing)
    ) u_walk (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (walk_start),
        .scrub_i        (1'b0),
        .scrub_handles_i('{default: '0}),
        .scrub_pages_i  ('{default: '0}),
        .victim_sb_i    (victim_i.superblock),
        .retired_i      (victim_i.retired),
        .done_o         (walk_done),
        .sum_req_valid_o(walk_sum_valid),
        .sum_req_ready_i(walk_sum_ready),
        .sum_req_o      (walk_sum),
        .sum_handle_i   (sum_handle_i),
        .sum_cpl_valid_i(sum_cpl_valid_i),
        .sum_cpl_i      (sum_cpl_i),
        .buf_cmd_valid_o(walk_cmd_valid),
        .buf_cmd_ready_i(buf_cmd_ready_i),
        .buf_cmd_o      (walk_cmd),
        .buf_rsp_valid_i(buf_rsp_valid_i),
        .buf_rsp_data_i (buf_rsp_data_i),
        .entry_valid_o  (entry_valid),
        .entry_ready_i  (entry_ready),
        .entry_o        (entry)
    );

    // Entries. Only unit 0 of a page is checked, because the directory
    // holds the PUA of unit 0. A spare entry means an unreadable summary,
    // whose pages are found by the directory sweep instead. The victim's
    // entries go first, then a scrub's, then the sweep.
    logic cand_free;
    logic scrub_check;
    logic scrub_load;
    logic sweep_load;

    assign unit_zero = (entry.offset[UnitWidth-1:0] == '0);
    assign sweep_offer = sweeping_q && !swept_q;
    assign cand_free = !cand_valid_q || dir_issue;
    assign entry_ready = cand_free;
    assign scrub_check = scrub_valid_i && !scrub_entry_i.spare &&
                         (scrub_entry_i.offset[UnitWidth-1:0] == '0);
    assign scrub_load = scrub_check && cand_free && !entry_valid;
    assign scrub_ready_o = !scrub_check || scrub_load;
    assign sweep_load = sweep_offer && !entry_valid && !scrub_check && cand_free;
    assign cand_load = (entry_valid && entry_ready && !entry.spare && unit_zero) || scrub_load ||
                       sweep_load;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_valid_q <= 1'b0;
      end else if (cand_load) begin
        cand_valid_q <= 1'b1;
      end else if (dir_issue) begin
        cand_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cand_load) begin
        cand_any_q <= sweep_load;
        if (entry_valid) begin
          cand_page_q <= map_page_t'(entry.lpn);
          cand_pua_q  <= pua_t'({entry.superblock, entry.offset});
        end else if (scrub_load) begin
          cand_page_q <= map_page_t'(scrub_entry_i.lpn);
          cand_pua_q  <= pua_t'({scrub_entry_i.superblock, scrub_entry_i.offset});
        end else begin
          cand_page_q <= sweep_page_q;
        end
      end
    end

    // Directory check, one in flight, issued only while the live queue has
    // room for its page
    assign dir_req_valid_o = cand_valid_q && !wait_q && (live_count < LiveCountWidth'(LiveDepth));
    assign dir_req_page_o  = cand_page_q;
    assign dir_issue       = dir_req_valid_o && dir_req_ready_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q      <= 1'b0;
        wait_pua_q  <= '0;
        wait_any_q  <= 1'b0;
        wait_page_q <= '0;
      end else if (dir_issue) begin
        wait_q      <= 1'b1;
        wait_pua_q  <= cand_pua_q;
        wait_any_q  <= cand_any_q;
        wait_page_q <= cand_page_q;
      end else if (dir_rsp_valid_i) begin
        wait_q <= 1'b0;
      end
    end

    assign expected_entry = pua_to_entry(wait_pua_q);
    assign dir_superblock = entry_to_pua(dir_rsp_i).superblock;
    assign dir_is_pua = entry_is_pua(dir_rsp_i);
    assign live = wait_q && dir_rsp_valid_i && dir_is_pua &&
                  (wait_any_q ? (dir_superblock == victim_sb_q) : (dir_rsp_i == expected_entry));

    aqf_fifo #(
        .T    (map_page_t),
        .Depth(LiveDepth)
    ) u_live (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (live),
        .in_ready_o (live_push_ready),
        .in_data_i  (wait_page_q),
        .out_valid_o(load_dirty_valid_o),
        .out_ready_i(load_dirty_ready_i),
        .out_data_o (load_dirty_page_o),
        .count_o    (live_count)
    );

    // Directory sweep, started once the walk is over
    assign checks_idle = !cand_valid_q && !wait_q;
    assign scrub_idle_o = checks_idle && (live_count == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sweep_needed_q <= 1'b0;
        sweeping_q     <= 1'b0;
        swept_q        <= 1'b0;
        sweep_page_q   <= '0;
      end else if (latch) begin
        sweep_needed_q <= 1'b0;
        sweeping_q     <= 1'b0;
        swept_q        <= 1'b0;
        sweep_page_q   <= '0;
      end else begin
        if (entry_valid && entry_ready && entry.spare) begin
          sweep_needed_q <= 1'b1;
        end
        if (collecting && walk_done && sweep_needed_q && !sweeping_q) begin
          sweeping_q <= 1'b1;
        end
        if (sweep_load) begin
          sweep_page_q <= sweep_page_q + 1'b1;
          if (sweep_page_q == map_page_t'(MapPages - 1)) begin
            swept_q <= 1'b1;
          end
        end
      end
    end

    // The victim is collected once every page found live has gone to the
    // map engine and its valid count has reached zero.
    assign collected = collecting && walk_done && (!sweep_needed_q || swept_q) &&
                       checks_idle && (live_count == '0) && victim_zero_i && push_ready_i;
    assign push_valid_o = collecting && walk_done && (!sweep_needed_q || swept_q) &&
                          checks_idle && (live_count == '0) && victim_zero_i;
    assign push_superblock_o = victim_sb_q;

    // Every live page has gone to the map engine, but the engine writes a
    // dirty segment back only when it needs the line or half of its lines
    // are dirty. We ask it to write back everything, as on a quiesce, so the
    // victim's last pages cannot stay in the cache while traffic is low.
    assign flush_o = collecting && walk_done && (!sweep_needed_q || swept_q) && checks_idle &&
                     (live_count == '0) && !victim_zero_i;

    `AQF_ASSERT(gc_map_live_room, live |-> live_push_ready, clk_i, rst_ni)
    `AQF_ASSERT(gc_map_rsp_expected, dir_rsp_valid_i |-> wait_q, clk_i, rst_ni)
    `AQF_ASSERT(gc_map_share, held_q <= 3'(MapWalkerShare), clk_i, rst_ni)
    `AQF_ASSERT(gc_map_no_underflow, release_done |-> (held_q != '0), clk_i, rst_ni)
    `AQF_ASSERT(gc_map_entries_while_collecting, entry_valid |-> collecting, clk_i, rst_ni)
    `AQF_ASSERT_HANDSHAKE(gc_map_dir_req, dir_req_valid_o, dir_req_ready_i, dir_req_page_o, clk_i,
                          rst_ni)
    `AQF_ASSERT_HANDSHAKE(gc_map_load_dirty, load_dirty_valid_o, load_dirty_ready_i,
                          load_dirty_page_o, clk_i, rst_ni)
    `AQF_ASSERT_HANDSHAKE(gc_map_push, push_valid_o, push_ready_i, push_superblock_o, clk_i, rst_ni)
    `AQF_ASSERT_KNOWN(gc_map_valids_known, {
                      victim_req_valid_o,
                      victim_ready_o,
                      sum_req_valid_o,
                      buf_cmd_valid_o,
                      dir_req_valid_o,
                      load_dirty_valid_o,
                      push_valid_o
                      }, clk_i, rst_ni)
  end else begin : g_none
    assign active_o           = 1'b0;
    assign victim_req_valid_o = 1'b0;
    assign victim_ready_o     = 1'b0;
    assign sum_req_valid_o    = 1'b0;
    assign sum_req_o          = '0;
    assign held_o             = '0;
    assign buf_cmd_valid_o    = 1'b0;
    assign buf_cmd_o          = '0;
    assign dir_req_valid_o    = 1'b0;
    assign dir_req_page_o     = '0;
    assign load_dirty_valid_o = 1'b0;
    assign load_dirty_page_o  = '0;
    assign scrub_ready_o      = 1'b1;
    assign scrub_idle_o       = 1'b1;
    assign flush_o            = 1'b0;
    assign push_valid_o       = 1'b0;
    assign push_superblock_o  = '0;
  end

endmodule
