// Write-back batcher of the map engine /C. A context takes one translation
// page and the segments to clean in it, normally every dirty one. It reads
// the page's directory entry, probes the four segments in the cache and pins
// the dirty ones to clean. Each segment gets a fresh owned handle, filled
// from the segment RAM by the copy engine when it is pinned and read from
// the page's current NAND copy when it is not. A segment that becomes dirty
// later stays dirty, so its newer entries go out in a later write-back. The
// four handles go to the allocator's map stream, and the directory entry is
// written when the program has passed. If the program fails, the allocator
// gives the handles back and the page goes out again. Until the directory
// is written a copied segment is not loaded again, because its old NAND
// copy is stale.

`include "aqf_assert.svh"

module aqf_mapc_wb
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Page to write back
    input  logic                    candidate_valid_i,
    input  tpage_t                  candidate_page_i,
    input  logic   [           3:0] candidate_clean_i,
    input  logic                    enable_i,
    output logic   [WbContexts-1:0] busy_o,
    output tpage_t                  page_o           [WbContexts],
    output logic   [           3:0] copied_o         [WbContexts],

    // Probes through the tag stage
    output logic       probe_valid_o,
    input  logic       probe_ready_i,
    output cache_op_t  probe_o,
    input  logic       probe_rsp_valid_i,
    input  probe_rsp_t probe_rsp_i,

    // Directory
    output logic       dir_read_valid_o,
    input  logic       dir_read_ready_i,
    output tpage_t     dir_read_page_o,
    input  map_entry_t dir_read_data_i,
    output logic       dir_write_valid_o,
    input  logic       dir_write_ready_i,
    output tpage_t     dir_write_page_o,
    output map_entry_t dir_write_entry_o,
    output map_entry_t dir_write_old_o,

    // Owned handles, copies and NAND reads
    input  logic                           handle_valid_i,
    output logic                           handle_take_o,
    input  handle_t                        handle_i,
    output logic                           copy_valid_o,
    input  logic                           copy_ready_i,
    output copy_job_t                      copy_o,
    output logic                           die_req_valid_o,
    input  logic                           die_req_ready_i,
    output die_req_t                       die_req_o,
    input  logic                           done_valid_i,
    input  logic      [WbContextWidth-1:0] done_context_i,
    input  logic      [               1:0] done_index_i,
    input  logic                           done_patch_i,

    // Allocator map stream
    output logic      map_unit_valid_o,
    input  logic      map_unit_ready_i,
    output map_unit_t map_unit_o,
    input  logic      map_placed_valid_i,
    input  pua_t      map_placed_i,
    input  logic      map_passed_valid_i,
    input  pua_t      map_passed_i,
    input  logic      map_failed_valid_i,
    input  pua_t      map_failed_i
);

  typedef enum logic [2:0] {
    CtxIdle   = 3'd0,
    CtxSetup  = 3'd1,
    CtxGather = 3'd2,
    CtxPlaced = 3'd3,
    CtxPassed = 3'd4,
    CtxFinish = 3'd5
  } ctx_state_e;

  typedef enum logic [2:0] {
    SetupProbe  = 3'd0,
    SetupDir    = 3'd1,
    SetupData   = 3'd2,
    SetupHandle = 3'd3,
    SetupIssue  = 3'd4
  } setup_e;

  typedef logic [WbContextWidth-1:0] context_t;

  // Contexts
  ctx_state_e       state_q         [WbContexts];
  tpage_t           page_q          [WbContexts];
  logic       [3:0] hit_q           [WbContexts];
  line_t      [3:0] line_q          [WbContexts];
  handle_t    [3:0] dest_q          [WbContexts];
  logic       [3:0] done_q          [WbContexts];
  pua_t             pua_q           [WbContexts];
  map_entry_t       old_q           [WbContexts];
  logic       [3:0] clean_q         [WbContexts];

  // Setup of one context at a time
  logic             setup_active_q;
  context_t         setup_context_q;
  setup_e           setup_q;
  logic       [2:0] probe_sent_q;
  logic       [2:0] probe_got_q;
  logic       [1:0] issue_index_q;
  map_entry_t       entry_q;
  handle_t          handle_q;

  // Emission of four units
  logic             emit_active_q;
  context_t         emit_context_q;
  logic       [1:0] emit_index_q;

  // Start a context
  logic             free_found;
  context_t         free_context;
  logic             candidate_busy;
  logic             start;

  always_comb begin
    free_found     = 1'b0;
    free_context   = '0;
    candidate_busy = 1'b0;
    for (int unsigned index = 0; index < WbContexts; index++) begin
      if (!free_found && (state_q[index] == CtxIdle)) begin
        free_found   = 1'b1;
        free_context = context_t'(index);
      end
      if ((state_q[index] != CtxIdle) && (page_q[index] == candidate_page_i)) begin
        candidate_busy = 1'b1;
      end
    end
  end

  assign start = enable_i && candidate_valid_i && !candidate_busy && free_found && !setup_active_q;

  // Probes
  assign probe_valid_o = setup_active_q && (setup_q == SetupProbe) && (probe_sent_q != 3'd4);

  always_comb begin
    probe_o            = '0;
    probe_o.src        = SrcProbe;
    probe_o.internal   = 1'b1;
    probe_o.lpn        = lpn_t'({page_q[setup_context_q], probe_sent_q[1:0], EntryWidth'(0)});
    probe_o.wb_context = setup_context_q;
    probe_o.clean      = clean_q[setup_context_q][probe_sent_q[1:0]] || !entry_is_pua(entry_q);
  end

  // Directory read of the page's current copy
  assign dir_read_valid_o = setup_active_q && (setup_q == SetupDir);
  assign dir_read_page_o  = page_q[setup_context_q];

  // Issue of each segment with its own handle
  logic            issue_copy;
  logic            issue_fire;
  pua_t            entry_pua;
  logic            issue_hit;

  // A page never written is filled by the copy engine alone. Otherwise each
  // segment is read from the old page, and a pinned one is then patched with
  // its written words.
  logic            setup_copy_valid;
  copy_job_t       setup_copy;
  logic            patch_push_ready;
  logic            patch_valid;
  context_t        patch_context;
  logic      [1:0] patch_index;
  logic            patch_pop;
  copy_job_t       patch_copy;
  logic            pick_patch;
  logic            copy_hold_q;
  logic            copy_hold_patch_q;

  assign handle_take_o    = setup_active_q && (setup_q == SetupHandle) && handle_valid_i;
  assign issue_hit        = hit_q[setup_context_q][issue_index_q];
  assign issue_copy       = !entry_is_pua(entry_q);
  assign entry_pua        = entry_to_pua(entry_q);
  assign setup_copy_valid = setup_active_q && (setup_q == SetupIssue) && issue_copy;
  assign die_req_valid_o  = setup_active_q && (setup_q == SetupIssue) && !issue_copy;

  always_comb begin
    setup_copy            = '0;
    setup_copy.ones       = !issue_hit;
    setup_copy.line       = line_q[setup_context_q][issue_index_q];
    setup_copy.dest       = handle_q;
    setup_copy.wb_context = setup_context_q;
    setup_copy.index      = issue_index_q;
  end

  aqf_fifo #(
      .T    (logic [WbContextWidth+1:0]),
      .Depth(WbContexts * 4)
  ) u_patches (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_valid_i && done_patch_i),
      .in_ready_o (patch_push_ready),
      .in_data_i  ({done_context_i, done_index_i}),
      .out_valid_o(patch_valid),
      .out_ready_i(patch_pop),
      .out_data_o ({patch_context, patch_index}),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    patch_copy            = '0;
    patch_copy.masked     = 1'b1;
    patch_copy.line       = line_q[patch_context][patch_index];
    patch_copy.dest       = dest_q[patch_context][patch_index];
    patch_copy.wb_context = patch_context;
    patch_copy.index      = patch_index;
  end

  // An offer not yet taken keeps its source
  assign pick_patch = copy_hold_q ? copy_hold_patch_q : patch_valid;
  assign copy_valid_o = pick_patch ? patch_valid : setup_copy_valid;
  assign copy_o = pick_patch ? patch_copy : setup_copy;
  assign patch_pop = pick_patch && copy_valid_o && copy_ready_i;
  assign issue_fire   = (!pick_patch && copy_valid_o && copy_ready_i) ||
                        (die_req_valid_o && die_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_hold_q       <= 1'b0;
      copy_hold_patch_q <= 1'b0;
    end else begin
      copy_hold_q       <= copy_valid_o && !copy_ready_i;
      copy_hold_patch_q <= pick_patch;
    end
  end

  // The directory names unit 0 of the page, the segment picks the unit
  logic unused_unit;
  assign unused_unit = ^entry_pua.unit;

  always_comb begin
    die_req_o                         = '0;
    die_req_o.cls                     = ClassGcRead;
    die_req_o.die                     = entry_pua.die;
    die_req_o.planes                  = plane_mask_t'(1) << entry_pua.plane;
    die_req_o.block                   = entry_pua.superblock;
    die_req_o.page                    = entry_pua.page;
    die_req_o.unit                    = issue_index_q;
    die_req_o.count                   = count_t'(1);
    die_req_o.to_host                 = 1'b0;
    die_req_o.handle                  = handle_q;
    die_req_o.ctx                     = '0;
    die_req_o.ctx[DieCtxKind]         = DieCtxWb;
    die_req_o.ctx[WbContextWidth+1:0] = {setup_context_q, issue_index_q};
    die_req_o.ctx[DieCtxPatch]        = issue_hit;
  end

  // Map stream units in segment order
  logic     ready_found;
  context_t ready_context;
  logic     placed_valid;
  context_t placed_context;
  logic     order_ready;

  always_comb begin
    ready_found   = 1'b0;
    ready_context = '0;
    for (int unsigned index = 0; index < WbContexts; index++) begin
      if (!ready_found && (state_q[index] == CtxGather) && (done_q[index] == 4'hF)) begin
        ready_found   = 1'b1;
        ready_context = context_t'(index);
      end
    end
  end

  assign map_unit_valid_o  = emit_active_q;
  assign map_unit_o.handle = dest_q[emit_context_q][emit_index_q];
  assign map_unit_o.lpn    = MapPageMarker | host_lpn_t'(page_q[emit_context_q]);
  assign map_unit_o.seq    = '0;

  aqf_fifo #(
      .T    (context_t),
      .Depth(WbContexts)
  ) u_placed_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (map_unit_valid_o && map_unit_ready_i && (emit_index_q == 2'd3)),
      .in_ready_o (order_ready),
      .in_data_i  (emit_context_q),
      .out_valid_o(placed_valid),
      .out_ready_i(map_placed_valid_i),
      .out_data_o (placed_context),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Directory write and unpin once the program has passed
  logic     finish_found;
  context_t finish_context;

  always_comb begin
    finish_found   = 1'b0;
    finish_context = '0;
    for (int unsigned index = 0; index < WbContexts; index++) begin
      if (!finish_found && (state_q[index] == CtxFinish)) begin
        finish_found   = 1'b1;
        finish_context = context_t'(index);
      end
    end
  end

  assign dir_write_valid_o = finish_found;
  assign dir_write_page_o  = page_q[finish_context];
  assign dir_write_entry_o = pua_to_entry(pua_q[finish_context]);
  assign dir_write_old_o   = old_q[finish_context];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < WbContexts; index++) begin
        state_q[index] <= CtxIdle;
        page_q[index]  <= '0;
        hit_q[index]   <= '0;
        line_q[index]  <= '0;
        dest_q[index]  <= '0;
        done_q[index]  <= '0;
        pua_q[index]   <= '0;
        old_q[index]   <= '0;
        clean_q[index] <= '0;
      end
      setup_active_q  <= 1'b0;
      setup_context_q <= '0;
      setup_q         <= SetupProbe;
      probe_sent_q    <= '0;
      probe_got_q     <= '0;
      issue_index_q   <= '0;
      entry_q         <= '0;
      handle_q        <= '0;
      emit_active_q   <= 1'b0;
      emit_context_q  <= '0;
      emit_index_q    <= '0;
    end else begin
      if (start) begin
        state_q[free_context] <= CtxSetup;
        page_q[free_context]  <= candidate_page_i;
        clean_q[free_context] <= candidate_clean_i;
        hit_q[free_context]   <= '0;
        done_q[free_context]  <= '0;
        setup_active_q        <= 1'b1;
        setup_context_q       <= free_context;
        setup_q               <= SetupDir;
        probe_sent_q          <= '0;
        probe_got_q           <= '0;
        issue_index_q         <= '0;
      end

      // Setup sequence
      if (probe_valid_o && probe_ready_i) begin
        probe_sent_q <= probe_sent_q + 1'b1;
      end
      if (probe_rsp_valid_i) begin
        hit_q[probe_rsp_i.wb_context][probe_rsp_i.index]    <= probe_rsp_i.hit;
        line_q[probe_rsp_i.wb_context][probe_rsp_i.index]   <= probe_rsp_i.line;
        probe_got_q <= probe_got_q + 1'b1;
        if (probe_got_q == 3'd3) begin
          setup_q <= SetupHandle;
        end
      end
      if (dir_read_valid_o && dir_read_ready_i) begin
        setup_q <= SetupData;
      end
      if (setup_active_q && (setup_q == SetupData)) begin
        entry_q                  <= dir_read_data_i;
        old_q[setup_context_q]   <= dir_read_data_i;
        setup_q                  <= SetupProbe;
      end
      if (handle_take_o) begin
        handle_q <= handle_i;
        setup_q  <= SetupIssue;
      end
      if (issue_fire) begin
        dest_q[setup_context_q][issue_index_q] <= handle_q;
        issue_index_q                          <= issue_index_q + 1'b1;
        setup_q                                <= SetupHandle;
        if (issue_index_q == 2'd3) begin
          setup_active_q           <= 1'b0;
          state_q[setup_context_q] <= CtxGather;
        end
      end

      // Segment copies and reads finished
      if (done_valid_i && !done_patch_i) begin
        done_q[done_context_i][done_index_i] <= 1'b1;
      end

      // Emission
      if (!emit_active_q && ready_found && order_ready) begin
        emit_active_q <= 1'b1;
        emit_context_q <= ready_context;
        emit_index_q <= '0;
        state_q[ready_context] <= CtxPlaced;
      end
      if (map_unit_valid_o && map_unit_ready_i) begin
        emit_index_q <= emit_index_q + 1'b1;
        if (emit_index_q == 2'd3) begin
          emit_active_q <= 1'b0;
        end
      end

      // Placement in map stream order, passes in any order
      if (map_placed_valid_i) begin
        pua_q[placed_context]   <= map_placed_i;
        state_q[placed_context] <= CtxPassed;
      end
      if (map_passed_valid_i) begin
        for (int unsigned index = 0; index < WbContexts; index++) begin
          if ((state_q[index] == CtxPassed) && (pua_q[index] == map_passed_i)) begin
            state_q[index] <= CtxFinish;
          end
        end
      end

      // A failed page goes out again from the same handles, which the
      // allocator gives back unchanged. The directory keeps its old entry.
      if (map_failed_valid_i) begin
        for (int unsigned index = 0; index < WbContexts; index++) begin
          if ((state_q[index] == CtxPassed) && (pua_q[index] == map_failed_i)) begin
            state_q[index] <= CtxGather;
          end
        end
      end
      if (dir_write_valid_o && dir_write_ready_i) begin
        state_q[finish_context] <= CtxIdle;
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < WbContexts; index++) begin
      busy_o[index]   = (state_q[index] != CtxIdle);
      page_o[index]   = page_q[index];
      copied_o[index] = hit_q[index];
    end
  end

  `AQF_ASSERT_HANDSHAKE(map_unit, map_unit_valid_o, map_unit_ready_i, map_unit_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(wb_die_req, die_req_valid_o, die_req_ready_i, die_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(wb_copy, copy_valid_o, copy_ready_i, copy_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(patch_push, done_valid_i && done_patch_i, !patch_push_ready, clk_i,
                              rst_ni)
  `AQF_ASSERT(placed_expected, !map_placed_valid_i || placed_valid, clk_i, rst_ni)
  `AQF_ASSERT(placed_in_order, !map_placed_valid_i || (state_q[placed_context] == CtxPlaced),
              clk_i, rst_ni)
  `AQF_ASSERT(pass_and_fail_apart, !(map_passed_valid_i && map_failed_valid_i &&
                                      (map_passed_i == map_failed_i)), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(map_unit_valid_known, map_unit_valid_o, clk_i, rst_ni)

endmodule
