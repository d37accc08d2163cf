// Block manager: per-superblock valid count, erase count, good-block count
// and state in one record table, the retired bitmap, the free FIFO and the
// victim min-tree. Every table change goes through one two-stage pipeline
// (read, then modify and write) that takes one operation a cycle, with the
// written record forwarded to the next read. Erases are walked out die by die
// and finish in the order they started, so format pushes ascending numbers.

`include "aqf_assert.svh"

module aqf_blkmgr
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input  logic              clk_i,
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the block manager's fields of the configuration and the erase
    // fields of a completion are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              init_done_o,
    input  logic              format_start_i,
    input  logic              format_erase_i,
    output logic              format_busy_o,
    output logic              formatted_o,
    input  logic              change_valid_i,
    output logic              change_ready_o,
    input  map_change_t       change_i,
    input  logic              sb_req_valid_i,
    output logic              sb_req_ready_o,
    input  stream_t           sb_req_stream_i,
    output logic              sb_grant_valid_o,
    input  logic              sb_grant_ready_i,
    output sb_grant_t         sb_grant_o,
    input  logic              sb_closed_valid_i,
    output logic              sb_closed_ready_o,
    input  superblock_t       sb_closed_i,
    output superblock_count_t free_count_o,
    output erase_count_t      erase_min_o,
    output erase_count_t      erase_max_o,
    output logic              closed_any_o,
    input  logic              victim_req_valid_i,
    output logic              victim_req_ready_o,
    output logic              victim_valid_o,
    input  logic              victim_ready_i,
    output victim_t           victim_o,
    // Map victims (/C)
    input  logic              map_victim_req_valid_i,
    output logic              map_victim_req_ready_o,
    output logic              map_victim_valid_o,
    input  logic              map_victim_ready_i,
    output victim_t           map_victim_o,
    output logic              map_victim_zero_o,
    output superblock_count_t map_closed_count_o,
    input  logic              erase_req_valid_i,
    output logic              erase_req_ready_o,
    input  superblock_t       erase_req_i,
    output logic              erase_done_valid_o,
    input  logic              erase_done_ready_i,
    output erase_done_t       erase_done_o,
    output logic              erase_refused_o,
    // Each die whose erase failed, for the error log
    output logic              erase_fail_valid_o,
    output retire_t           erase_fail_o,
    output logic              die_req_valid_o,
    input  logic              die_req_ready_i,
    output die_req_t          die_req_o,
    input  logic              die_cpl_valid_i,
    output logic              die_cpl_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t          die_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              retire_valid_i,
    output logic              retire_ready_o,
    input  retire_t           retire_i,
    input  logic              tbl_req_valid_i,
    output logic              tbl_req_ready_o,
    input  tbl_req_t          tbl_req_i,
    output logic              tbl_rsp_valid_o,
    output tbl_rsp_t          tbl_rsp_o
);

  localparam int unsigned ChangeDepth = 4;

  typedef struct packed {
    logic        increment;
    superblock_t superblock;
  } change_op_t;

  // Pipeline signals
  logic                                   issue_valid;
  op_t                                    issue;
  logic                                   issue_reads_retired;
  logic                                   b_valid_q;
  op_t                                    b_op_q;
  logic                                   b_forward_q;
  record_t                                b_forward_record_q;
  record_t                                record_ram;
  record_t                                record;
  record_t                                record_new;
  logic                                   record_we;
  block_mask_t                            retired_old;
  block_mask_t                            retired_new;
  logic                                   retired_we;
  logic                                   retired_busy;

  // Stage B results
  logic                                   free_push;
  logic                                   grant_load;
  logic                                   victim_load;
  logic                                   done_push;
  logic                                   done_passed;
  logic                                   refused;
  logic                                   rsp_load;
  logic              [              31:0] rsp_data;
  logic                                   erase_start;
  logic                                   erase_start_gc;
  logic                                   completion;

  // Init sweep
  logic                                   sweeping_q;
  superblock_t                            sweep_index_q;
  logic                                   init_done_q;
  logic                                   tree_init_done;

  // Change queue
  change_op_t                             change_queue_q      [ChangeDepth];
  logic              [               1:0] change_head_q;
  logic              [               1:0] change_tail_q;
  logic              [               2:0] change_count_q;
  logic                                   change_accept;
  logic                                   change_pop;
  logic                                   change_dec;
  logic                                   change_inc;

  // Free FIFO
  logic                                   free_pop;
  logic                                   free_head_valid;
  superblock_t                            free_head;
  superblock_count_t                      free_count;
  logic                                   free_flush;

  // Erase slots
  logic                                   finish_ready;
  logic                                   finish_issue;
  logic                                   erase_start_ok;
  logic              [SlotCountWidth-1:0] slot_count;
  logic                                   walk_active;
  logic                                   slot_live;
  logic                                   erase_credit;
  superblock_t                            slot_head_sb;
  logic                                   slot_head_gc;
  superblock_t                            cpl_superblock;

  // Victim selection
  victim_state_e                          victim_state;
  superblock_t                            victim_sb;
  logic                                   victim_wear;
  logic                                   map_init_done;
  logic                                   map_take_valid;
  logic                                   map_take_issue;
  superblock_t                            map_take_sb;

  // Grant, close count, format and tree updates
  logic                                   grant_out_valid_q;
  sb_grant_t                              grant_out_q;
  logic                                   host_stream;
  logic                                   grant_ok;
  logic                                   format_active_q;
  logic                                   format_erase_q;
  logic                                   format_issued_q;
  superblock_t                            format_index_q;
  logic                                   format_issue;
  logic                                   refused_q;
  logic                                   rsp_valid_q;
  logic              [              31:0] rsp_data_q;

  // Init sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q    <= 1'b1;
      sweep_index_q <= '0;
      init_done_q   <= 1'b0;
    end else begin
      if (sweeping_q) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (sweep_index_q == superblock_t'(Superblocks - 1)) begin
          sweeping_q <= 1'b0;
        end
      end
      init_done_q <= !sweeping_q && tree_init_done && map_init_done;
    end
  end

  assign init_done_o = init_done_q;

  // Change queue. An erase request holds new changes off until the queue is
  // empty, because the last relocation's change must land before the check.
  // A change splits into a decrement of the old superblock
  // and an increment of the new one; space for both is kept, so a change is
  // taken every other cycle while the pipeline drains one a cycle.
  assign change_dec = entry_is_pua(change_i.old_entry);
  assign change_inc = entry_is_pua(change_i.new_entry);
  assign change_ready_o = init_done_q && (change_count_q <= 3'(ChangeDepth - 2)) &&
                          (victim_state == VictimIdle) && !erase_req_valid_i;
  assign change_accept = change_valid_i && change_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_head_q  <= '0;
      change_tail_q  <= '0;
      change_count_q <= '0;
    end else begin
      change_head_q <= change_head_q + 2'(change_pop);
      change_tail_q  <= change_tail_q + 2'(change_accept && change_dec) +
                        2'(change_accept && change_inc);
      change_count_q <= change_count_q + 3'(change_accept && change_dec) +
                        3'(change_accept && change_inc) - 3'(change_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (change_accept && change_dec) begin
      change_queue_q[change_tail_q] <= '{
          increment: 1'b0,
          superblock: entry_to_pua(change_i.old_entry).superblock
      };
    end
    if (change_accept && change_inc) begin
      change_queue_q[change_tail_q+2'(change_dec)] <= '{
          increment: 1'b1,
          superblock: entry_to_pua(change_i.new_entry).superblock
      };
    end
  end

  // Issue arbitration
  assign retired_busy = b_valid_q && (b_op_q.op inside {OpSweep, OpEraseCompletion, OpRetire,
                                                        OpTableWrite});
  assign erase_start_ok = (slot_count < SlotCountWidth'(EraseSlots)) && !walk_active &&
                          !(b_valid_q && (b_op_q.op inside {OpEraseCheck, OpFormat}));
  assign host_stream = (sb_req_stream_i == StreamHot) || (sb_req_stream_i == StreamCold);
  assign grant_ok = sb_req_valid_i && free_head_valid && !grant_out_valid_q &&
                    !(b_valid_q && (b_op_q.op == OpGrant)) &&
                    (!host_stream || (free_count > cfg_i.reserve));

  always_comb begin
    issue               = '0;
    issue_valid         = 1'b0;
    issue_reads_retired = 1'b0;
    die_cpl_ready_o     = 1'b0;
    retire_ready_o      = 1'b0;
    finish_issue        = 1'b0;
    sb_closed_ready_o   = 1'b0;
    sb_req_ready_o      = 1'b0;
    free_pop            = 1'b0;
    victim_req_ready_o  = 1'b0;
    erase_req_ready_o   = 1'b0;
    change_pop          = 1'b0;
    tbl_req_ready_o     = 1'b0;
    format_issue        = 1'b0;
    map_take_issue      = 1'b0;

    if (sweeping_q) begin
      issue_valid      = 1'b1;
      issue.op         = OpSweep;
      issue.superblock = sweep_index_q;
    end else if (!init_done_q || (victim_state == VictimDecide)) begin
      issue_valid = 1'b0;
    end else if (victim_state == VictimTake) begin
      if (!retired_busy) begin
        issue_valid         = 1'b1;
        issue_reads_retired = 1'b1;
        issue.op            = OpTake;
        issue.superblock    = victim_sb;
        issue.flag          = victim_wear;
        victim_req_ready_o  = 1'b1;
      end
    end else if (victim_state == VictimDrain) begin
      if (change_count_q != '0) begin
        issue_valid      = 1'b1;
        change_pop       = 1'b1;
        issue.op         = change_queue_q[change_head_q].increment ? OpIncrement : OpDecrement;
        issue.superblock = change_queue_q[change_head_q].superblock;
      end
    end else if (die_cpl_valid_i && !retired_busy) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      die_cpl_ready_o     = 1'b1;
      issue.op            = OpEraseCompletion;
      issue.slot          = slot_t'(die_cpl_i.ctx);
      issue.superblock    = cpl_superblock;
      issue.die           = die_cpl_i.die;
      issue.planes        = (die_cpl_i.status == FlashEraseFail) ? die_cpl_i.fail_planes : '0;
    end else if (retire_valid_i && !retired_busy) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      retire_ready_o      = 1'b1;
      issue.op            = OpRetire;
      issue.superblock    = retire_i.superblock;
      issue.die           = retire_i.die;
      issue.planes        = retire_i.planes;
    end else if (finish_ready) begin
      issue_valid      = 1'b1;
      finish_issue     = 1'b1;
      issue.op         = OpEraseFinish;
      issue.superblock = slot_head_sb;
      issue.flag       = slot_head_gc;
    end else if (sb_closed_valid_i) begin
      issue_valid       = 1'b1;
      sb_closed_ready_o = 1'b1;
      issue.op          = OpClose;
      issue.superblock  = sb_closed_i;
    end else if (grant_ok && !retired_busy) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      sb_req_ready_o      = 1'b1;
      free_pop            = 1'b1;
      issue.op            = OpGrant;
      issue.superblock    = free_head;
      issue.stream        = sb_req_stream_i;
    end else if (map_take_valid && !retired_busy) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      map_take_issue      = 1'b1;
      issue.op            = OpTakeMap;
      issue.superblock    = map_take_sb;
    end else if (erase_req_valid_i && (change_count_q == '0) && erase_credit &&
                 erase_start_ok && !retired_busy) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      erase_req_ready_o   = 1'b1;
      issue.op            = OpEraseCheck;
      issue.superblock    = erase_req_i;
    end else if (change_count_q != '0) begin
      issue_valid      = 1'b1;
      change_pop       = 1'b1;
      issue.op         = change_queue_q[change_head_q].increment ? OpIncrement : OpDecrement;
      issue.superblock = change_queue_q[change_head_q].superblock;
    end else if (tbl_req_valid_i && !retired_busy) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      tbl_req_ready_o     = 1'b1;
      issue.op            = tbl_req_i.write ? OpTableWrite : OpTableRead;
      issue.superblock    = tbl_req_i.index;
      issue.table_id      = tbl_req_i.table_id;
      issue.word          = tbl_req_i.word;
      issue.wdata         = tbl_req_i.wdata;
    end else if (format_active_q && !format_issued_q && !retired_busy &&
                 (!format_erase_q || erase_start_ok)) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      format_issue        = 1'b1;
      issue.op            = OpFormat;
      issue.superblock    = format_index_q;
      issue.flag          = format_erase_q;
    end
  end

  // Tables
  aqf_ram_2p #(
      .Depth(Superblocks),
      .Width($bits(record_t))
  ) u_record_ram (
      .clk_i    (clk_i),
      .wr_en_i  (record_we),
      .wr_addr_i(b_op_q.superblock),
      .wr_data_i(record_new),
      .rd_en_i  (issue_valid && (issue.op != OpSweep)),
      .rd_addr_i(issue.superblock),
      .rd_data_o(record_ram)
  );

  // One port is enough for the bitmap because its writers are rare. An
  // operation that reads it is held back while stage B writes it.
  aqf_ram_1p #(
      .Depth(Superblocks),
      .Width(BlocksPerSuperblock)
  ) u_retired_ram (
      .clk_i  (clk_i),
      .req_i  (retired_we || (issue_valid && issue_reads_retired)),
      .we_i   (retired_we),
      .addr_i (retired_we ? b_op_q.superblock : issue.superblock),
      .wdata_i(retired_new),
      .rdata_o(retired_old)
  );

  // Stage B registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      b_forward_q <= 1'b0;
    end else begin
      b_valid_q   <= issue_valid;
      b_forward_q <= issue_valid && record_we && (issue.superblock == b_op_q.superblock);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      b_op_q             <= issue;
      b_forward_record_q <= record_new;
    end
  end

  assign record = b_forward_q ? b_forward_record_q : record_ram;

  // Stage B: modify and write
  aqf_blkmgr_update u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .min_good_i      (cfg_i.min_good_blocks),
      .valid_i         (b_valid_q),
      .op_i            (b_op_q),
      .record_i        (record),
      .retired_i       (retired_old),
      .slot_live_i     (slot_live),
      .record_new_o    (record_new),
      .record_we_o     (record_we),
      .retired_new_o   (retired_new),
      .retired_we_o    (retired_we),
      .free_push_o     (free_push),
      .grant_load_o    (grant_load),
      .victim_load_o   (victim_load),
      .done_push_o     (done_push),
      .done_passed_o   (done_passed),
      .refused_o       (refused),
      .rsp_load_o      (rsp_load),
      .rsp_data_o      (rsp_data),
      .erase_start_o   (erase_start),
      .erase_start_gc_o(erase_start_gc),
      .completion_o    (completion)
  );

  // Free FIFO
  aqf_blkmgr_fifo u_free_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (free_flush),
      .push_i      (free_push),
      .push_data_i (b_op_q.superblock),
      .pop_i       (free_pop),
      .head_valid_o(free_head_valid),
      .head_o      (free_head),
      .count_o     (free_count)
  );

  assign free_count_o = free_count;

  // Data victims
  aqf_blkmgr_victim u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wear_threshold_i  (cfg_i.wear_threshold),
      .gc_start_i        (cfg_i.gc_start),
      .free_count_i      (free_count),
      .init_done_i       (init_done_q),
      .tree_init_done_o  (tree_init_done),
      .b_valid_i         (b_valid_q),
      .b_op_i            (b_op_q),
      .record_i          (record),
      .record_new_i      (record_new),
      .record_we_i       (record_we),
      .retired_i         (retired_old),
      .victim_load_i     (victim_load),
      .change_empty_i    (change_count_q == '0),
      .state_o           (victim_state),
      .take_superblock_o (victim_sb),
      .take_wear_o       (victim_wear),
      .take_i            (victim_req_ready_o),
      .closed_any_o      (closed_any_o),
      .erase_min_o       (erase_min_o),
      .erase_max_o       (erase_max_o),
      .victim_req_valid_i(victim_req_valid_i),
      .victim_valid_o    (victim_valid_o),
      .victim_ready_i    (victim_ready_i),
      .victim_o          (victim_o)
  );

  // Map victims, built only in /C
  aqf_blkmgr_map u_map (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (map_init_done),
      .enable_i          (init_done_q),
      .b_valid_i         (b_valid_q),
      .b_op_i            (b_op_q),
      .record_i          (record),
      .record_new_i      (record_new),
      .record_we_i       (record_we),
      .retired_i         (retired_old),
      .take_valid_o      (map_take_valid),
      .take_issue_i      (map_take_issue),
      .take_superblock_o (map_take_sb),
      .closed_count_o    (map_closed_count_o),
      .victim_req_valid_i(map_victim_req_valid_i),
      .victim_req_ready_o(map_victim_req_ready_o),
      .victim_valid_o    (map_victim_valid_o),
      .victim_ready_i    (map_victim_ready_i),
      .victim_o          (map_victim_o),
      .victim_zero_o     (map_victim_zero_o)
  );

  // Grant output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_out_valid_q <= 1'b0;
    end else if (grant_load) begin
      grant_out_valid_q <= 1'b1;
    end else if (sb_grant_ready_i) begin
      grant_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_load) begin
      grant_out_q <= '{
          stream: b_op_q.stream,
          superblock: b_op_q.superblock,
          retired: retired_old
      };
    end
  end

  assign sb_grant_valid_o = grant_out_valid_q;
  assign sb_grant_o       = grant_out_q;

  // Erases
  aqf_blkmgr_erase u_erase (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (erase_start),
      .start_gc_i         (erase_start_gc),
      .start_superblock_i (b_op_q.superblock),
      .start_good_i       (~retired_old),
      .completion_i       (completion),
      .completion_slot_i  (b_op_q.slot),
      .completion_live_o  (slot_live),
      .lookup_slot_i      (slot_t'(die_cpl_i.ctx)),
      .lookup_superblock_o(cpl_superblock),
      .finish_ready_o     (finish_ready),
      .finish_i           (finish_issue),
      .head_superblock_o  (slot_head_sb),
      .head_gc_o          (slot_head_gc),
      .count_o            (slot_count),
      .walk_active_o      (walk_active),
      .die_req_valid_o    (die_req_valid_o),
      .die_req_ready_i    (die_req_ready_i),
      .die_req_o          (die_req_o),
      .take_i             (erase_req_ready_o),
      .credit_o           (erase_credit),
      .done_push_i        (done_push),
      .done_i             ('{superblock: b_op_q.superblock, passed: done_passed}),
      .erase_done_valid_o (erase_done_valid_o),
      .erase_done_ready_i (erase_done_ready_i),
      .erase_done_o       (erase_done_o)
  );

  // Format
  assign free_flush = format_start_i && !format_active_q && init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_active_q <= 1'b0;
      format_erase_q  <= 1'b0;
      format_issued_q <= 1'b0;
      format_index_q  <= '0;
    end else if (free_flush) begin
      format_active_q <= 1'b1;
      format_erase_q  <= format_erase_i;
      format_issued_q <= 1'b0;
      format_index_q  <= '0;
    end else if (format_active_q) begin
      if (format_issue) begin
        format_index_q <= format_index_q + 1'b1;
        if (format_index_q == superblock_t'(Superblocks - 1)) begin
          format_issued_q <= 1'b1;
        end
      end
      if (format_issued_q && (slot_count == '0) && !walk_active && !b_valid_q) begin
        format_active_q <= 1'b0;
      end
    end
  end

  assign format_busy_o = format_active_q;

  // Superblocks are free or closed only after a format has ended
  logic formatted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formatted_q <= 1'b0;
    end else if (free_flush) begin
      formatted_q <= 1'b0;
    end else if (format_active_q && format_issued_q && (slot_count == '0) && !walk_active &&
                 !b_valid_q) begin
      formatted_q <= 1'b1;
    end
  end

  assign formatted_o = formatted_q;

  // Responses and pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      refused_q   <= refused;
      rsp_valid_q <= rsp_load;
      if (rsp_load) begin
        rsp_data_q <= rsp_data;
      end
    end
  end

  assign erase_refused_o = refused_q;
  assign tbl_rsp_valid_o = rsp_valid_q;
  assign tbl_rsp_o.rdata = rsp_data_q;

  // Assertions
  // Erase fails reported to the error log
  assign erase_fail_valid_o = die_cpl_valid_i && die_cpl_ready_o &&
                              (die_cpl_i.status == FlashEraseFail);
  assign erase_fail_o = '{
          superblock: cpl_superblock,
          die: die_cpl_i.die,
          planes: die_cpl_i.fail_planes
      };

  `AQF_ASSERT_HANDSHAKE(blkmgr_grant, sb_grant_valid_o, sb_grant_ready_i, sb_grant_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_init_known, init_done_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_format_known, format_busy_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_readies_known, {change_ready_o, sb_req_ready_o, sb_closed_ready_o,
                                           victim_req_ready_o, erase_req_ready_o, die_cpl_ready_o,
                                           retire_ready_o, tbl_req_ready_o}, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_valids_known, {sb_grant_valid_o, victim_valid_o, erase_done_valid_o,
                                          erase_refused_o, die_req_valid_o, tbl_rsp_valid_o},
                    clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_free_count_known, free_count_o, clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_cpl_is_erase, !die_cpl_valid_i || (die_cpl_i.cls == ClassErase), clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_change_queue_range, change_count_q <= 3'(ChangeDepth), clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_retired_port, !(retired_we && issue_valid && issue_reads_retired), clk_i,
              rst_ni)
  `AQF_ASSERT(
      blkmgr_closed_while_init,
      init_done_o || !(change_ready_o || sb_req_ready_o || sb_closed_ready_o || victim_req_ready_o || erase_req_ready_o || die_cpl_ready_o || retire_ready_o || tbl_req_ready_o),
      clk_i, rst_ni)

endmodule
