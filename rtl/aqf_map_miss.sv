// Miss slots of the map cache. Each slot holds one line that is being
// fetched and the in-order list of operations waiting on it, kept in a
// shared waiter pool. The first waiter is answered by the fill path, the
// fill then installs the line through the pipeline, the other waiters are
// replayed one by one, and the slot is freed when the last of them has
// passed the decision stage. Filled slots take turns round-robin, one
// waiter per turn, so a line that keeps gaining waiters cannot hold back
// the waiters of other lines.

`include "aqf_assert.svh"

module aqf_map_miss
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot table
    output logic  [       MissSlots-1:0] active_o,
    output logic  [       MissSlots-1:0] no_way_o,
    output line_t                        line_o      [MissSlots],
    output way_t                         way_o       [MissSlots],
    output logic                         free_valid_o,
    output slot_t                        free_slot_o,
    output logic  [  SlotCountWidth-1:0] used_o,
    output logic  [  SlotCountWidth-1:0] used_other_o,
    output logic  [WaiterCountWidth-1:0] pool_free_o,

    // Decisions of pipeline stage 2
    input logic    alloc_i,
    input line_t   alloc_line_i,
    input logic    alloc_host_i,
    input logic    alloc_has_way_i,
    input way_t    alloc_way_i,
    input logic    assign_i,
    input slot_t   assign_slot_i,
    input way_t    assign_way_i,
    input logic    append_i,
    input slot_t   append_slot_i,
    input waiter_t append_waiter_i,
    input logic    filled_i,
    input slot_t   filled_slot_i,
    input logic    replay_done_i,
    input slot_t   replay_done_slot_i,
    output logic   release_o,
    output slot_t  release_slot_o,
    input logic    wb_freed_i,

    // Internal operations offered to the arbiter
    output logic    replay_valid_o,
    output slot_t   replay_slot_o,
    output waiter_t replay_waiter_o,
    input  logic    replay_take_i,
    output logic    retry_valid_o,
    output slot_t   retry_slot_o,
    input  logic    retry_take_i,
    // Fill path
    input  logic    fill_load_i,
    input  slot_t   fill_load_slot_i,
    input  logic    early_wait_i,
    input  slot_t   fill_slot_i,
    output waiter_t waiter_o,
    input  logic    early_take_i
);

  localparam int unsigned ReplayInflightWidth = 2;

  // Slot table
  logic          [          MissSlots-1:0] active_q;
  logic          [          MissSlots-1:0] no_way_q;
  logic          [          MissSlots-1:0] host_q;
  logic          [          MissSlots-1:0] retry_q;
  line_t                                   line_q            [MissSlots];
  way_t                                    way_q             [MissSlots];
  logic          [     SlotCountWidth-1:0] used_q;
  logic          [     SlotCountWidth-1:0] used_other_q;
  logic          [   WaiterCountWidth-1:0] pool_free_count_q;

  // Waiter lists
  logic          [            Waiters-1:0] pool_free_q;
  waiter_index_t                           next_q            [  Waiters];
  waiter_index_t                           head_q            [MissSlots];
  waiter_index_t                           tail_q            [MissSlots];
  logic          [   WaiterCountWidth-1:0] count_q           [MissSlots];
  waiter_index_t                           head_d            [MissSlots];
  waiter_index_t                           tail_d            [MissSlots];
  logic          [   WaiterCountWidth-1:0] count_d           [MissSlots];
  waiter_index_t                           pool_index;
  logic                                    pool_found;
  waiter_t                                 pool_read_data;

  // Replay engine
  logic          [          MissSlots-1:0] ready_q;
  logic          [          MissSlots-1:0] ready_d;
  logic          [          MissSlots-1:0] waiting;
  logic          [          MissSlots-1:0] waiting_after;
  logic                                    pick_found;
  slot_t                                   pick;
  logic                                    pick_valid_q;
  slot_t                                   pick_q;
  slot_t                                   serve_q;
  logic                                    fetch;
  logic                                    fetch_q;
  logic                                    stage_valid_q;
  waiter_t                                 stage_q;
  logic          [ReplayInflightWidth-1:0] inflight_q;
  logic                                    ready_push;
  logic          [          MissSlots-1:0] taken;

  assign active_o     = active_q;
  assign no_way_o     = no_way_q;
  assign line_o       = line_q;
  assign way_o        = way_q;
  assign used_o       = used_q;
  assign used_other_o = used_other_q;

  // Free slot and free waiter
  always_comb begin
    free_valid_o = 1'b0;
    free_slot_o  = '0;
    for (int i = MissSlots - 1; i >= 0; i--) begin
      if (!active_q[i]) begin
        free_valid_o = 1'b1;
        free_slot_o  = slot_t'(i);
      end
    end
  end

  always_comb begin
    pool_found = 1'b0;
    pool_index = '0;
    for (int i = Waiters - 1; i >= 0; i--) begin
      if (pool_free_q[i]) begin
        pool_found = 1'b1;
        pool_index = waiter_index_t'(i);
      end
    end
  end

  // Free waiters. A waiter is freed by an early answer or a replay, and a
  // request that joins or misses takes one in stage 2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_free_count_q <= WaiterCountWidth'(Waiters);
    end else begin
      pool_free_count_q <= pool_free_count_q + WaiterCountWidth'(replay_take_i) +
          WaiterCountWidth'(early_take_i) - WaiterCountWidth'(append_i);
    end
  end

  assign pool_free_o = pool_free_count_q;

  // Slot release, once the last operation on the slot has decided
  assign release_o = (filled_i && (count_q[filled_slot_i] == '0)) ||
      (replay_done_i && (count_q[replay_done_slot_i] == '0) &&
       (inflight_q == ReplayInflightWidth'(1)));
  assign release_slot_o = filled_i ? filled_slot_i : replay_done_slot_i;

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      no_way_q     <= '0;
      host_q       <= '0;
      retry_q      <= '0;
      used_q       <= '0;
      used_other_q <= '0;
    end else begin
      if (release_o || wb_freed_i) begin
        retry_q <= active_q & no_way_q;
        if (assign_i) begin
          retry_q[assign_slot_i] <= 1'b0;
        end
      end
      if (release_o) begin
        active_q[release_slot_o] <= 1'b0;
      end
      if (retry_take_i) begin
        retry_q[retry_slot_o] <= 1'b0;
      end
      if (alloc_i) begin
        active_q[free_slot_o] <= 1'b1;
        no_way_q[free_slot_o] <= !alloc_has_way_i;
        host_q[free_slot_o]   <= alloc_host_i;
        retry_q[free_slot_o]  <= wb_freed_i;
      end
      if (assign_i) begin
        no_way_q[assign_slot_i] <= 1'b0;
      end
      used_q <= used_q + SlotCountWidth'(alloc_i) - SlotCountWidth'(release_o);
      used_other_q <= used_other_q + SlotCountWidth'(alloc_i && !alloc_host_i) -
          SlotCountWidth'(release_o && !host_q[release_slot_o]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_slot_o] <= alloc_line_i;
      way_q[free_slot_o]  <= alloc_way_i;
    end
    if (assign_i) begin
      way_q[assign_slot_i] <= assign_way_i;
    end
  end

  // Retry of a slot that found no way
  always_comb begin
    retry_valid_o = 1'b0;
    retry_slot_o  = '0;
    for (int i = MissSlots - 1; i >= 0; i--) begin
      if (retry_q[i]) begin
        retry_valid_o = 1'b1;
        retry_slot_o  = slot_t'(i);
      end
    end
  end

  // Waiter payloads
  aqf_ram_2p #(
      .Depth(Waiters),
      .Width($bits(waiter_t))
  ) u_pool (
      .clk_i(clk_i),
      .wr_en_i(append_i),
      .wr_addr_i(pool_index),
      .wr_data_i(append_waiter_i),
      .rd_en_i(fetch || fill_load_i || early_wait_i),
      .rd_addr_i(fill_load_i ? head_q[fill_load_slot_i] : early_wait_i ? head_q[fill_slot_i] :
          head_q[pick_q]),
      .rd_data_o(pool_read_data)
  );

  // Waiter lists, append at the tail and take from the head. The replay of
  // one slot and the early answer of another slot can both take a head in
  // one cycle.
  always_comb begin
    for (int i = 0; i < MissSlots; i++) begin
      taken[i] = (replay_take_i && (serve_q == slot_t'(i))) ||
          (early_take_i && (fill_slot_i == slot_t'(i)));
    end
  end

  always_comb begin
    for (int i = 0; i < MissSlots; i++) begin
      logic                        add;
      logic [WaiterCountWidth-1:0] left;
      add        = append_i && (append_slot_i == slot_t'(i));
      left       = count_q[i] - WaiterCountWidth'(taken[i]);
      head_d[i]  = taken[i] ? next_q[head_q[i]] : head_q[i];
      tail_d[i]  = tail_q[i];
      count_d[i] = left + WaiterCountWidth'(add);
      if (add) begin
        tail_d[i] = pool_index;
        if (left == '0) begin
          head_d[i] = pool_index;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_free_q <= '1;
      for (int i = 0; i < MissSlots; i++) begin
        count_q[i] <= '0;
        head_q[i]  <= '0;
        tail_q[i]  <= '0;
      end
    end else begin
      if (replay_take_i) begin
        pool_free_q[head_q[serve_q]] <= 1'b1;
      end
      if (early_take_i) begin
        pool_free_q[head_q[fill_slot_i]] <= 1'b1;
      end
      if (append_i) begin
        pool_free_q[pool_index] <= 1'b0;
      end
      for (int i = 0; i < MissSlots; i++) begin
        head_q[i]  <= head_d[i];
        tail_q[i]  <= tail_d[i];
        count_q[i] <= count_d[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_i && (count_q[append_slot_i] - WaiterCountWidth'(taken[append_slot_i]) != '0)) begin
      next_q[tail_q[append_slot_i]] <= pool_index;
    end
  end

  // Slots whose fill has passed with waiters left
  assign ready_push = filled_i && (count_q[filled_slot_i] != '0);

  always_comb begin
    ready_d = ready_q;
    if (ready_push) begin
      ready_d[filled_slot_i] = 1'b1;
    end
    if (release_o) begin
      ready_d[release_slot_o] = 1'b0;
    end
  end

  // Next slot to replay, round-robin after the slot served last. The choice
  // is made from next cycle's counts and registered, so the pool's read
  // address sees only a register and the head select.
  always_comb begin
    for (int i = 0; i < MissSlots; i++) begin
      waiting[i]       = ready_d[i] && (count_d[i] != '0);
      waiting_after[i] = waiting[i] && (slot_t'(i) > serve_q);
    end
  end

  always_comb begin
    pick_found = 1'b0;
    pick       = '0;
    for (int i = MissSlots - 1; i >= 0; i--) begin
      if (waiting[i]) begin
        pick_found = 1'b1;
        pick       = slot_t'(i);
      end
    end
    for (int i = MissSlots - 1; i >= 0; i--) begin
      if (waiting_after[i]) begin
        pick = slot_t'(i);
      end
    end
  end

  // Replay staging, when the pool's read port is not needed for a fill
  assign fetch = pick_valid_q && !stage_valid_q && !fetch_q && !fill_load_i && !early_wait_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= '0;
      pick_valid_q  <= 1'b0;
      pick_q        <= '0;
      serve_q       <= '0;
      fetch_q       <= 1'b0;
      stage_valid_q <= 1'b0;
      inflight_q    <= '0;
    end else begin
      ready_q      <= ready_d;
      pick_valid_q <= pick_found;
      pick_q       <= pick;
      if (fetch) begin
        serve_q <= pick_q;
      end
      fetch_q <= fetch;
      if (fetch_q) begin
        stage_valid_q <= 1'b1;
      end else if (replay_take_i) begin
        stage_valid_q <= 1'b0;
      end
      inflight_q <= inflight_q + ReplayInflightWidth'(replay_take_i) -
          ReplayInflightWidth'(replay_done_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      stage_q <= pool_read_data;
    end
  end

  assign replay_valid_o  = stage_valid_q;
  assign replay_slot_o   = serve_q;
  assign replay_waiter_o = stage_q;
  assign waiter_o        = pool_read_data;

  `AQF_ASSERT(miss_alloc_free, !alloc_i || free_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(miss_append_room, !append_i || pool_found, clk_i, rst_ni)
  `AQF_ASSERT(miss_append_active,
              !append_i || active_q[append_slot_i] || (alloc_i && (append_slot_i == free_slot_o)),
              clk_i, rst_ni)
  `AQF_ASSERT(miss_ready_push_once, !ready_push || !ready_q[filled_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_ready_active, (ready_q & ~active_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(miss_fetch_waiting, !fetch || (ready_q[pick_q] && (count_q[pick_q] != '0)), clk_i,
              rst_ni)
  `AQF_ASSERT(miss_replay_ready, !replay_done_i || ready_q[replay_done_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_one_replay_in_flight, inflight_q <= ReplayInflightWidth'(1), clk_i, rst_ni)
  `AQF_ASSERT(miss_early_not_ready, !early_take_i || !ready_q[fill_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_take_staged, !replay_take_i || stage_valid_q, clk_i, rst_ni)
  `AQF_ASSERT(miss_early_has_waiter, !early_take_i || (count_q[fill_slot_i] != '0), clk_i, rst_ni)
  `AQF_ASSERT(miss_pool_count, 32'(pool_free_count_q) <= Waiters, clk_i, rst_ni)
  `AQF_ASSERT(miss_one_release, !(filled_i && replay_done_i), clk_i, rst_ni)
  `AQF_ASSERT(
      miss_used_range,
      used_q <= SlotCountWidth'(MissSlots) && used_other_q <= SlotCountWidth'(OtherMissSlots),
      clk_i, rst_ni)

endmodule
