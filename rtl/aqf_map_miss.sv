// Miss slots of the map cache. Each slot holds one line that is being
// fetched, the in-order list of operations waiting on it, and the AXI read
// that carries the slot number as its ID. The first waiter is answered from
// the fill data in the cycle after the data arrives, the fill then installs
// the line through the pipeline, the other waiters are replayed one by one
// from a shared pool, and the slot is freed when the last of them has passed
// the decision stage. A read answered with an error is logged and sent
// again, and its waiters wait for the retry.

`include "aqf_assert.svh"

module aqf_map_miss
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [AxiAddrWidth-1:0] map_base_i,

    // Slot table
    output logic  [     MissSlots-1:0] active_o,
    output logic  [     MissSlots-1:0] no_way_o,
    output line_t                      line_o      [MissSlots],
    output way_t                       way_o       [MissSlots],
    output logic                       free_valid_o,
    output slot_t                      free_slot_o,
    output logic  [SlotCountWidth-1:0] used_o,
    output logic  [SlotCountWidth-1:0] used_other_o,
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

    // Stage 2, where the line comes from
    input logic      read_i,
    input slot_t     read_slot_i,
    input line_t     read_line_i,
    input logic      local_i,
    input slot_t     local_slot_i,
    input wb_index_t local_index_i,

    // Internal operations offered to the arbiter
    output logic       replay_valid_o,
    output slot_t      replay_slot_o,
    output waiter_t    replay_waiter_o,
    input  logic       replay_take_i,
    output logic       retry_valid_o,
    output slot_t      retry_slot_o,
    input  logic       retry_take_i,
    output logic       fill_valid_o,
    output slot_t      fill_slot_o,
    output line_data_t fill_data_o,
    output logic       fill_dirty_o,
    input  logic       fill_take_i,

    // First waiter of a fill, answered before the fill issues
    output logic        early_valid_o,
    output waiter_t     early_waiter_o,
    output map_rsp_t    early_rsp_o,
    output logic        early_applied_o,
    output map_change_t early_change_o,
    input  logic        early_take_i,

    // Read error records
    output logic        error_valid_o,
    input  logic        error_ready_i,
    output err_record_t error_o,

    // Write-back buffer read for fills from it
    input  logic       [WritebackLines-1:0] wb_data_ready_i,
    output logic                            wb_read_o,
    output wb_index_t                       wb_read_index_o,
    input  line_data_t                      wb_read_data_i,

    // AXI read channels
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic [  AxiIdWidth-1:0] m_axi_arid_o,
    output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i
);

  typedef struct packed {
    slot_t      slot;
    logic       error;
    line_data_t data;
  } read_fill_t;

  typedef struct packed {
    slot_t     slot;
    wb_index_t index;
  } local_fill_t;

  localparam int unsigned ReplayInflightWidth = 2;

  // Slot table
  logic          [          MissSlots-1:0] active_q;
  logic          [          MissSlots-1:0] no_way_q;
  logic          [          MissSlots-1:0] host_q;
  logic          [          MissSlots-1:0] retry_q;
  line_t                                   line_q          [MissSlots];
  way_t                                    way_q           [MissSlots];
  logic          [     SlotCountWidth-1:0] used_q;
  logic          [     SlotCountWidth-1:0] used_other_q;
  logic          [   WaiterCountWidth-1:0] pool_free_count_q;

  // Waiter lists
  logic          [            Waiters-1:0] pool_free_q;
  waiter_index_t                           next_q          [  Waiters];
  waiter_index_t                           head_q          [MissSlots];
  waiter_index_t                           tail_q          [MissSlots];
  logic          [   WaiterCountWidth-1:0] count_q         [MissSlots];
  waiter_index_t                           pool_index;
  logic                                    pool_found;
  waiter_t                                 pool_read_data;

  // Replay engine
  logic                                    current_valid_q;
  slot_t                                   current_q;
  logic                                    fetch;
  logic                                    fetch_q;
  logic                                    stage_valid_q;
  waiter_t                                 stage_q;
  logic          [ReplayInflightWidth-1:0] inflight_q;
  logic                                    ready_push;
  logic                                    ready_valid;
  slot_t                                   ready_slot;
  logic                                    ready_pop;
  logic          [          MissSlots-1:0] taken;
  logic                                    ready_in_ready;
  // Queue counts are not needed, every queue holds one entry per slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     SlotCountWidth-1:0] ready_count;
  logic          [     SlotCountWidth-1:0] ar_count;
  logic          [                    1:0] r_count;
  logic          [     SlotCountWidth-1:0] local_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill sources
  logic                                    ar_in_ready;
  logic                                    ar_valid;
  slot_t                                   ar_slot;
  logic                                    ar_pop;
  logic                                    ar_direct;
  slot_t                                   ar_load_slot;
  line_t                                   ar_load_line;
  logic                                    r_in_ready;
  logic                                    r_valid;
  read_fill_t                              r_head;
  logic                                    r_pop;
  logic                                    local_in_ready;
  logic                                    local_valid;
  local_fill_t                             local_head;
  logic                                    local_pop;
  logic                                    local_read_q;
  slot_t                                   local_slot_q;
  logic                                    fill_valid_q;
  logic                                    fill_first_q;
  logic                                    fill_dirty_q;
  slot_t                                   fill_slot_q;
  line_data_t                              fill_data_q;
  logic                                    fill_load_free;
  logic                                    fill_load;
  slot_t                                   fill_load_slot;
  logic                                    early_wait;
  logic                                    r_direct;
  logic                                    r_pop_fill;
  logic                                    r_pop_error;
  logic                                    r_error_in;
  logic                                    retry_read;

  // Early answer of the first waiter
  waiter_t                                 early_waiter;
  map_entry_t                              early_old;
  logic                                    early_applied;

  // Read error record
  logic                                    error_valid_q;
  line_t                                   error_line_q;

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
      .clk_i    (clk_i),
      .wr_en_i  (append_i),
      .wr_addr_i(pool_index),
      .wr_data_i(append_waiter_i),
      .rd_en_i  (fetch || fill_load || early_wait),
      .rd_addr_i(fill_load ? head_q[fill_load_slot] : early_wait ? head_q[fill_slot_q] :
          head_q[current_q]),
      .rd_data_o(pool_read_data)
  );

  // Waiter lists, append at the tail and take from the head. The replay of
  // the current slot and the early answer of another slot can both take a
  // head in one cycle.
  always_comb begin
    for (int i = 0; i < MissSlots; i++) begin
      taken[i] = (replay_take_i && (current_q == slot_t'(i))) ||
          (early_take_i && (fill_slot_q == slot_t'(i)));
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
        pool_free_q[head_q[current_q]] <= 1'b1;
      end
      if (early_take_i) begin
        pool_free_q[head_q[fill_slot_q]] <= 1'b1;
      end
      if (append_i) begin
        pool_free_q[pool_index] <= 1'b0;
      end
      for (int i = 0; i < MissSlots; i++) begin
        logic                        take;
        logic                        add;
        logic [WaiterCountWidth-1:0] left;
        take = taken[i];
        add  = append_i && (append_slot_i == slot_t'(i));
        left = count_q[i] - WaiterCountWidth'(take);
        if (take) begin
          head_q[i] <= next_q[head_q[i]];
        end
        if (add) begin
          tail_q[i] <= pool_index;
          if (left == '0) begin
            head_q[i] <= pool_index;
          end
        end
        count_q[i] <= left + WaiterCountWidth'(add);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_i && (count_q[append_slot_i] - WaiterCountWidth'(taken[append_slot_i]) != '0)) begin
      next_q[tail_q[append_slot_i]] <= pool_index;
    end
  end

  // Slots whose fill has passed with waiters left, in fill order
  assign ready_push = filled_i && (count_q[filled_slot_i] != '0);
  assign ready_pop  = !current_valid_q && ready_valid;

  aqf_fifo #(
      .T    (slot_t),
      .Depth(MissSlots)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ready_push),
      .in_ready_o (ready_in_ready),
      .in_data_i  (filled_slot_i),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      .out_data_o (ready_slot),
      .count_o    (ready_count)
  );

  // Replay staging, when the pool's read port is not needed for a fill
  assign fetch = current_valid_q && !stage_valid_q && !fetch_q && (count_q[current_q] != '0) &&
      !fill_load && !early_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_q       <= '0;
      fetch_q         <= 1'b0;
      stage_valid_q   <= 1'b0;
      inflight_q      <= '0;
    end else begin
      if (ready_pop) begin
        current_valid_q <= 1'b1;
        current_q       <= ready_slot;
      end else if (release_o && !filled_i) begin
        current_valid_q <= 1'b0;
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
  assign replay_slot_o   = current_q;
  assign replay_waiter_o = stage_q;

  // AXI read address
  aqf_fifo #(
      .T    (slot_t),
      .Depth(MissSlots)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i ((read_i && !ar_direct) || retry_read),
      .in_ready_o (ar_in_ready),
      .in_data_i  (retry_read ? r_head.slot : read_slot_i),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_slot),
      .count_o    (ar_count)
  );

  // A read goes straight to the address register when nothing waits. The
  // slot's line is written in the same cycle, so its address comes from the
  // pipeline.
  assign ar_pop       = ar_valid && (!m_axi_arvalid_o || m_axi_arready_i);
  assign ar_direct    = read_i && !ar_valid && (!m_axi_arvalid_o || m_axi_arready_i);
  assign ar_load_slot = ar_valid ? ar_slot : read_slot_i;
  assign ar_load_line = ar_valid ? line_q[ar_slot] : read_line_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arvalid_o <= 1'b0;
      m_axi_arid_o    <= '0;
      m_axi_araddr_o  <= '0;
    end else if (ar_pop || ar_direct) begin
      m_axi_arvalid_o <= 1'b1;
      m_axi_arid_o    <= AxiIdWidth'(ar_load_slot);
      m_axi_araddr_o  <= map_base_i + (AxiAddrWidth'(ar_load_line) << LineBytesShift);
    end else if (m_axi_arready_i) begin
      m_axi_arvalid_o <= 1'b0;
    end
  end

  assign m_axi_arlen_o   = 8'd0;
  assign m_axi_arsize_o  = 3'd5;
  assign m_axi_arburst_o = 2'b01;

  // AXI read data
  aqf_fifo #(
      .T    (read_fill_t),
      .Depth(2)
  ) u_r (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i && !r_direct),
      .in_ready_o (r_in_ready),
      .in_data_i  ({slot_t'(m_axi_rid_i), r_error_in, m_axi_rdata_i}),
      .out_valid_o(r_valid),
      .out_ready_i(r_pop),
      .out_data_o (r_head),
      .count_o    (r_count)
  );

  assign m_axi_rready_o = r_in_ready;

  // Fills from the write-back buffer
  aqf_fifo #(
      .T    (local_fill_t),
      .Depth(MissSlots)
  ) u_local (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (local_i),
      .in_ready_o (local_in_ready),
      .in_data_i  ({local_slot_i, local_index_i}),
      .out_valid_o(local_valid),
      .out_ready_i(local_pop),
      .out_data_o (local_head),
      .count_o    (local_count)
  );

  // Fill register loads, from the write-back buffer first. A victim
  // evicted one cycle ahead of the miss writes its data in the cycle this
  // read could happen, so the read waits for the entry's data. Good read
  // data skips its queue when nothing is ahead of it.
  assign r_error_in      = m_axi_rresp_i != AxiRespOkay;
  assign fill_load_free  = (!fill_valid_q || fill_take_i) && !local_read_q;
  assign local_pop       = fill_load_free && local_valid && wb_data_ready_i[local_head.index];
  assign r_pop_fill      = fill_load_free && !local_pop && r_valid && !r_head.error;
  assign r_direct        = fill_load_free && !local_pop && !r_valid && m_axi_rvalid_i && !r_error_in;
  assign fill_load       = local_read_q || r_pop_fill || r_direct;
  assign fill_load_slot  = local_read_q ? local_slot_q : r_pop_fill ? r_head.slot :
      slot_t'(m_axi_rid_i);

  // A failed read leaves a record and goes back to the address queue, where
  // it waits while stage 2 pushes a new read
  assign r_pop_error     = r_valid && r_head.error && !error_valid_q && !read_i;
  assign retry_read      = r_pop_error;
  assign r_pop           = r_pop_fill || r_pop_error;

  assign wb_read_o       = local_pop;
  assign wb_read_index_o = local_head.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_read_q <= 1'b0;
      local_slot_q <= '0;
      fill_valid_q <= 1'b0;
      fill_first_q <= 1'b0;
      fill_dirty_q <= 1'b0;
      fill_slot_q  <= '0;
    end else begin
      local_read_q <= local_pop;
      if (local_pop) begin
        local_slot_q <= local_head.slot;
      end
      if (fill_load) begin
        fill_valid_q <= 1'b1;
        fill_first_q <= 1'b1;
        fill_dirty_q <= 1'b0;
        fill_slot_q  <= fill_load_slot;
      end else if (fill_take_i) begin
        fill_valid_q <= 1'b0;
      end else if (early_take_i) begin
        fill_first_q <= 1'b0;
        fill_dirty_q <= early_applied;
      end
    end
  end

  // The early answer's write goes into the line before it is installed
  always_ff @(posedge clk_i) begin
    if (local_read_q) begin
      fill_data_q <= wb_read_data_i;
    end else if (r_pop_fill) begin
      fill_data_q <= r_head.data;
    end else if (r_direct) begin
      fill_data_q <= m_axi_rdata_i;
    end else if (early_take_i && early_applied) begin
      fill_data_q[early_waiter.index*MapEntryWidth+:MapEntryWidth] <= early_waiter.new_entry;
    end
  end

  // First waiter, read from the pool in the load cycle and again in every
  // cycle its answer waits, so it is on the pool's output while it waits
  assign early_wait    = fill_valid_q && fill_first_q;
  assign early_waiter  = pool_read_data;
  assign early_old     = fill_data_q[early_waiter.index*MapEntryWidth+:MapEntryWidth];

  always_comb begin
    unique case (early_waiter.op)
      MapUpdate: early_applied = 1'b1;
      MapCas:    early_applied = (early_old == early_waiter.expected);
      default:   early_applied = 1'b0;
    endcase
  end

  assign early_valid_o             = early_wait;
  assign early_waiter_o            = early_waiter;
  assign early_rsp_o.ctx           = early_waiter.ctx;
  assign early_rsp_o.lpn           = {line_q[fill_slot_q], early_waiter.index};
  assign early_rsp_o.old_entry     = early_old;
  assign early_rsp_o.applied       = early_applied;
  assign early_applied_o           = early_applied;
  assign early_change_o.old_entry  = early_old;
  assign early_change_o.new_entry  = early_waiter.new_entry;

  // The fill is offered once its first waiter has been answered
  assign fill_valid_o  = fill_valid_q && !fill_first_q;
  assign fill_slot_o   = fill_slot_q;
  assign fill_data_o   = fill_data_q;
  assign fill_dirty_o  = fill_dirty_q;

  // Read error record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_line_q  <= '0;
    end else if (r_pop_error) begin
      error_valid_q <= 1'b1;
      error_line_q  <= line_q[r_head.slot];
    end else if (error_ready_i) begin
      error_valid_q <= 1'b0;
    end
  end

  always_comb begin
    error_o      = '0;
    error_o.kind = ErrMapRead;
    error_o.lpn  = host_lpn_t'({error_line_q, entry_index_t'(0)});
  end

  assign error_valid_o = error_valid_q;

  `AQF_ASSERT_HANDSHAKE(miss_ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o},
                        clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(miss_arvalid_known, m_axi_arvalid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(miss_rready_known, m_axi_rready_o, clk_i, rst_ni)
  `AQF_ASSERT(miss_alloc_free, !alloc_i || free_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(miss_append_room, !append_i || pool_found, clk_i, rst_ni)
  `AQF_ASSERT(miss_append_active,
              !append_i || active_q[append_slot_i] || (alloc_i && (append_slot_i == free_slot_o)),
              clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(miss_ready_push, ready_push, !ready_in_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(miss_ar_push, read_i && !ar_direct, !ar_in_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(miss_local_push, local_i, !local_in_ready, clk_i, rst_ni)
  `AQF_ASSERT(
      miss_rid_reading,
      !m_axi_rvalid_i || (active_q[slot_t'(m_axi_rid_i)] && !no_way_q[slot_t'(m_axi_rid_i)]),
      clk_i, rst_ni)
  `AQF_ASSERT(miss_rlast, !m_axi_rvalid_i || m_axi_rlast_i, clk_i, rst_ni)
  `AQF_ASSERT(miss_replay_current,
              !replay_done_i || (current_valid_q && (replay_done_slot_i == current_q)), clk_i,
              rst_ni)
  `AQF_ASSERT(miss_take_staged, !replay_take_i || stage_valid_q, clk_i, rst_ni)
  `AQF_ASSERT(miss_early_has_waiter, !early_take_i || (count_q[fill_slot_q] != '0), clk_i, rst_ni)
  `AQF_ASSERT(miss_early_waiting, !early_take_i || early_wait, clk_i, rst_ni)
  `AQF_ASSERT(miss_fill_answered, !fill_take_i || (fill_valid_q && !fill_first_q), clk_i, rst_ni)
  `AQF_ASSERT(miss_pool_count, 32'(pool_free_count_q) <= Waiters, clk_i, rst_ni)
  `AQF_ASSERT(miss_retry_no_direct, !retry_read || !(read_i && !ar_direct), clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(miss_error, error_valid_o, error_ready_i, error_o, clk_i, rst_ni)
  `AQF_ASSERT(miss_fill_not_current,
              !fill_valid_q || !current_valid_q || (fill_slot_q != current_q), clk_i, rst_ni)
  `AQF_ASSERT(miss_one_release, !(filled_i && replay_done_i), clk_i, rst_ni)
  `AQF_ASSERT(
      miss_used_range,
      used_q <= SlotCountWidth'(MissSlots) && used_other_q <= SlotCountWidth'(OtherMissSlots),
      clk_i, rst_ni)

endmodule
