// Map superblocks of variant /C. They sit in their own states (SbMapOpen,
// SbMapClosed), so the data tree and the data closed count never see them,
// and a second min-tree keeps the fewest-valid closed map superblock. A map
// victim is taken from that root through the stage A pipeline and checked
// against its record in stage B. The count of the victim taken last is
// followed from stage B, so GC learns when its last translation page moved.

`include "aqf_assert.svh"

module aqf_blkmgr_map
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    // Inputs are unused in /D, and only some record and operation fields
    // in /C
    /* verilator lint_off UNUSEDSIGNAL */
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    output logic init_done_o,
    input  logic enable_i,

    // Stage B of the table pipeline
    input logic        b_valid_i,
    input op_t         b_op_i,
    input record_t     record_i,
    input record_t     record_new_i,
    input logic        record_we_i,
    input block_mask_t retired_i,

    // Take of the victim through stage A
    output logic        take_valid_o,
    input  logic        take_issue_i,
    output superblock_t take_superblock_o,

    output superblock_count_t closed_count_o,

    // Victims to GC
    input  logic    victim_req_valid_i,
    output logic    victim_req_ready_o,
    output logic    victim_valid_o,
    input  logic    victim_ready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output victim_t victim_o,
    output logic    victim_zero_o
);

  // In /D nothing is built and the ports are tied off
  if (VariantC) begin : g_map
    localparam int unsigned SettleLimit = 32;
    localparam int unsigned SettleWidth = $clog2(SettleLimit + 1);

    typedef enum logic [1:0] {
      PickIdle,
      PickSettle,
      PickTake,
      PickCheck
    } pick_state_e;

    logic                                stage_b;
    logic                                leaf_valid_q;
    superblock_t                         leaf_sb_q;
    logic                                leaf_closed_q;
    valid_count_t                        leaf_valid_count_q;
    erase_count_t                        leaf_erase_q;
    superblock_count_t                   closed_count_q;
    logic                                tree_ready;
    logic                                tree_idle;
    logic                                tree_any;
    superblock_t                         tree_sb;
    pick_state_e                         state_q;
    superblock_t                         pick_sb_q;
    logic                                take_here;
    logic                                taken;
    logic                                out_valid;
    logic                                follow_q;
    logic              [SettleWidth-1:0] settle_q;
    superblock_t                         follow_sb_q;
    valid_count_t                        follow_valid_q;

    assign stage_b = b_valid_i && record_we_i && (b_op_i.op != OpSweep);

    // Leaf updates and the closed count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        leaf_valid_q   <= 1'b0;
        closed_count_q <= '0;
      end else begin
        leaf_valid_q <= stage_b &&
                        ((record_i.state == SbMapClosed) || (record_new_i.state == SbMapClosed));
        if (stage_b) begin
          closed_count_q <= closed_count_q +
                            superblock_count_t'(record_new_i.state == SbMapClosed) -
                            superblock_count_t'(record_i.state == SbMapClosed);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (b_valid_i) begin
        leaf_sb_q          <= b_op_i.superblock;
        leaf_closed_q      <= (record_new_i.state == SbMapClosed);
        leaf_valid_count_q <= record_new_i.valid;
        leaf_erase_q       <= record_new_i.erase;
      end
    end

    assign closed_count_o = closed_count_q;

    aqf_mintree #(
        .CarryGood(1'b0)
    ) u_tree (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .init_done_o           (init_done_o),
        .upd_valid_i           (leaf_valid_q),
        .upd_ready_o           (tree_ready),
        .upd_superblock_i      (leaf_sb_q),
        .upd_closed_i          (leaf_closed_q),
        .upd_valid_count_i     (leaf_valid_count_q),
        .upd_erase_i           (leaf_erase_q),
        .upd_good_i            ('0),
        .idle_o                (tree_idle),
        .root_any_o            (tree_any),
        .root_superblock_o     (tree_sb),
        /* verilator lint_off PINCONNECTEMPTY */
        // The key is read from the record, and map victims have no wear rule
        .root_valid_o          (),
        .root_erase_o          (),
        .root_good_o           (),
        .erase_min_superblock_o(),
        .erase_min_o           (),
        .erase_max_o           ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // Victim pick. The root is read once the tree has taken every leaf update
    // sent so far, or after SettleLimit cycles, so that a steady stream of
    // map changes cannot hold the pick off. A stale root costs only the
    // greedy choice, because stage B checks the state.
    assign take_here = b_valid_i && (b_op_i.op == OpTakeMap);
    assign taken     = take_here && (record_i.state == SbMapClosed);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q   <= PickIdle;
        pick_sb_q <= '0;
        settle_q  <= '0;
      end else begin
        unique case (state_q)
          PickIdle: begin
            settle_q <= '0;
            if (enable_i && victim_req_valid_i && (closed_count_q != '0) && !out_valid) begin
              state_q <= PickSettle;
            end
          end
          PickSettle: begin
            settle_q <= settle_q + 1'b1;
            if ((!leaf_valid_q && tree_idle) || (settle_q == SettleWidth'(SettleLimit))) begin
              pick_sb_q <= tree_sb;
              state_q   <= tree_any ? PickTake : PickIdle;
            end
          end
          PickTake: begin
            if (take_issue_i) begin
              state_q <= PickCheck;
            end
          end
          PickCheck: begin
            if (take_here) begin
              state_q <= PickIdle;
            end
          end
          default: state_q <= PickIdle;
        endcase
      end
    end

    assign take_valid_o       = (state_q == PickTake);
    assign take_superblock_o  = pick_sb_q;
    assign victim_req_ready_o = taken;

    aqf_blkmgr_victim_out u_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .load_i      (taken),
        .superblock_i(b_op_i.superblock),
        .record_i    (record_i),
        .retired_i   (retired_i),
        .wear_i      (1'b0),
        .pair_valid_i('0),
        .pair_good_i ('0),
        .valid_o     (out_valid),
        .ready_i     (victim_ready_i),
        .victim_o    (victim_o)
    );

    assign victim_valid_o = out_valid;

    // Valid count of the last map victim. Nothing is
    // written into a victim, so once it reads zero it stays there.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        follow_q       <= 1'b0;
        follow_sb_q    <= '0;
        follow_valid_q <= '0;
      end else if (taken) begin
        follow_q       <= 1'b1;
        follow_sb_q    <= b_op_i.superblock;
        follow_valid_q <= record_i.valid;
      end else if (stage_b && (b_op_i.superblock == follow_sb_q)) begin
        follow_valid_q <= record_new_i.valid;
      end
    end

    assign victim_zero_o = follow_q && (follow_valid_q == '0);

    `AQF_ASSERT(blkmgr_map_tree_takes_update, !leaf_valid_q || tree_ready, clk_i, rst_ni)
    `AQF_ASSERT(blkmgr_map_closed_range, closed_count_q <= superblock_count_t'(Superblocks), clk_i,
                rst_ni)
    `AQF_ASSERT(blkmgr_map_victim_no_increment,
                (follow_q && stage_b && (b_op_i.superblock == follow_sb_q) &&
                 (record_i.state == SbVictim)) |-> (record_new_i.valid <= record_i.valid),
                clk_i, rst_ni)
    `AQF_ASSERT_KNOWN(blkmgr_map_valids_known, {take_valid_o, victim_valid_o, victim_req_ready_o},
                      clk_i, rst_ni)

  end else begin : g_none
    assign init_done_o        = 1'b1;
    assign take_valid_o       = 1'b0;
    assign take_superblock_o  = '0;
    assign closed_count_o     = '0;
    assign victim_req_ready_o = 1'b0;
    assign victim_valid_o     = 1'b0;
    assign victim_o           = '0;
    assign victim_zero_o      = 1'b0;
  end

endmodule
