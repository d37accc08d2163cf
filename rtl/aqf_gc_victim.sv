// GC victim sequencing. The watermarks start and stop the run, a victim is
// asked for while the erase fence has room and latched when the block
// manager hands it over, and it counts as collected once its walk is over,
// its slots are empty and any map sweep it needed has finished. The erase
// target is latched with the victim and follows the GC placement count. The
// watermarks count a collected superblock as free from its collection on,
// so how long its erase waits does not change how many victims GC takes.

`include "aqf_assert.svh"

module aqf_gc_victim
  import aqf_pkg::*;
#(
    parameter int unsigned PlacedCountWidth = 32,
    parameter int unsigned FenceDepth = 2,
    localparam int unsigned FenceCountWidth = $clog2(FenceDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Watermarks
    input  superblock_count_t                     gc_start_i,
    input  superblock_count_t                     gc_stop_i,
    input  superblock_count_t                     free_count_i,
    input  logic              [FenceCountWidth:0] erasing_i,
    input  logic                                  enable_i,
    input  logic                                  hold_i,
    // Fatal map error: no new victim, no pacing and no erase of this one
    input  logic                                  stop_i,
    output logic                                  running_o,
    output logic                                  below_start_o,
    output logic                                  no_victim_o,

    // Victims
    output logic    victim_req_valid_o,
    input  logic    victim_req_ready_i,
    input  logic    victim_valid_i,
    output logic    victim_ready_o,
    // The walker and the pacing take the retired blocks and the wear flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  victim_t victim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    victim_avail_i,

    // Collection
    output logic                       latch_o,
    output logic                       walk_start_o,
    input  logic                       walk_done_i,
    input  logic                       slots_empty_i,
    input  logic                       unknown_i,
    output logic                       sweep_start_o,
    input  logic                       sweep_busy_i,
    output logic                       collecting_o,
    output logic                       data_done_o,
    output logic                       collected_o,
    input  logic                       fence_push_ready_i,
    input  logic [FenceCountWidth-1:0] fence_count_i,

    // Victim and erase target
    input  logic                               place_rsp_valid_i,
    input  logic        [PlacedCountWidth-1:0] gc_durable_i,
    input  logic        [PlacedCountWidth-1:0] gc_placed_total_i,
    output superblock_t                        victim_sb_o,
    output logic        [PlacedCountWidth-1:0] target_o
);

  typedef logic [PlacedCountWidth-1:0] placed_count_t;

  // Watermarks, ignored until the block is formatted because the free count
  // reads 0 before that. A superblock counts as free from its collection on,
  // through the erase fence and its erase. The block manager adds an erased
  // superblock to its free count a cycle before the erase answer reaches us,
  // so we take the free count and the enable a cycle late, or the superblock
  // would count twice for a cycle and could stop GC one victim early.
  localparam int unsigned FreeWidth = SuperblockCountWidth + 1;

  typedef logic [FreeWidth-1:0] free_sum_t;

  superblock_count_t free_count_q;
  logic              enable_q;
  logic              running_q;
  logic              below_start_q;
  logic              collected;
  free_sum_t         free_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= '0;
      enable_q     <= 1'b0;
    end else begin
      free_count_q <= free_count_i;
      enable_q     <= enable_i;
    end
  end

  assign free_sum = free_sum_t'(free_count_q) + free_sum_t'(fence_count_i) +
                    free_sum_t'(erasing_i) + free_sum_t'(collected);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      below_start_q <= 1'b0;
    end else begin
      below_start_q <= enable_q && (free_sum < free_sum_t'(gc_start_i));
      if (!enable_q || stop_i) begin
        running_q <= 1'b0;
      end else if (free_sum < free_sum_t'(gc_start_i)) begin
        running_q <= 1'b1;
      end else if (free_sum > free_sum_t'(gc_stop_i)) begin
        running_q <= 1'b0;
      end
    end
  end

  assign running_o     = running_q;
  assign below_start_o = below_start_q;

  // Victim request and latch
  logic          awaiting;
  logic          collecting;
  logic          latch;
  logic          data_done;
  superblock_t   victim_sb_q;
  placed_count_t target_q;

  // Map sweep of the victim
  logic          sweep_needed_q;
  logic          sweep_started_q;
  logic          sweep_start;
  logic          sweep_finished;

  assign walk_start_o = latch && (victim_i.valid != '0);
  assign sweep_finished = sweep_started_q && !sweep_busy_i;
  assign sweep_start = collecting && walk_done_i && slots_empty_i && sweep_needed_q &&
                       !sweep_started_q;
  assign data_done = collecting && walk_done_i && slots_empty_i &&
                     (!sweep_needed_q || sweep_finished);
  assign collected = data_done && fence_push_ready_i && !stop_i;

  aqf_gc_request u_request (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .want_i            (running_q && (fence_count_i < FenceCountWidth'(FenceDepth))),
      .hold_i            (hold_i || stop_i),
      .victim_req_valid_o(victim_req_valid_o),
      .victim_req_ready_i(victim_req_ready_i),
      .victim_valid_i    (victim_valid_i),
      .victim_ready_o    (victim_ready_o),
      .done_i            (collected),
      .latch_o           (latch),
      .awaiting_o        (awaiting),
      .collecting_o      (collecting)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_needed_q  <= 1'b0;
      sweep_started_q <= 1'b0;
    end else if (latch) begin
      sweep_needed_q  <= 1'b0;
      sweep_started_q <= 1'b0;
    end else begin
      if (unknown_i) begin
        sweep_needed_q <= 1'b1;
      end
      if (sweep_start) begin
        sweep_started_q <= 1'b1;
      end
    end
  end

  // GC has nothing to collect for while no victim is in hand or promised
  // and the block manager holds no closed superblock, or while a hold keeps
  // the next victim away. Pacing is then lifted, or host writes would wait
  // for credit that no GC unit can earn.
  assign no_victim_o = !collecting && (hold_i || (!awaiting && !victim_avail_i));

  // The erase target is the GC placement count seen with the last swap
  // result before collection, which counts every unit relocated out of the
  // victim. Swap results of a scrub can only move it later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_sb_q <= '0;
      target_q    <= '0;
    end else if (latch) begin
      victim_sb_q <= victim_i.superblock;
      target_q    <= gc_durable_i;
    end else if (place_rsp_valid_i) begin
      target_q <= gc_placed_total_i;
    end
  end

  assign latch_o       = latch;
  assign sweep_start_o = sweep_start;
  assign collecting_o  = collecting;
  assign data_done_o   = data_done;
  assign collected_o   = collected;
  assign victim_sb_o   = victim_sb_q;
  assign target_o      = target_q;

  `AQF_ASSERT(gc_victim_sane, latch |-> (victim_i.valid <= victim_i.units), clk_i, rst_ni)
  `AQF_ASSERT(gc_sweep_after_walk, sweep_busy_i |-> (collecting && walk_done_i && slots_empty_i),
              clk_i, rst_ni)

endmodule
