// Map engine of variant /C. The map lives in 16 KiB translation pages on
// NAND, found through an on-chip directory, and a cache of 4 KiB segments in
// an on-chip RAM serves lookups, updates and compare-and-swaps on the same
// request ports as the /D engine. A miss reads its segment from NAND into an
// owned handle and loads it through the buffer read port, and dirty segments
// return to NAND page by page through owned handles and the allocator's map
// stream.

`include "aqf_assert.svh"

module aqf_map_nand
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    output logic init_done_o,
    input  logic invalidate_i,
    output logic invalidate_busy_o,
    input  logic quiesce_i,
    output logic quiesce_done_o,

    // Map requests, results and changes
    input  logic        [MapPorts-1:0] req_valid_i,
    output logic        [MapPorts-1:0] req_ready_o,
    input  map_req_t                   req_i         [MapPorts],
    output logic        [MapPorts-1:0] rsp_valid_o,
    input  logic        [MapPorts-1:0] rsp_ready_i,
    output map_rsp_t                   rsp_o         [MapPorts],
    output logic                       change_valid_o,
    input  logic                       change_ready_i,
    output map_change_t                change_o,

    // Directory access from the registers
    input  logic       dir_req_valid_i,
    output logic       dir_req_ready_o,
    input  dir_req_t   dir_req_i,
    output logic       dir_rsp_valid_o,
    input  logic       dir_rsp_ready_i,
    output map_entry_t dir_rsp_o,

    // Map-block GC: pages to load dirty, and each directory change made by a
    // write-back as {old entry, new entry} of the page's unit 0
    input  logic        load_dirty_valid_i,
    output logic        load_dirty_ready_o,
    input  tpage_t      load_dirty_page_i,
    output logic        dir_change_valid_o,
    input  logic        dir_change_ready_i,
    output map_change_t dir_change_o,

    // Read fence of segment loads, beside that of the read router
    input  logic fence_flip_i,
    output logic fence_drained_o,

    // Owned handles, buffer commands and answers
    input  logic     own_valid_i,
    output logic     own_ready_o,
    input  handle_t  own_handle_i,
    // A handle taken from the stock by a load or a write-back, and whether
    // the write-back share has room
    output logic     own_load_take_o,
    output logic     own_wb_take_o,
    input  logic     own_wb_ok_i,
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    input  logic     buf_rsp_valid_i,
    output logic     buf_rsp_ready_o,
    input  buf_rsp_t buf_rsp_i,

    // Die scheduler
    output logic     die_req_valid_o,
    input  logic     die_req_ready_i,
    output die_req_t die_req_o,
    input  logic     die_cpl_valid_i,
    output logic     die_cpl_ready_o,
    input  die_cpl_t die_cpl_i,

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

  typedef enum logic [1:0] {
    InvIdle  = 2'd0,
    InvDrain = 2'd1,
    InvWalk  = 2'd2,
    InvSweep = 2'd3
  } inv_state_e;

  localparam int unsigned DieSources = 2;

  // Control
  inv_state_e                       inv_state_q;
  logic                             sweep_busy;
  logic                             sweep_start;
  logic                             ports_open;
  logic                             drained;
  logic                             walk_done;
  logic                             cache_idle;
  logic                             exec_idle;
  logic                             fetch_idle;
  logic                             copy_idle;
  logic                             ports_idle;
  logic                             dirty_any;
  logic                             wb_enable;
  logic                             init_done_q;
  logic                             ld_active;

  // Match stage input
  logic                             pick_valid;
  cache_op_t                        pick;
  logic                             way_head_valid;
  logic                             way_head_take;
  cache_op_t                        way_head;
  logic                             noway_head_valid;
  cache_op_t                        noway_head;
  logic                             probe_valid;
  logic                             probe_ready;
  cache_op_t                        probe;
  logic                             load_dirty_done;

  // Cache, entry access and write-back
  logic                             exec_valid;
  exec_op_t                         exec_op;
  logic                             miss_valid;
  logic                             miss_ready;
  miss_t                            miss;
  logic                             fill_valid;
  line_t                            fill_line;
  logic                             done_valid;
  line_t                            done_line;
  seg_word_t                        done_word;
  logic                             done_write;
  logic                             done_write_op;
  logic                             probe_rsp_valid;
  probe_rsp_t                       probe_rsp;
  logic        [    WbContexts-1:0] wb_busy;
  tpage_t                           wb_page               [WbContexts];
  logic        [               3:0] wb_copied             [WbContexts];
  logic                             candidate_valid;
  tpage_t                           candidate_page;
  logic        [               3:0] candidate_clean;

  logic                             result_valid;
  logic        [     PortWidth-1:0] result_port;
  map_rsp_t                         result;
  logic                             change_push;
  map_change_t                      change;

  // Segment RAM ports
  logic                             exec_rd_en;
  data_addr_t                       exec_rd_addr;
  logic                             exec_wr_en;
  data_addr_t                       exec_wr_addr;
  data_word_t                       exec_wr_data;
  logic                             copy_rd_valid;
  logic                             copy_rd_ready;
  data_addr_t                       copy_rd_addr;
  logic                             load_wr_valid;
  logic                             load_wr_ready;
  data_addr_t                       load_wr_addr;
  data_word_t                       load_wr_data;
  data_word_t                       data_rd;

  // Directory
  logic                             miss_dir_valid;
  logic                             miss_dir_ready;
  tpage_t                           miss_dir_page;
  logic                             wb_dir_read_valid;
  logic                             wb_dir_read_ready;
  tpage_t                           wb_dir_read_page;
  logic                             wb_dir_write_valid;
  logic                             wb_dir_write_ready;
  tpage_t                           wb_dir_write_page;
  map_entry_t                       wb_dir_write_entry;
  map_entry_t                       wb_dir_write_old;
  logic                             wb_dir_write_go;
  logic                             dir_change_push_ready;
  map_change_t                      dir_change_in;
  map_entry_t                       dir_read_data;

  // Handles, copies and buffer commands
  logic                             wb_handle_valid;
  logic                             wb_handle_take;
  handle_t                          pool_handle;
  logic                             load_cmd_valid;
  logic                             load_cmd_ready;
  buf_cmd_t                         load_cmd;
  logic                             wb_copy_valid;
  logic                             wb_copy_ready;
  copy_job_t                        wb_copy;
  logic                             copy_cmd_valid;
  logic                             copy_cmd_ready;
  buf_cmd_t                         copy_cmd;
  logic                             copy_last_out;
  line_t                            copy_dirty_line;
  logic        [  SegmentWords-1:0] copy_word_dirty;
  logic                             copy_done_valid;
  copy_job_t                        copy_done;

  // Die requests and completions
  logic        [    DieSources-1:0] die_in_valid;
  logic        [    DieSources-1:0] die_in_ready;
  die_req_t                         die_in                [DieSources];
  logic                             die_cpl_fire;
  logic                             wb_done_valid;
  logic        [WbContextWidth-1:0] wb_done_context;
  logic        [               1:0] wb_done_index;
  logic                             wb_done_patch;

  // Reset sweep, then invalidate: drain, release every line, sweep again
  assign drained = ports_idle && !ld_active && cache_idle && exec_idle && fetch_idle &&
                   copy_idle && (wb_busy == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_state_q <= InvIdle;
      init_done_q <= 1'b0;
    end else begin
      if (!sweep_busy) begin
        init_done_q <= 1'b1;
      end
      unique case (inv_state_q)
        InvIdle:  if (invalidate_i && init_done_q) inv_state_q <= InvDrain;
        InvDrain: if (drained) inv_state_q <= InvWalk;
        InvWalk:  if (walk_done) inv_state_q <= InvSweep;
        default:  if (!sweep_busy && !sweep_start) inv_state_q <= InvIdle;
      endcase
    end
  end

  assign sweep_start = (inv_state_q == InvWalk) && walk_done;
  assign ports_open  = init_done_q && (inv_state_q == InvIdle);
  assign wb_enable   = init_done_q && ((inv_state_q == InvIdle) || (inv_state_q == InvDrain));
  assign init_done_o       = init_done_q;
  assign invalidate_busy_o = (inv_state_q != InvIdle);

  // Ports, load-dirty and the pick
  aqf_mapc_front u_front (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_q),
      .ports_open_i       (ports_open),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_i              (req_i),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_ready_i        (rsp_ready_i),
      .rsp_o              (rsp_o),
      .change_valid_o     (change_valid_o),
      .change_ready_i     (change_ready_i),
      .change_o           (change_o),
      .result_valid_i     (result_valid),
      .result_port_i      (result_port),
      .result_i           (result),
      .change_push_i      (change_push),
      .change_i           (change),
      .done_write_op_i    (done_write_op),
      .load_dirty_valid_i (load_dirty_valid_i),
      .load_dirty_ready_o (load_dirty_ready_o),
      .load_dirty_page_i  (load_dirty_page_i),
      .load_dirty_done_i  (load_dirty_done),
      .load_dirty_active_o(ld_active),
      .way_head_valid_i   (way_head_valid),
      .way_head_take_o    (way_head_take),
      .way_head_i         (way_head),
      .noway_head_valid_i (noway_head_valid),
      .noway_head_i       (noway_head),
      .probe_valid_i      (probe_valid),
      .probe_ready_o      (probe_ready),
      .probe_i            (probe),
      .ram_refused_i      ((copy_rd_valid && !copy_rd_ready) || (load_wr_valid && !load_wr_ready)),
      .pick_valid_o       (pick_valid),
      .pick_o             (pick),
      .idle_o             (ports_idle)
  );

  // Segment cache
  aqf_mapc_cache u_cache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_valid_i        (pick_valid),
      .op_i              (pick),
      .way_head_valid_o  (way_head_valid),
      .way_head_take_i   (way_head_take),
      .way_head_o        (way_head),
      .noway_head_valid_o(noway_head_valid),
      .noway_head_o      (noway_head),
      .exec_valid_o      (exec_valid),
      .exec_o            (exec_op),
      .load_dirty_done_o (load_dirty_done),
      .miss_valid_o      (miss_valid),
      .miss_ready_i      (miss_ready),
      .miss_o            (miss),
      .fill_valid_i      (fill_valid),
      .fill_line_i       (fill_line),
      .done_valid_i      (done_valid),
      .done_line_i       (done_line),
      .done_word_i       (done_word),
      .done_write_i      (done_write),
      .word_dirty_line_i (copy_dirty_line),
      .word_dirty_o      (copy_word_dirty),
      .probe_valid_o     (probe_rsp_valid),
      .probe_o           (probe_rsp),
      .unpin_valid_i     (copy_done_valid && !copy_done.ones),
      .unpin_line_i      (copy_done.line),
      .wb_busy_i         (wb_busy),
      .wb_page_i         (wb_page),
      .wb_copied_i       (wb_copied),
      .wb_enable_i       (wb_enable),
      .quiesce_i         (quiesce_i),
      .candidate_valid_o (candidate_valid),
      .candidate_page_o  (candidate_page),
      .candidate_clean_o (candidate_clean),
      .dirty_any_o       (dirty_any),
      .inval_walk_i      (inv_state_q == InvWalk),
      .inval_done_o      (walk_done),
      .idle_o            (cache_idle)
  );

  // Entry access
  aqf_mapc_exec u_exec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (inv_state_q == InvWalk),
      .exec_valid_i   (exec_valid),
      .exec_i         (exec_op),
      .rd_en_o        (exec_rd_en),
      .rd_addr_o      (exec_rd_addr),
      .rd_data_i      (data_rd),
      .wr_en_o        (exec_wr_en),
      .wr_addr_o      (exec_wr_addr),
      .wr_data_o      (exec_wr_data),
      .result_valid_o (result_valid),
      .result_port_o  (result_port),
      .result_o       (result),
      .change_valid_o (change_push),
      .change_o       (change),
      .done_valid_o   (done_valid),
      .done_line_o    (done_line),
      .done_word_o    (done_word),
      .done_write_o   (done_write),
      .done_write_op_o(done_write_op),
      .idle_o         (exec_idle)
  );

  // Segment RAM
  aqf_mapc_data u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .exec_rd_en_i   (exec_rd_en),
      .exec_rd_addr_i (exec_rd_addr),
      .copy_rd_valid_i(copy_rd_valid),
      .copy_rd_ready_o(copy_rd_ready),
      .copy_rd_addr_i (copy_rd_addr),
      .rd_data_o      (data_rd),
      .exec_wr_en_i   (exec_wr_en),
      .exec_wr_addr_i (exec_wr_addr),
      .exec_wr_data_i (exec_wr_data),
      .load_wr_valid_i(load_wr_valid),
      .load_wr_ready_o(load_wr_ready),
      .load_wr_addr_i (load_wr_addr),
      .load_wr_data_i (load_wr_data)
  );

  // Buffer answers are all segment load reads. Room for them is reserved
  // when each read is issued.
  assign buf_rsp_ready_o = init_done_q;

  // Directory
  aqf_mapc_dir u_dir (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sweep_start_i    (sweep_start),
      .sweep_busy_o     (sweep_busy),
      .wb_write_valid_i (wb_dir_write_go),
      .wb_write_ready_o (wb_dir_write_ready),
      .wb_write_page_i  (wb_dir_write_page),
      .wb_write_entry_i (wb_dir_write_entry),
      .miss_read_valid_i(miss_dir_valid),
      .miss_read_ready_o(miss_dir_ready),
      .miss_read_page_i (miss_dir_page),
      .wb_read_valid_i  (wb_dir_read_valid),
      .wb_read_ready_o  (wb_dir_read_ready),
      .wb_read_page_i   (wb_dir_read_page),
      .read_data_o      (dir_read_data),
      .dir_req_valid_i  (dir_req_valid_i && init_done_q),
      .dir_req_ready_o  (dir_req_ready_o),
      .dir_req_i        (dir_req_i),
      .dir_rsp_valid_o  (dir_rsp_valid_o),
      .dir_rsp_ready_i  (dir_rsp_ready_i),
      .dir_rsp_o        (dir_rsp_o)
  );

  // Directory changes. A write-back's directory write waits for room here,
  // so no change is ever dropped.
  assign wb_dir_write_go = wb_dir_write_valid && dir_change_push_ready;
  assign dir_change_in   = '{old_entry: wb_dir_write_old, new_entry: wb_dir_write_entry};

  aqf_fifo #(
      .T    (map_change_t),
      .Depth(2)
  ) u_dir_change (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wb_dir_write_go && wb_dir_write_ready),
      .in_ready_o (dir_change_push_ready),
      .in_data_i  (dir_change_in),
      .out_valid_o(dir_change_valid_o),
      .out_ready_i(dir_change_ready_i),
      .out_data_o (dir_change_o),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Segment loads. A die completion waits a cycle when a copy finishes,
  // because both report on the write-back done port.
  aqf_mapc_fetch u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i(init_done_q),
      .miss_valid_i(miss_valid),
      .miss_ready_o(miss_ready),
      .miss_i(miss),
      .dir_read_valid_o(miss_dir_valid),
      .dir_read_ready_i(miss_dir_ready),
      .dir_read_page_o(miss_dir_page),
      .dir_read_data_i(dir_read_data),
      .own_valid_i(own_valid_i),
      .own_ready_o(own_ready_o),
      .own_handle_i(own_handle_i),
      .own_load_take_o(own_load_take_o),
      .own_wb_ok_i(own_wb_ok_i),
      .wb_handle_valid_o(wb_handle_valid),
      .wb_handle_take_i(wb_handle_take),
      .handle_o(pool_handle),
      .die_req_valid_o(die_in_valid[0]),
      .die_req_ready_i(die_in_ready[0]),
      .die_req_o(die_in[0]),
      .die_req_sent_i   (die_req_valid_o && die_req_ready_i &&
                         (die_req_o.ctx[DieCtxKind] == DieCtxMiss)),
      .die_cpl_valid_i(die_cpl_valid_i),
      .die_cpl_ready_o(die_cpl_ready_o),
      .die_cpl_i(die_cpl_i),
      .die_cpl_hold_i(copy_done_valid),
      .fence_flip_i(fence_flip_i),
      .fence_drained_o(fence_drained_o),
      .cmd_valid_o(load_cmd_valid),
      .cmd_ready_i(load_cmd_ready),
      .cmd_o(load_cmd),
      .rsp_valid_i(buf_rsp_valid_i),
      .rsp_data_i(buf_rsp_i.data),
      .wr_valid_o(load_wr_valid),
      .wr_ready_i(load_wr_ready),
      .wr_addr_o(load_wr_addr),
      .wr_data_o(load_wr_data),
      .fill_valid_o(fill_valid),
      .fill_line_o(fill_line),
      .idle_o(fetch_idle)
  );

  assign own_wb_take_o = wb_handle_take;

  // Write-back copies
  aqf_mapc_copy u_copy (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (wb_copy_valid),
      .job_ready_o      (wb_copy_ready),
      .job_i            (wb_copy),
      .word_dirty_line_o(copy_dirty_line),
      .word_dirty_i     (copy_word_dirty),
      .rd_valid_o       (copy_rd_valid),
      .rd_ready_i       (copy_rd_ready),
      .rd_addr_o        (copy_rd_addr),
      .rd_data_i        (data_rd),
      .cmd_valid_o      (copy_cmd_valid),
      .cmd_ready_i      (copy_cmd_ready),
      .cmd_o            (copy_cmd),
      .last_out_i       (copy_last_out),
      .done_valid_o     (copy_done_valid),
      .done_o           (copy_done),
      .idle_o           (copy_idle)
  );

  // Write-back batcher
  aqf_mapc_wb u_wb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .candidate_valid_i (candidate_valid),
      .candidate_page_i  (candidate_page),
      .candidate_clean_i (candidate_clean),
      .enable_i          (wb_enable),
      .busy_o            (wb_busy),
      .page_o            (wb_page),
      .copied_o          (wb_copied),
      .probe_valid_o     (probe_valid),
      .probe_ready_i     (probe_ready),
      .probe_o           (probe),
      .probe_rsp_valid_i (probe_rsp_valid),
      .probe_rsp_i       (probe_rsp),
      .dir_read_valid_o  (wb_dir_read_valid),
      .dir_read_ready_i  (wb_dir_read_ready),
      .dir_read_page_o   (wb_dir_read_page),
      .dir_read_data_i   (dir_read_data),
      .dir_write_valid_o (wb_dir_write_valid),
      .dir_write_ready_i (wb_dir_write_ready && dir_change_push_ready),
      .dir_write_page_o  (wb_dir_write_page),
      .dir_write_entry_o (wb_dir_write_entry),
      .dir_write_old_o   (wb_dir_write_old),
      .handle_valid_i    (wb_handle_valid),
      .handle_take_o     (wb_handle_take),
      .handle_i          (pool_handle),
      .copy_valid_o      (wb_copy_valid),
      .copy_ready_i      (wb_copy_ready),
      .copy_o            (wb_copy),
      .die_req_valid_o   (die_in_valid[1]),
      .die_req_ready_i   (die_in_ready[1]),
      .die_req_o         (die_in[1]),
      .done_valid_i      (wb_done_valid),
      .done_context_i    (wb_done_context),
      .done_index_i      (wb_done_index),
      .done_patch_i      (wb_done_patch),
      .map_unit_valid_o  (map_unit_valid_o),
      .map_unit_ready_i  (map_unit_ready_i),
      .map_unit_o        (map_unit_o),
      .map_placed_valid_i(map_placed_valid_i && init_done_q),
      .map_placed_i      (map_placed_i),
      .map_passed_valid_i(map_passed_valid_i && init_done_q),
      .map_passed_i      (map_passed_i),
      .map_failed_valid_i(map_failed_valid_i && init_done_q),
      .map_failed_i      (map_failed_i)
  );

  // Die requests and buffer commands
  aqf_mapc_issue #(
      .DieSources(DieSources)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .die_in_valid_i  (die_in_valid),
      .die_in_ready_o  (die_in_ready),
      .die_in_i        (die_in),
      .die_req_valid_o (die_req_valid_o),
      .die_req_ready_i (die_req_ready_i),
      .die_req_o       (die_req_o),
      .load_cmd_valid_i(load_cmd_valid),
      .load_cmd_ready_o(load_cmd_ready),
      .load_cmd_i      (load_cmd),
      .copy_cmd_valid_i(copy_cmd_valid),
      .copy_cmd_ready_o(copy_cmd_ready),
      .copy_cmd_i      (copy_cmd),
      .buf_cmd_valid_o (buf_cmd_valid_o),
      .buf_cmd_ready_i (buf_cmd_ready_i),
      .buf_cmd_o       (buf_cmd_o),
      .copy_last_out_o (copy_last_out)
  );

  // Write-back done: a finished copy, or a write-back read completion
  assign die_cpl_fire = die_cpl_valid_i && die_cpl_ready_o;

  always_comb begin
    wb_done_valid   = 1'b0;
    wb_done_context = die_cpl_i.ctx[WbContextWidth+1:2];
    wb_done_index   = die_cpl_i.ctx[1:0];
    wb_done_patch   = 1'b0;
    if (copy_done_valid) begin
      wb_done_valid   = 1'b1;
      wb_done_context = copy_done.wb_context;
      wb_done_index   = copy_done.index;
    end else if (die_cpl_fire) begin
      wb_done_valid = (die_cpl_i.ctx[DieCtxKind] == DieCtxWb);
      wb_done_patch = die_cpl_i.ctx[DieCtxPatch];
    end
  end

  assign quiesce_done_o = init_done_q && !dirty_any && (wb_busy == '0) && !ld_active;

  // The map base address is a /D setting. A NAND read is taken as passed
  // whatever its status.
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, buf_rsp_i.dest, die_cpl_i.cls, die_cpl_i.die,
                           die_cpl_i.status, die_cpl_i.fail_planes, die_cpl_i.lpn,
                           die_cpl_i.seq, die_cpl_i.ctx, copy_done.dest, copy_done.masked};

  // Interfaces and invariants
  `AQF_ASSERT(
      map_rsp_owner,
      !buf_rsp_valid_i || !init_done_q || ((buf_rsp_i.ctx[BufCtxWidth-1:BufCtxWidth-2] == BufOwnerMap) && (buf_rsp_i.op == BufRead)),
      clk_i, rst_ni)
  `AQF_ASSERT(no_copy_cpl_clash, !(copy_done_valid && die_cpl_fire), clk_i, rst_ni)
  `AQF_ASSERT(closed_before_init, init_done_q || (req_ready_o == '0), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(map_unit_valid_known, map_unit_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(quiesce_done_known, quiesce_done_o, clk_i, rst_ni)

endmodule
