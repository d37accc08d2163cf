// Data victims. Stage B sends a leaf update to the min-tree whenever a closed
// record changes, and the closed count follows the same records. A victim
// request stops the change stream in the block manager, waits until the
// pipeline and the tree have drained, and then takes the greedy root, or the
// lowest erase count when the erase spread is over the threshold, the last
// data victim was not a wear victim and the free count is at least one
// superblock per stream above the reserve. A wear victim carries the greedy
// root's valid count and good data units for GC's pacing.

`include "aqf_assert.svh"

module aqf_blkmgr_victim
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  erase_count_t      wear_threshold_i,
    input  superblock_count_t reserve_i,
    input  superblock_count_t free_count_i,
    input  logic              init_done_i,
    output logic              tree_init_done_o,

    // Stages R and B of the table pipeline
    input logic        r_valid_i,
    input op_e         r_op_i,
    input logic        b_valid_i,
    // Only the operation, superblock and flag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t         b_op_i,
    input record_t     record_i,
    input record_t     record_new_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        record_we_i,
    input block_mask_t retired_i,
    input logic        victim_load_i,
    input logic        change_empty_i,

    // Take through stage A
    output victim_state_e state_o,
    output superblock_t   take_superblock_o,
    output logic          take_wear_o,
    input  logic          take_i,

    output logic         closed_any_o,
    output erase_count_t erase_min_o,
    output erase_count_t erase_max_o,

    input  logic    victim_req_valid_i,
    output logic    victim_valid_o,
    input  logic    victim_ready_i,
    output victim_t victim_o
);

  victim_state_e     victim_state_q;
  superblock_t       victim_sb_q;
  logic              victim_wear_q;
  logic              victim_out_valid;
  logic              tree_idle;
  logic              tree_ready;
  logic              tree_any;
  superblock_t       tree_sb;
  superblock_t       tree_min_sb;
  erase_count_t      tree_min;
  erase_count_t      tree_max;
  valid_count_t      tree_valid;
  good_t             tree_good;
  logic              wear_room;
  logic              wear_pick;
  valid_count_t      victim_pair_valid_q;
  good_t             victim_pair_good_q;
  logic              take_in_flight;
  superblock_count_t closed_count_q;
  logic              leaf_valid_q;
  superblock_t       leaf_sb_q;
  logic              leaf_closed_q;
  valid_count_t      leaf_valid_count_q;
  erase_count_t      leaf_erase_q;
  good_t             leaf_good_q;

  // Leaf updates for the tree, whenever a closed record changes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q   <= 1'b0;
      closed_count_q <= '0;
    end else begin
      leaf_valid_q <= b_valid_i && record_we_i && (b_op_i.op != OpSweep) &&
                      ((record_i.state == SbClosed) || (record_new_i.state == SbClosed));
      if (b_valid_i && record_we_i && (b_op_i.op != OpSweep)) begin
        closed_count_q <= closed_count_q +
                          superblock_count_t'(record_new_i.state == SbClosed) -
                          superblock_count_t'(record_i.state == SbClosed);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      leaf_sb_q          <= b_op_i.superblock;
      leaf_closed_q      <= (record_new_i.state == SbClosed);
      leaf_valid_count_q <= record_new_i.valid;
      leaf_erase_q       <= record_new_i.erase;
      leaf_good_q        <= record_new_i.good;
    end
  end

  aqf_mintree u_tree (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .init_done_o           (tree_init_done_o),
      .upd_valid_i           (leaf_valid_q),
      .upd_ready_o           (tree_ready),
      .upd_superblock_i      (leaf_sb_q),
      .upd_closed_i          (leaf_closed_q),
      .upd_valid_count_i     (leaf_valid_count_q),
      .upd_erase_i           (leaf_erase_q),
      .upd_good_i            (leaf_good_q),
      .idle_o                (tree_idle),
      .root_any_o            (tree_any),
      .root_superblock_o     (tree_sb),
      .root_valid_o          (tree_valid),
      .root_good_o           (tree_good),
      // The victim's erase count is read from its own record instead
      /* verilator lint_off PINCONNECTEMPTY */
      .root_erase_o          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .erase_min_superblock_o(tree_min_sb),
      .erase_min_o           (tree_min),
      .erase_max_o           (tree_max)
  );

  assign erase_min_o = tree_any ? tree_min : '0;
  assign erase_max_o = tree_any ? tree_max : '0;

  // A take in stages R or B has not loaded the output yet
  assign take_in_flight = (r_valid_i && (r_op_i == OpTake)) || (b_valid_i && (b_op_i.op == OpTake));

  // Victim selection. Issue stops and the change queue empties before the
  // root is read, so the victim reflects every change taken before it.
  // The wear bit only changes on a decision, so it holds the last data victim.
  // A coldest superblock that is also the greedy root goes as a greedy victim.
  // Every stream can open a superblock while a wear victim is collected, so
  // one is taken only with that many free superblocks above the reserve.
  assign wear_room = {1'b0, free_count_i} >=
                     ({1'b0, reserve_i} + (SuperblockCountWidth + 1)'(Streams));
  assign wear_pick = ((tree_max - tree_min) > wear_threshold_i) && !victim_wear_q && wear_room &&
                     (tree_min_sb != tree_sb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_state_q      <= VictimIdle;
      victim_sb_q         <= '0;
      victim_wear_q       <= 1'b0;
      victim_pair_valid_q <= '0;
      victim_pair_good_q  <= '0;
    end else begin
      case (victim_state_q)
        VictimIdle: begin
          if (init_done_i && victim_req_valid_i && (closed_count_q != '0) &&
              !victim_out_valid && !take_in_flight) begin
            victim_state_q <= VictimDrain;
          end
        end
        VictimDrain: begin
          if (change_empty_i && !r_valid_i && !b_valid_i && !leaf_valid_q && tree_idle) begin
            victim_state_q <= VictimDecide;
          end
        end
        VictimDecide: begin
          if (tree_any) begin
            victim_sb_q         <= wear_pick ? tree_min_sb : tree_sb;
            victim_wear_q       <= wear_pick;
            victim_pair_valid_q <= wear_pick ? tree_valid : '0;
            victim_pair_good_q  <= wear_pick ? tree_good : '0;
          end
          victim_state_q <= tree_any ? VictimTake : VictimIdle;
        end
        default: begin
          if (take_i) begin
            victim_state_q <= VictimIdle;
          end
        end
      endcase
    end
  end

  aqf_blkmgr_victim_out u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (victim_load_i),
      .superblock_i(b_op_i.superblock),
      .record_i    (record_i),
      .retired_i   (retired_i),
      .wear_i      (b_op_i.flag),
      .pair_valid_i(victim_pair_valid_q),
      .pair_good_i (victim_pair_good_q),
      .valid_o     (victim_out_valid),
      .ready_i     (victim_ready_i),
      .victim_o    (victim_o)
  );

  assign victim_valid_o    = victim_out_valid;

  assign state_o           = victim_state_q;
  assign take_superblock_o = victim_sb_q;
  assign take_wear_o       = victim_wear_q;
  assign closed_any_o      = closed_count_q != '0;

  `AQF_ASSERT(blkmgr_closed_count_range, closed_count_q <= superblock_count_t'(Superblocks), clk_i,
              rst_ni)
  `AQF_ASSERT(blkmgr_tree_takes_update, !leaf_valid_q || tree_ready, clk_i, rst_ni)
  `AQF_ASSERT(
      blkmgr_pair_only_wear,
      !victim_out_valid || victim_o.wear || ((victim_o.pair_valid == '0) && (victim_o.pair_units == '0)),
      clk_i, rst_ni)

endmodule
