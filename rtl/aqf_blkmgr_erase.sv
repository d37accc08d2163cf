// Block manager erases. An accepted erase takes one of four slots, a walker
// sends one erase per die that still has good planes, and the slot counts
// the completions still due. Slots finish in the order they started, and
// GC's answers wait in a small queue with a credit for every accepted
// request.

`include "aqf_assert.svh"

module aqf_blkmgr_erase
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Erase start from stage B
    input logic        start_i,
    input logic        start_gc_i,
    input superblock_t start_superblock_i,
    input block_mask_t start_good_i,

    // Completion applied in stage B, and the slot it names
    input  logic  completion_i,
    input  slot_t completion_slot_i,
    output logic  completion_live_o,

    // Superblock of the slot named by an incoming completion
    input  slot_t       lookup_slot_i,
    output superblock_t lookup_superblock_o,

    // Oldest slot
    output logic                             finish_ready_o,
    input  logic                             finish_i,
    output superblock_t                      head_superblock_o,
    output logic                             head_gc_o,
    output logic        [SlotCountWidth-1:0] count_o,
    output logic                             walk_active_o,

    // Erases to the die scheduler
    output logic     die_req_valid_o,
    input  logic     die_req_ready_i,
    output die_req_t die_req_o,

    // Answers to GC
    input  logic        take_i,
    output logic        credit_o,
    input  logic        done_push_i,
    input  erase_done_t done_i,
    output logic        erase_done_valid_o,
    input  logic        erase_done_ready_i,
    output erase_done_t erase_done_o
);

  localparam int unsigned DoneDepth = 2;
  localparam int unsigned DoneCountWidth = $clog2(DoneDepth + 1);

  // Erase slots, oldest first
  logic                             slot_valid_q  [EraseSlots];
  superblock_t                      slot_sb_q     [EraseSlots];
  logic                             slot_gc_q     [EraseSlots];
  die_count_t                       slot_pending_q[EraseSlots];
  logic                             slot_walked_q [EraseSlots];
  slot_t                            slot_head_q;
  slot_t                            slot_tail_q;
  logic        [SlotCountWidth-1:0] slot_count_q;

  // Die walker
  logic                             walk_active_q;
  slot_t                            walk_slot_q;
  superblock_t                      walk_sb_q;
  block_mask_t                      walk_good_q;
  die_t                             walk_die_q;
  plane_mask_t                      walk_planes;
  logic                             walk_step;
  logic                             walk_send;

  logic                             erase_start;
  logic                             completion;
  logic                             finish_issue;

  assign erase_start = start_i;
  assign completion = completion_i;
  assign finish_issue = finish_i;

  assign finish_ready_o = slot_valid_q[slot_head_q] && slot_walked_q[slot_head_q] &&
                          (slot_pending_q[slot_head_q] == '0);
  assign head_superblock_o = slot_sb_q[slot_head_q];
  assign head_gc_o = slot_gc_q[slot_head_q];
  assign count_o = slot_count_q;
  assign walk_active_o = walk_active_q;
  assign completion_live_o = slot_valid_q[completion_slot_i];
  assign lookup_superblock_o = slot_sb_q[lookup_slot_i];

  // Erase slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_head_q  <= '0;
      slot_tail_q  <= '0;
      slot_count_q <= '0;
      for (int slot = 0; slot < EraseSlots; slot++) begin
        slot_valid_q[slot]   <= 1'b0;
        slot_sb_q[slot]      <= '0;
        slot_gc_q[slot]      <= 1'b0;
        slot_pending_q[slot] <= '0;
        slot_walked_q[slot]  <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < EraseSlots; slot++) begin
        slot_pending_q[slot] <= slot_pending_q[slot] +
            die_count_t'(walk_send && die_req_ready_i && (walk_slot_q == slot_t'(slot))) -
            die_count_t'(completion && (completion_slot_i == slot_t'(slot)));
      end
      if (walk_step && (walk_die_q == die_t'(Dies - 1))) begin
        slot_walked_q[walk_slot_q] <= 1'b1;
      end
      if (erase_start) begin
        slot_valid_q[slot_tail_q]   <= 1'b1;
        slot_sb_q[slot_tail_q]      <= start_superblock_i;
        slot_gc_q[slot_tail_q]      <= start_gc_i;
        slot_pending_q[slot_tail_q] <= '0;
        slot_walked_q[slot_tail_q]  <= 1'b0;
        slot_tail_q                 <= slot_tail_q + 1'b1;
      end
      if (finish_issue) begin
        slot_valid_q[slot_head_q] <= 1'b0;
        slot_head_q               <= slot_head_q + 1'b1;
      end
      slot_count_q <= slot_count_q + SlotCountWidth'(erase_start) - SlotCountWidth'(finish_issue);
    end
  end

  // Die walker, one erase request per die that still has good planes
  assign walk_planes = walk_good_q[walk_die_q*Planes+:Planes];
  assign walk_send   = walk_active_q && (walk_planes != '0);
  assign walk_step   = walk_active_q && (!walk_send || die_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_slot_q   <= '0;
      walk_sb_q     <= '0;
      walk_good_q   <= '0;
      walk_die_q    <= '0;
    end else if (erase_start) begin
      walk_active_q <= 1'b1;
      walk_slot_q   <= slot_tail_q;
      walk_sb_q     <= start_superblock_i;
      walk_good_q   <= start_good_i;
      walk_die_q    <= '0;
    end else if (walk_step) begin
      walk_die_q <= walk_die_q + 1'b1;
      if (walk_die_q == die_t'(Dies - 1)) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  assign die_req_valid_o = walk_send;

  always_comb begin
    die_req_o        = '0;
    die_req_o.cls    = ClassErase;
    die_req_o.die    = walk_die_q;
    die_req_o.planes = walk_planes;
    die_req_o.block  = walk_sb_q;
    die_req_o.ctx    = die_ctx_t'(walk_slot_q);
  end

  // Erase done queue, with a credit for every accepted request
  logic                      done_in_ready;
  logic                      done_pop;
  logic [DoneCountWidth-1:0] done_credit_q;

  aqf_fifo #(
      .T    (erase_done_t),
      .Depth(DoneDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_push_i),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_i),
      .out_valid_o(erase_done_valid_o),
      .out_ready_i(erase_done_ready_i),
      .out_data_o (erase_done_o),
      // Credits bound the queue, so its count is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign done_pop = erase_done_valid_o && erase_done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_credit_q <= DoneCountWidth'(DoneDepth);
    end else begin
      done_credit_q <= done_credit_q - DoneCountWidth'(take_i) + DoneCountWidth'(done_pop);
    end
  end

  assign credit_o = done_credit_q != '0;

  `AQF_ASSERT_HANDSHAKE(blkmgr_erase_done, erase_done_valid_o, erase_done_ready_i, erase_done_o,
                        clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(blkmgr_die_req, die_req_valid_o, die_req_ready_i, die_req_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(blkmgr_done_overflow, done_push_i, !done_in_ready, clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_slot_range, slot_count_q <= SlotCountWidth'(EraseSlots), clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_start_room, erase_start |-> (slot_count_q < SlotCountWidth'(EraseSlots)),
              clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_take_credit, take_i |-> credit_o, clk_i, rst_ni)
  `AQF_ASSERT_INIT(blkmgr_slot_width, EraseSlots == (1 << SlotWidth))

endmodule
