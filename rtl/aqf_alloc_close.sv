// Superblock close of the write allocator. Each stream keeps two superblocks
// in close tracking, counted by program, and a finished superblock closes
// once all its programs have passed. A finished superblock whose only open
// programs are failed or held by a takeover moves to a small wait table, so
// its stream can take a new superblock while those programs wait for a
// re-issue that may itself need that new superblock.

`include "aqf_assert.svh"

module aqf_alloc_close
  import aqf_pkg::*;
#(
    parameter int unsigned ProgramWidth = 8,
    parameter int unsigned WaitSlots = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Programs started, stopped by a fail or a takeover, and finished
    input logic        alloc_valid_i,
    input stream_t     alloc_stream_i,
    input logic        alloc_gen_i,
    input logic        stuck_valid_i,
    input stream_t     stuck_stream_i,
    input logic        stuck_gen_i,
    input logic        passed_valid_i,
    input stream_t     passed_stream_i,
    input logic        passed_gen_i,
    input superblock_t passed_superblock_i,
    input logic        passed_stuck_i,

    // Superblock fully placed
    input logic        done_valid_i,
    input stream_t     done_stream_i,
    input logic        done_gen_i,
    input superblock_t done_superblock_i,

    // Each stream's current generation, and whether the other one is taken
    input  logic [Streams-1:0] gen_i,
    output logic [Streams-1:0] close_busy_o,

    output logic        sb_closed_valid_o,
    input  logic        sb_closed_ready_i,
    output superblock_t sb_closed_o
);

  localparam int unsigned WaitWidth = index_width(WaitSlots);

  typedef logic [ProgramWidth-1:0] count_t;
  typedef logic [WaitWidth-1:0] wait_index_t;

  // Close tracking of each stream and generation
  count_t                      open_q         [  Streams] [2];
  count_t                      stuck_q        [  Streams] [2];
  logic                        finished_q     [  Streams] [2];
  superblock_t                 sb_q           [  Streams] [2];

  // Wait table: superblocks with failed or held programs only
  logic        [WaitSlots-1:0] wait_valid_q;
  superblock_t                 wait_sb_q      [WaitSlots];
  count_t                      wait_open_q    [WaitSlots];

  logic                        closed_valid_q;
  superblock_t                 closed_q;

  // A pass of a failed or held program counts for its superblock's wait
  // entry when it has one
  logic        [WaitSlots-1:0] wait_hit;
  logic                        passed_wait;

  always_comb begin
    for (int unsigned w = 0; w < WaitSlots; w++) begin
      wait_hit[w] = passed_valid_i && passed_stuck_i && wait_valid_q[w] &&
                    (wait_sb_q[w] == passed_superblock_i);
    end
  end
  assign passed_wait = (wait_hit != '0);

  // Move: a finished superblock whose open programs are all stopped, and no
  // count of it changes in this cycle
  logic        move;
  stream_t     move_stream;
  logic        move_gen;
  logic        wait_free;
  wait_index_t wait_entry;

  always_comb begin
    wait_free  = 1'b0;
    wait_entry = '0;
    for (int w = WaitSlots - 1; w >= 0; w--) begin
      if (!wait_valid_q[w]) begin
        wait_free  = 1'b1;
        wait_entry = wait_index_t'(w);
      end
    end
    move        = 1'b0;
    move_stream = '0;
    move_gen    = 1'b0;
    for (int s = Streams - 1; s >= 0; s--) begin
      for (int g = 1; g >= 0; g--) begin
        if (finished_q[s][g] && (open_q[s][g] != '0) && (open_q[s][g] == stuck_q[s][g]) &&
            !(stuck_valid_i && (stuck_stream_i == stream_t'(s)) && (stuck_gen_i == g[0])) &&
            !(passed_valid_i && !passed_wait && (passed_stream_i == stream_t'(s)) &&
              (passed_gen_i == g[0]))) begin
          move        = 1'b1;
          move_stream = stream_t'(s);
          move_gen    = g[0];
        end
      end
    end
    move = move && wait_free;
  end

  // Close pick: tracked superblocks first, then the wait table
  logic        close_pick;
  logic        close_from_wait;
  stream_t     close_stream;
  logic        close_gen;
  wait_index_t close_entry;

  always_comb begin
    close_pick      = 1'b0;
    close_from_wait = 1'b0;
    close_stream    = '0;
    close_gen       = 1'b0;
    close_entry     = '0;
    for (int w = WaitSlots - 1; w >= 0; w--) begin
      if (wait_valid_q[w] && (wait_open_q[w] == '0)) begin
        close_pick      = 1'b1;
        close_from_wait = 1'b1;
        close_entry     = wait_index_t'(w);
      end
    end
    for (int s = Streams - 1; s >= 0; s--) begin
      for (int g = 1; g >= 0; g--) begin
        if (finished_q[s][g] && (open_q[s][g] == '0)) begin
          close_pick      = 1'b1;
          close_from_wait = 1'b0;
          close_stream    = stream_t'(s);
          close_gen       = g[0];
        end
      end
    end
    close_pick = close_pick && (!closed_valid_q || sb_closed_ready_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        for (int unsigned g = 0; g < 2; g++) begin
          open_q[s][g]     <= '0;
          stuck_q[s][g]    <= '0;
          finished_q[s][g] <= 1'b0;
          sb_q[s][g]       <= '0;
        end
      end
      wait_valid_q <= '0;
      for (int unsigned w = 0; w < WaitSlots; w++) begin
        wait_sb_q[w]   <= '0;
        wait_open_q[w] <= '0;
      end
      closed_valid_q <= 1'b0;
      closed_q       <= '0;
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        for (int unsigned g = 0; g < 2; g++) begin
          logic here;
          here = passed_valid_i && !passed_wait && (passed_stream_i == stream_t'(s)) &&
                 (passed_gen_i == g[0]);
          open_q[s][g] <= open_q[s][g] +
              count_t'(alloc_valid_i && (alloc_stream_i == stream_t'(s)) &&
                       (alloc_gen_i == g[0])) - count_t'(here);
          stuck_q[s][g] <= stuck_q[s][g] +
              count_t'(stuck_valid_i && (stuck_stream_i == stream_t'(s)) &&
                       (stuck_gen_i == g[0])) - count_t'(here && passed_stuck_i);
        end
      end
      for (int unsigned w = 0; w < WaitSlots; w++) begin
        if (wait_hit[w]) begin
          wait_open_q[w] <= wait_open_q[w] - 1'b1;
        end
      end

      if (move) begin
        finished_q[move_stream][move_gen] <= 1'b0;
        open_q[move_stream][move_gen]     <= '0;
        stuck_q[move_stream][move_gen]    <= '0;
        wait_valid_q[wait_entry]          <= 1'b1;
        wait_sb_q[wait_entry]             <= sb_q[move_stream][move_gen];
        wait_open_q[wait_entry]           <= open_q[move_stream][move_gen];
      end

      if (close_pick) begin
        if (close_from_wait) begin
          wait_valid_q[close_entry] <= 1'b0;
          closed_q                  <= wait_sb_q[close_entry];
        end else begin
          finished_q[close_stream][close_gen] <= 1'b0;
          closed_q                            <= sb_q[close_stream][close_gen];
        end
        closed_valid_q <= 1'b1;
      end else if (sb_closed_ready_i) begin
        closed_valid_q <= 1'b0;
      end
      if (done_valid_i) begin
        finished_q[done_stream_i][done_gen_i] <= 1'b1;
        sb_q[done_stream_i][done_gen_i]       <= done_superblock_i;
      end
    end
  end

  for (genvar s = 0; s < Streams; s++) begin : g_close_busy
    assign close_busy_o[s] = finished_q[s][!gen_i[s]];
  end

  assign sb_closed_valid_o = closed_valid_q;
  assign sb_closed_o       = closed_q;

  `AQF_ASSERT(close_finish_once, done_valid_i |-> !finished_q[done_stream_i][done_gen_i], clk_i,
              rst_ni)
  // Only a failed or held program of a waiting superblock can still finish
  logic [WaitSlots-1:0] wait_named;
  always_comb begin
    for (int unsigned w = 0; w < WaitSlots; w++) begin
      wait_named[w] = wait_valid_q[w] && (wait_sb_q[w] == passed_superblock_i);
    end
  end
  `AQF_ASSERT(close_wait_stuck, (passed_valid_i && !passed_stuck_i) |-> (wait_named == '0), clk_i,
              rst_ni)
  for (genvar w = 0; w < WaitSlots; w++) begin : g_wait_check
    `AQF_ASSERT(close_wait_underflow, wait_hit[w] |-> (wait_open_q[w] != '0), clk_i, rst_ni)
  end
  `AQF_ASSERT(
      close_stuck_open,
      (passed_valid_i && passed_stuck_i && !passed_wait) |-> (stuck_q[passed_stream_i][passed_gen_i] != '0),
      clk_i, rst_ni)
  `AQF_ASSERT(close_wait_once, $onehot0(wait_hit), clk_i, rst_ni)

endmodule
