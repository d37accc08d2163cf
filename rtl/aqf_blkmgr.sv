// Block manager: per-superblock valid count, erase count, good-block count
// and state in one record table, the retired bitmap, the free FIFO and the
// victim min-trees. Every table change goes through one three-stage pipeline
// (issue, RAM read, then modify and write) that takes one operation a cycle,
// with the writes still in flight forwarded to later reads. Erases are walked
// out die by die and finish in the order they started, so format pushes
// ascending numbers.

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
    // GC frees no superblock after a fatal AXI error, so the reserve is
    // opened to the host streams from then on
    input  logic              fatal_i,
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

  // Pipeline signals
  logic                                   issue_valid;
  op_t                                    issue;
  logic                                   issue_reads_retired;
  logic                                   r_valid;
  op_t                                    r_op;
  logic                                   b_valid;
  op_t                                    b_op;
  record_t                                record;
  record_t                                record_new;
  logic                                   record_we;
  block_mask_t                            retired_old;
  block_mask_t                            retired_new;
  logic                                   retired_we;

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
  logic                                   change_empty;

  // Free FIFO
  logic                                   free_pop;
  logic                                   free_head_valid;
  superblock_t                            free_head;
  superblock_count_t                      free_count;
  logic                                   free_flush;

  // Erase slots
  logic                                   finish_ready;
  logic                                   finish_issue;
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

  // Issue
  aqf_blkmgr_issue u_issue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sweeping_i           (sweeping_q),
      .sweep_index_i        (sweep_index_q),
      .init_done_i          (init_done_q),
      .reserve_i            (fatal_i ? '0 : cfg_i.reserve),
      .change_valid_i       (change_valid_i),
      .change_ready_o       (change_ready_o),
      .change_i             (change_i),
      .change_empty_o       (change_empty),
      .sb_req_valid_i       (sb_req_valid_i),
      .sb_req_ready_o       (sb_req_ready_o),
      .sb_req_stream_i      (sb_req_stream_i),
      .sb_closed_valid_i    (sb_closed_valid_i),
      .sb_closed_ready_o    (sb_closed_ready_o),
      .sb_closed_i          (sb_closed_i),
      .victim_req_ready_o   (victim_req_ready_o),
      .erase_req_valid_i    (erase_req_valid_i),
      .erase_req_ready_o    (erase_req_ready_o),
      .erase_req_i          (erase_req_i),
      .die_cpl_valid_i      (die_cpl_valid_i),
      .die_cpl_ready_o      (die_cpl_ready_o),
      .die_cpl_i            (die_cpl_i),
      .retire_valid_i       (retire_valid_i),
      .retire_ready_o       (retire_ready_o),
      .retire_i             (retire_i),
      .tbl_req_valid_i      (tbl_req_valid_i),
      .tbl_req_ready_o      (tbl_req_ready_o),
      .tbl_req_i            (tbl_req_i),
      .victim_state_i       (victim_state),
      .victim_sb_i          (victim_sb),
      .victim_wear_i        (victim_wear),
      .map_take_valid_i     (map_take_valid),
      .map_take_sb_i        (map_take_sb),
      .map_take_issue_o     (map_take_issue),
      .free_head_valid_i    (free_head_valid),
      .free_head_i          (free_head),
      .free_count_i         (free_count),
      .free_pop_o           (free_pop),
      .grant_out_valid_i    (grant_out_valid_q),
      .finish_ready_i       (finish_ready),
      .finish_issue_o       (finish_issue),
      .slot_head_sb_i       (slot_head_sb),
      .slot_head_gc_i       (slot_head_gc),
      .cpl_superblock_i     (cpl_superblock),
      .slot_count_i         (slot_count),
      .walk_active_i        (walk_active),
      .erase_credit_i       (erase_credit),
      .format_active_i      (format_active_q),
      .format_erase_i       (format_erase_q),
      .format_issued_i      (format_issued_q),
      .format_index_i       (format_index_q),
      .format_issue_o       (format_issue),
      .r_valid_i            (r_valid),
      .r_op_i               (r_op),
      .b_valid_i            (b_valid),
      .b_op_i               (b_op),
      .issue_valid_o        (issue_valid),
      .issue_o              (issue),
      .issue_reads_retired_o(issue_reads_retired)
  );

  // Tables
  aqf_blkmgr_pipe u_pipe (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .issue_valid_i        (issue_valid),
      .issue_i              (issue),
      .issue_reads_retired_i(issue_reads_retired),
      .r_valid_o            (r_valid),
      .r_op_o               (r_op),
      .b_valid_o            (b_valid),
      .b_op_o               (b_op),
      .record_o             (record),
      .retired_o            (retired_old),
      .record_we_i          (record_we),
      .record_new_i         (record_new),
      .retired_we_i         (retired_we),
      .retired_new_i        (retired_new)
  );

  // Stage B: modify and write
  aqf_blkmgr_update u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .min_good_i      (cfg_i.min_good_blocks),
      .valid_i         (b_valid),
      .op_i            (b_op),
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
      .push_data_i (b_op.superblock),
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
      .reserve_i         (cfg_i.reserve),
      .free_count_i      (free_count),
      .init_done_i       (init_done_q),
      .tree_init_done_o  (tree_init_done),
      .r_valid_i         (r_valid),
      .r_op_i            (r_op.op),
      .b_valid_i         (b_valid),
      .b_op_i            (b_op),
      .record_i          (record),
      .record_new_i      (record_new),
      .record_we_i       (record_we),
      .retired_i         (retired_old),
      .victim_load_i     (victim_load),
      .change_empty_i    (change_empty),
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
      .b_valid_i         (b_valid),
      .b_op_i            (b_op),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_out_q <= '0;
    end else if (grant_load) begin
      grant_out_q <= '{stream: b_op.stream, superblock: b_op.superblock, retired: retired_old};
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
      .start_superblock_i (b_op.superblock),
      .start_good_i       (~retired_old),
      .completion_i       (completion),
      .completion_slot_i  (b_op.slot),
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
      .done_i             ('{superblock: b_op.superblock, passed: done_passed}),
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
      if (format_issued_q && (slot_count == '0) && !walk_active && !r_valid && !b_valid) begin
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
                 !r_valid && !b_valid) begin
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
  `AQF_ASSERT(
      blkmgr_closed_while_init,
      init_done_o || !(change_ready_o || sb_req_ready_o || sb_closed_ready_o || victim_req_ready_o || erase_req_ready_o || die_cpl_ready_o || retire_ready_o || tbl_req_ready_o),
      clk_i, rst_ni)

endmodule
