// Block manager issue. Changes from the map engine wait in a short queue as
// a decrement and an increment, and one operation a cycle is picked from the
// ports in a fixed priority for stage A of the table pipeline. Operations that
// read the retired bitmap are held while stage B writes it, and grants and
// erase starts wait for the one of their kind still in stages R and B.

`include "aqf_assert.svh"

module aqf_blkmgr_issue
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic              sweeping_i,
    input superblock_t       sweep_index_i,
    input logic              init_done_i,
    input superblock_count_t reserve_i,

    // Ports
    input  logic        change_valid_i,
    output logic        change_ready_o,
    input  map_change_t change_i,
    output logic        change_empty_o,
    input  logic        sb_req_valid_i,
    output logic        sb_req_ready_o,
    input  stream_t     sb_req_stream_i,
    input  logic        sb_closed_valid_i,
    output logic        sb_closed_ready_o,
    input  superblock_t sb_closed_i,
    output logic        victim_req_ready_o,
    input  logic        erase_req_valid_i,
    output logic        erase_req_ready_o,
    input  superblock_t erase_req_i,
    input  logic        die_cpl_valid_i,
    output logic        die_cpl_ready_o,
    // Only the erase fields of a completion are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t    die_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        retire_valid_i,
    output logic        retire_ready_o,
    input  retire_t     retire_i,
    input  logic        tbl_req_valid_i,
    output logic        tbl_req_ready_o,
    input  tbl_req_t    tbl_req_i,

    // Data victim take
    input victim_state_e victim_state_i,
    input superblock_t   victim_sb_i,
    input logic          victim_wear_i,

    // Map victim take
    input  logic        map_take_valid_i,
    input  superblock_t map_take_sb_i,
    output logic        map_take_issue_o,

    // Free FIFO and grant output
    input  logic              free_head_valid_i,
    input  superblock_t       free_head_i,
    input  superblock_count_t free_count_i,
    output logic              free_pop_o,
    input  logic              grant_out_valid_i,

    // Erase slots
    input  logic                             finish_ready_i,
    output logic                             finish_issue_o,
    input  superblock_t                      slot_head_sb_i,
    input  logic                             slot_head_gc_i,
    input  superblock_t                      cpl_superblock_i,
    input  logic        [SlotCountWidth-1:0] slot_count_i,
    input  logic                             walk_active_i,
    input  logic                             erase_credit_i,

    // Format
    input  logic        format_active_i,
    input  logic        format_erase_i,
    input  logic        format_issued_i,
    input  superblock_t format_index_i,
    output logic        format_issue_o,

    // Stages R and B
    input logic r_valid_i,
    // Only the operation and superblock are used
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t  r_op_i,
    input logic b_valid_i,
    input op_t  b_op_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage A
    output logic issue_valid_o,
    output op_t  issue_o,
    output logic issue_reads_retired_o
);

  localparam int unsigned ChangeDepth = 4;

  typedef struct packed {
    logic        increment;
    superblock_t superblock;
  } change_op_t;

  logic             issue_valid;
  op_t              issue;
  logic             issue_reads_retired;
  logic             retired_busy;
  logic             erase_start_ok;
  logic             host_stream;
  logic             grant_ok;
  logic             grant_in_flight;
  logic             start_in_flight;
  change_op_t       change_queue_q      [ChangeDepth];
  logic       [1:0] change_head_q;
  logic       [1:0] change_tail_q;
  logic       [2:0] change_count_q;
  logic             change_accept;
  logic             change_pop;
  logic             change_dec;
  logic             change_inc;
  logic             free_pop;
  logic             finish_issue;
  logic             format_issue;
  logic             map_take_issue;

  // Change queue. An erase request holds new changes off until the queue is
  // empty, because the last relocation's change must land before the check.
  // A change splits into a decrement of the old superblock
  // and an increment of the new one; space for both is kept, so a change is
  // taken every other cycle while the pipeline drains one a cycle.
  assign change_dec = entry_is_pua(change_i.old_entry);
  assign change_inc = entry_is_pua(change_i.new_entry);
  assign change_ready_o = init_done_i && (change_count_q <= 3'(ChangeDepth - 2)) &&
                          (victim_state_i == VictimIdle) && !erase_req_valid_i;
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
  assign retired_busy = b_valid_i && (b_op_i.op inside {OpSweep, OpEraseCompletion, OpRetire,
                                                        OpTableWrite});
  assign start_in_flight = (r_valid_i && (r_op_i.op inside {OpEraseCheck, OpFormat})) ||
                           (b_valid_i && (b_op_i.op inside {OpEraseCheck, OpFormat}));
  assign grant_in_flight = (r_valid_i && (r_op_i.op == OpGrant)) ||
                           (b_valid_i && (b_op_i.op == OpGrant));
  assign erase_start_ok = (slot_count_i < SlotCountWidth'(EraseSlots)) && !walk_active_i &&
                          !start_in_flight;
  assign host_stream = (sb_req_stream_i == StreamHot) || (sb_req_stream_i == StreamCold);
  assign grant_ok = sb_req_valid_i && free_head_valid_i && !grant_out_valid_i &&
                    !grant_in_flight && (!host_stream || (free_count_i > reserve_i));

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

    if (sweeping_i) begin
      issue_valid      = 1'b1;
      issue.op         = OpSweep;
      issue.superblock = sweep_index_i;
    end else if (!init_done_i || (victim_state_i == VictimDecide)) begin
      issue_valid = 1'b0;
    end else if (victim_state_i == VictimTake) begin
      if (!retired_busy) begin
        issue_valid         = 1'b1;
        issue_reads_retired = 1'b1;
        issue.op            = OpTake;
        issue.superblock    = victim_sb_i;
        issue.flag          = victim_wear_i;
        victim_req_ready_o  = 1'b1;
      end
    end else if (victim_state_i == VictimDrain) begin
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
      issue.superblock    = cpl_superblock_i;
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
    end else if (finish_ready_i) begin
      issue_valid      = 1'b1;
      finish_issue     = 1'b1;
      issue.op         = OpEraseFinish;
      issue.superblock = slot_head_sb_i;
      issue.flag       = slot_head_gc_i;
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
      issue.superblock    = free_head_i;
      issue.stream        = sb_req_stream_i;
    end else if (map_take_valid_i && !retired_busy) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      map_take_issue      = 1'b1;
      issue.op            = OpTakeMap;
      issue.superblock    = map_take_sb_i;
    end else if (erase_req_valid_i && (change_count_q == '0) && erase_credit_i &&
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
    end else if (format_active_i && !format_issued_i && !retired_busy &&
                 (!format_erase_i || erase_start_ok)) begin
      issue_valid         = 1'b1;
      issue_reads_retired = 1'b1;
      format_issue        = 1'b1;
      issue.op            = OpFormat;
      issue.superblock    = format_index_i;
      issue.flag          = format_erase_i;
    end
  end

  assign issue_valid_o         = issue_valid;
  assign issue_o               = issue;
  assign issue_reads_retired_o = issue_reads_retired;
  assign change_empty_o        = change_count_q == '0;
  assign free_pop_o            = free_pop;
  assign finish_issue_o        = finish_issue;
  assign format_issue_o        = format_issue;
  assign map_take_issue_o      = map_take_issue;

  `AQF_ASSERT(blkmgr_change_queue_range, change_count_q <= 3'(ChangeDepth), clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_one_grant_in_flight, !(grant_in_flight && sb_req_ready_o), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_issue_known, {issue_valid, issue_reads_retired}, clk_i, rst_ni)

endmodule
