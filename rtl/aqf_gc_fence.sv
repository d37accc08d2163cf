// GC erase fence. A collected victim waits here for three things in turn:
// the read fence (flip the epoch, then wait for the old one to drain), the
// durability count of relocated units, and the block manager taking the
// erase. Victims are erased in the order they were collected.

`include "aqf_assert.svh"

module aqf_gc_fence
  import aqf_pkg::*;
#(
    parameter int unsigned PlacedCountWidth = 32,
    parameter int unsigned Depth = 2,
    localparam int unsigned QueueCountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Collected victims
    input  logic                               push_valid_i,
    output logic                               push_ready_o,
    input  superblock_t                        push_superblock_i,
    input  logic        [PlacedCountWidth-1:0] push_target_i,
    output logic        [ QueueCountWidth-1:0] count_o,

    output logic read_fence_flip_o,
    input  logic read_fence_drained_i,

    input logic [PlacedCountWidth-1:0] gc_durable_i,

    output logic        erase_req_valid_o,
    input  logic        erase_req_ready_i,
    output superblock_t erase_req_o
);

  typedef logic [PlacedCountWidth-1:0] placed_count_t;

  typedef struct packed {
    superblock_t   superblock;
    placed_count_t target;
  } waiting_t;

  typedef enum logic [2:0] {
    FenceIdle,
    FenceFlip,
    FenceSettle,
    FenceDrain,
    FenceDurable,
    FenceErase
  } fence_state_e;

  fence_state_e  state_q;
  logic          head_valid;
  logic          head_pop;
  waiting_t      head;
  placed_count_t ahead;
  logic          durable;

  aqf_fifo #(
      .T    (waiting_t),
      .Depth(Depth)
  ) u_waiting (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid_i),
      .in_ready_o (push_ready_o),
      .in_data_i  ('{superblock: push_superblock_i, target: push_target_i}),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (count_o)
  );

  // Counts wrap, so compare by the sign of the difference
  assign ahead = gc_durable_i - head.target;
  assign durable = !ahead[PlacedCountWidth-1];

  assign head_pop = (state_q == FenceErase) && erase_req_ready_i;

  // The drained flag answers for the new epoch from the cycle after the
  // flip, so one settle cycle sits between them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FenceIdle;
    end else begin
      unique case (state_q)
        FenceIdle:    if (head_valid) state_q <= FenceFlip;
        FenceFlip:    state_q <= FenceSettle;
        FenceSettle:  state_q <= FenceDrain;
        FenceDrain:   if (read_fence_drained_i) state_q <= FenceDurable;
        FenceDurable: if (durable) state_q <= FenceErase;
        FenceErase:   if (erase_req_ready_i) state_q <= FenceIdle;
        default:      state_q <= FenceIdle;
      endcase
    end
  end

  assign read_fence_flip_o = (state_q == FenceFlip);
  assign erase_req_valid_o = (state_q == FenceErase);
  assign erase_req_o       = head.superblock;

  `AQF_ASSERT(gc_fence_erase_durable, erase_req_valid_o |-> durable, clk_i, rst_ni)
  `AQF_ASSERT(gc_fence_head, (state_q != FenceIdle) |-> head_valid, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_fence_erase, erase_req_valid_o, erase_req_ready_i, erase_req_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_KNOWN(gc_fence_valids_known, {read_fence_flip_o, erase_req_valid_o}, clk_i, rst_ni)

endmodule
