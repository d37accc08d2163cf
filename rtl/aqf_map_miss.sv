// Miss slots of the map cache. Each slot holds one line that is being
// fetched, the operation that missed, and the in-order list of later
// operations on the line, kept in a shared waiter pool. The operation that
// missed is kept in the slot so that the fill path can answer it as soon as
// the data arrives. The fill then installs the line through the pipeline,
// the pool waiters are replayed one by one, and the slot is freed when the
// last of them has passed the decision stage. Filled slots take turns
// round-robin, one waiter per turn, so a line that keeps gaining waiters
// cannot hold back the waiters of other lines.

`include "aqf_assert.svh"

module aqf_map_miss
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot table
    output logic    [       MissSlots-1:0] active_o,
    output logic    [       MissSlots-1:0] no_way_o,
    output logic    [       MissSlots-1:0] read_o,
    output ticket_t                        ticket_o    [MissSlots],
    output line_t                          line_o      [MissSlots],
    output way_t                           way_o       [MissSlots],
    output logic                           free_valid_o,
    output slot_t                          free_slot_o,
    output logic    [  SlotCountWidth-1:0] used_o,
    output logic    [  SlotCountWidth-1:0] used_read_o,
    output logic    [  SlotCountWidth-1:0] used_other_o,
    output logic    [WaiterCountWidth-1:0] pool_free_o,

    // Decisions of pipeline stage 2
    input logic    alloc_i,
    input line_t   alloc_line_i,
    input logic    alloc_host_i,
    input logic    alloc_read_i,
    input ticket_t alloc_ticket_i,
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

    // First waiter of the slot in the fill register
    input  slot_t   fill_slot_i,
    output waiter_t waiter_o,
    input  logic    early_take_i
);

  localparam int unsigned ReplayInflightWidth = 2;

  function automatic waiter_index_t next_index(waiter_index_t index);
    return (32'(index) == Waiters - 1) ? '0 : index + 1'b1;
  endfunction

  // Slot table
  logic          [          MissSlots-1:0] active_q;
  logic          [          MissSlots-1:0] no_way_q;
  logic          [          MissSlots-1:0] host_q;
  logic          [          MissSlots-1:0] read_q;
  ticket_t                                 ticket_q           [MissSlots];
  logic          [          MissSlots-1:0] retry_q;
  logic          [          MissSlots-1:0] retry_read;
  line_t                                   line_q             [MissSlots];
  way_t                                    way_q              [MissSlots];
  waiter_t                                 first_q            [MissSlots];
  logic          [     SlotCountWidth-1:0] used_q;
  logic          [     SlotCountWidth-1:0] used_read_q;
  logic          [     SlotCountWidth-1:0] used_other_q;
  logic          [   WaiterCountWidth-1:0] pool_free_count_q;

  // Waiter lists
  logic                                    join_append;
  waiter_index_t                           head_q             [MissSlots];
  waiter_index_t                           tail_q             [MissSlots];
  logic          [   WaiterCountWidth-1:0] count_q            [MissSlots];
  waiter_index_t                           head_d             [MissSlots];
  waiter_index_t                           tail_d             [MissSlots];
  logic          [   WaiterCountWidth-1:0] count_d            [MissSlots];
  logic          [          MissSlots-1:0] taken;
  logic                                    link_write;
  waiter_index_t                           link_index;
  waiter_index_t                           link_read_data;
  waiter_t                                 pool_read_data;

  // Free waiter places
  logic          [   WaiterCountWidth-1:0] fresh_q;
  logic                                    fresh_left;
  waiter_index_t                           free_wr_q;
  waiter_index_t                           free_rd_q;
  logic          [   WaiterCountWidth-1:0] free_stored_q;
  logic                                    free_head_valid_q;
  waiter_index_t                           free_head_q;
  logic                                    free_read_q;
  waiter_index_t                           free_read_data;
  logic                                    free_out_valid;
  waiter_index_t                           free_out;
  logic                                    free_pop;
  logic                                    free_refill;
  logic                                    free_read;
  logic                                    free_bypass;
  logic                                    free_store;
  logic                                    pool_found;
  waiter_index_t                           pool_index;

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
  waiter_index_t                           fetch_head;
  waiter_index_t                           serve_head_q;
  logic                                    fetch;
  logic                                    fetch_q;
  logic                                    fetch_data_q;
  logic                                    stage_valid_q;
  waiter_t                                 stage_q;
  waiter_index_t                           successor_q;
  logic                                    snoop_valid_q;
  waiter_index_t                           snoop_q;
  waiter_index_t                           successor;
  logic          [ReplayInflightWidth-1:0] inflight_q;
  logic                                    ready_push;

  assign active_o     = active_q;
  assign no_way_o     = no_way_q;
  assign read_o       = read_q;
  assign ticket_o     = ticket_q;
  assign line_o       = line_q;
  assign way_o        = way_q;
  assign used_o       = used_q;
  assign used_read_o  = used_read_q;
  assign used_other_o = used_other_q;

  // Free slot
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

  // The operation that allocates a slot is its first waiter and stays in the
  // slot. Later operations on the line take a place in the pool.
  assign join_append = append_i && !alloc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_free_count_q <= WaiterCountWidth'(Waiters);
    end else begin
      pool_free_count_q <= pool_free_count_q + WaiterCountWidth'(replay_take_i) -
          WaiterCountWidth'(join_append);
    end
  end

  assign pool_free_o = pool_free_count_q;

  // Slot release, once the last operation on the slot has decided
  assign release_o = (filled_i && (count_q[filled_slot_i] == '0)) ||
      (replay_done_i && (count_q[replay_done_slot_i] == '0) &&
       (inflight_q == ReplayInflightWidth'(1)));
  assign release_slot_o = filled_i ? filled_slot_i : replay_done_slot_i;

  // Slot state. Every slot without a way is retried after a slot or a
  // write-back entry is freed, and after a parked miss gets its way, which
  // can let the next host read of that set have its turn.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      no_way_q     <= '0;
      host_q       <= '0;
      read_q       <= '0;
      retry_q      <= '0;
      used_q       <= '0;
      used_read_q  <= '0;
      used_other_q <= '0;
    end else begin
      if (release_o || wb_freed_i || assign_i) begin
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
        read_q[free_slot_o]   <= alloc_read_i;
        retry_q[free_slot_o]  <= wb_freed_i;
      end
      if (assign_i) begin
        no_way_q[assign_slot_i] <= 1'b0;
      end
      used_q <= used_q + SlotCountWidth'(alloc_i) - SlotCountWidth'(release_o);
      used_read_q <= used_read_q + SlotCountWidth'(alloc_i && alloc_read_i) -
          SlotCountWidth'(release_o && read_q[release_slot_o]);
      used_other_q <= used_other_q + SlotCountWidth'(alloc_i && !alloc_host_i) -
          SlotCountWidth'(release_o && !host_q[release_slot_o]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_slot_o]   <= alloc_line_i;
      way_q[free_slot_o]    <= alloc_way_i;
      ticket_q[free_slot_o] <= alloc_ticket_i;
      first_q[free_slot_o]  <= append_waiter_i;
    end
    if (assign_i) begin
      way_q[assign_slot_i] <= assign_way_i;
    end
  end

  assign waiter_o = first_q[fill_slot_i];

  // Retry of a slot that found no way, host reads first
  assign retry_read = retry_q & read_q;

  always_comb begin
    retry_valid_o = 1'b0;
    retry_slot_o  = '0;
    for (int i = MissSlots - 1; i >= 0; i--) begin
      if (retry_q[i]) begin
        retry_valid_o = 1'b1;
        retry_slot_o  = slot_t'(i);
      end
    end
    if (retry_read != '0) begin
      for (int i = MissSlots - 1; i >= 0; i--) begin
        if (retry_read[i]) begin
          retry_slot_o = slot_t'(i);
        end
      end
    end
  end

  // Free waiter places. Places never used are handed out from a counter
  // first. A freed place goes through a FIFO in a small RAM, whose head is
  // read a cycle ahead into a register, or straight into that register when
  // the FIFO is empty. A place freed in one cycle can be taken in the next.
  assign fresh_left     = 32'(fresh_q) != Waiters;
  assign free_out_valid = free_head_valid_q || free_read_q;
  assign free_out       = free_read_q ? free_read_data : free_head_q;
  assign pool_found     = fresh_left || free_out_valid;
  assign pool_index     = fresh_left ? waiter_index_t'(fresh_q) : free_out;
  assign free_pop       = join_append && !fresh_left;
  assign free_refill    = !free_out_valid || free_pop;
  assign free_read      = free_refill && (free_stored_q != '0);
  assign free_bypass    = replay_take_i && free_refill && (free_stored_q == '0);
  assign free_store     = replay_take_i && !free_bypass;

  aqf_ram_2p #(
      .Depth(Waiters),
      .Width(WaiterWidth)
  ) u_free (
      .clk_i    (clk_i),
      .wr_en_i  (free_store),
      .wr_addr_i(free_wr_q),
      .wr_data_i(serve_head_q),
      .rd_en_i  (free_read),
      .rd_addr_i(free_rd_q),
      .rd_data_o(free_read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q           <= '0;
      free_wr_q         <= '0;
      free_rd_q         <= '0;
      free_stored_q     <= '0;
      free_head_valid_q <= 1'b0;
      free_head_q       <= '0;
      free_read_q       <= 1'b0;
    end else begin
      if (join_append && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (free_store) begin
        free_wr_q <= next_index(free_wr_q);
      end
      if (free_read) begin
        free_rd_q <= next_index(free_rd_q);
      end
      free_stored_q <= free_stored_q + WaiterCountWidth'(free_store) -
          WaiterCountWidth'(free_read);
      free_read_q <= free_read;
      if (free_bypass) begin
        free_head_valid_q <= 1'b1;
        free_head_q       <= serve_head_q;
      end else if (free_out_valid && !free_pop) begin
        free_head_valid_q <= 1'b1;
        free_head_q       <= free_out;
      end else begin
        free_head_valid_q <= 1'b0;
      end
    end
  end

  // Waiter payloads, with registered inputs so that every macro pin comes
  // from a flop. Data returns two cycles after the read.
  aqf_ram_2p_reg #(
      .Depth(Waiters),
      .Width($bits(waiter_t))
  ) u_pool (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (join_append),
      .wr_addr_i(pool_index),
      .wr_data_i(append_waiter_i),
      .rd_en_i  (fetch),
      .rd_addr_i(fetch_head),
      .rd_data_o(pool_read_data)
  );

  // Links from a waiter to the next one of its slot, written when the next
  // one is appended and read with the payload. A link written from the
  // fetch on is too late for that read and is caught from the write itself.
  assign link_write = join_append &&
      ((count_q[append_slot_i] - WaiterCountWidth'(taken[append_slot_i])) != '0);
  assign link_index = tail_q[append_slot_i];

  aqf_ram_2p #(
      .Depth(Waiters),
      .Width(WaiterWidth)
  ) u_links (
      .clk_i    (clk_i),
      .wr_en_i  (link_write),
      .wr_addr_i(link_index),
      .wr_data_i(pool_index),
      .rd_en_i  (fetch),
      .rd_addr_i(fetch_head),
      .rd_data_o(link_read_data)
  );

  assign successor = snoop_valid_q ? snoop_q : successor_q;

  // Waiter lists, append at the tail and take from the head
  always_comb begin
    for (int i = 0; i < MissSlots; i++) begin
      taken[i] = replay_take_i && (serve_q == slot_t'(i));
    end
  end

  always_comb begin
    for (int i = 0; i < MissSlots; i++) begin
      logic                        add;
      logic [WaiterCountWidth-1:0] left;
      add        = join_append && (append_slot_i == slot_t'(i));
      left       = count_q[i] - WaiterCountWidth'(taken[i]);
      head_d[i]  = taken[i] ? successor : head_q[i];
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
      for (int i = 0; i < MissSlots; i++) begin
        count_q[i] <= '0;
        head_q[i]  <= '0;
        tail_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < MissSlots; i++) begin
        head_q[i]  <= head_d[i];
        tail_q[i]  <= tail_d[i];
        count_q[i] <= count_d[i];
      end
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
  // is made from next cycle's counts and registered.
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

  // Replay staging, one head in flight from its read to its take
  assign fetch      = pick_valid_q && !fetch_q && !fetch_data_q && !stage_valid_q;
  assign fetch_head = head_q[pick_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= '0;
      pick_valid_q  <= 1'b0;
      pick_q        <= '0;
      serve_q       <= '0;
      serve_head_q  <= '0;
      fetch_q       <= 1'b0;
      fetch_data_q  <= 1'b0;
      stage_valid_q <= 1'b0;
      snoop_valid_q <= 1'b0;
      snoop_q       <= '0;
      successor_q   <= '0;
      inflight_q    <= '0;
    end else begin
      ready_q      <= ready_d;
      pick_valid_q <= pick_found;
      pick_q       <= pick;
      if (fetch) begin
        serve_q      <= pick_q;
        serve_head_q <= fetch_head;
      end
      fetch_q      <= fetch;
      fetch_data_q <= fetch_q;
      if (fetch_data_q) begin
        stage_valid_q <= 1'b1;
      end else if (replay_take_i) begin
        stage_valid_q <= 1'b0;
      end
      if (fetch_q) begin
        successor_q <= link_read_data;
      end
      if (fetch) begin
        snoop_valid_q <= link_write && (link_index == fetch_head);
        snoop_q       <= pool_index;
      end else if (link_write && (link_index == serve_head_q)) begin
        snoop_valid_q <= 1'b1;
        snoop_q       <= pool_index;
      end
      inflight_q <= inflight_q + ReplayInflightWidth'(replay_take_i) -
          ReplayInflightWidth'(replay_done_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_data_q) begin
      stage_q <= pool_read_data;
    end
  end

  assign replay_valid_o  = stage_valid_q;
  assign replay_slot_o   = serve_q;
  assign replay_waiter_o = stage_q;

  `AQF_ASSERT(miss_alloc_free, !alloc_i || free_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(miss_alloc_appends, !alloc_i || (append_i && (append_slot_i == free_slot_o)), clk_i,
              rst_ni)
  `AQF_ASSERT(miss_append_room, !join_append || pool_found, clk_i, rst_ni)
  `AQF_ASSERT(miss_append_active, !join_append || active_q[append_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_free_places,
              32'(pool_free_count_q) == Waiters - 32'(fresh_q) + 32'(free_head_valid_q) +
              32'(free_read_q) + 32'(free_stored_q), clk_i, rst_ni)
  `AQF_ASSERT(miss_free_head_one, !(free_head_valid_q && free_read_q), clk_i, rst_ni)
  `AQF_ASSERT(miss_free_head_first, free_out_valid || (free_stored_q == '0), clk_i, rst_ni)
  `AQF_ASSERT(miss_ready_push_once, !ready_push || !ready_q[filled_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_ready_active, (ready_q & ~active_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(miss_fetch_waiting, !fetch || (ready_q[pick_q] && (count_q[pick_q] != '0)), clk_i,
              rst_ni)
  `AQF_ASSERT(miss_take_head, !replay_take_i || (head_q[serve_q] == serve_head_q), clk_i, rst_ni)
  `AQF_ASSERT(miss_replay_ready, !replay_done_i || ready_q[replay_done_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_one_replay_in_flight, inflight_q <= ReplayInflightWidth'(1), clk_i, rst_ni)
  `AQF_ASSERT(miss_early_not_ready, !early_take_i || !ready_q[fill_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_early_active, !early_take_i || active_q[fill_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(miss_take_staged, !replay_take_i || stage_valid_q, clk_i, rst_ni)
  `AQF_ASSERT(miss_pool_count, 32'(pool_free_count_q) <= Waiters, clk_i, rst_ni)
  `AQF_ASSERT(miss_one_release, !(filled_i && replay_done_i), clk_i, rst_ni)
  `AQF_ASSERT(
      miss_used_range,
      used_q <= SlotCountWidth'(MissSlots) && used_other_q <= SlotCountWidth'(OtherMissSlots),
      clk_i, rst_ni)
  `AQF_ASSERT(miss_used_read_range,
              (32'(used_q) - 32'(used_read_q)) <= (MissSlots - HostReadMissSlots), clk_i, rst_ni)
  `AQF_ASSERT(miss_read_host, (read_q & active_q & ~host_q) == '0, clk_i, rst_ni)

endmodule
