// One entry bank of the map cache data array. Updates land in a small write
// buffer that drains into the one-port RAM whenever the pipeline leaves the
// bank idle, and reads see the buffer through forwarding. The RAM's inputs
// come straight from this bank's own registers, loaded in stage 2 for the
// access of stage 3. A fill drops any buffered write to the same line, which
// can only belong to the line it replaces.

`include "aqf_assert.svh"

module aqf_map_bank
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Access of stage 3, decided in stage 2
    input logic        read_i,
    input logic        fill_i,
    input line_index_t addr_i,
    input map_entry_t  fill_data_i,

    // Read data of stage 4
    output map_entry_t read_data_o,

    // Update write, stage 4
    input logic        push_i,
    input logic        push_maybe_i,
    input line_index_t push_addr_i,
    input map_entry_t  push_data_i,

    output logic high_o
);

  localparam int unsigned BufferIndexWidth = $clog2(BankBufferDepth);
  localparam int unsigned BufferCountWidth = $clog2(BankBufferDepth + 1);

  logic        [ BankBufferDepth-1:0] valid_q;
  line_index_t                        addr_q          [BankBufferDepth];
  map_entry_t                         data_q          [BankBufferDepth];
  line_index_t                        read_addr_q;

  logic        [ BankBufferDepth-1:0] push_match;
  logic        [ BankBufferDepth-1:0] read_match;
  logic        [ BankBufferDepth-1:0] fill_match;
  logic                               push_hit;
  logic        [BufferIndexWidth-1:0] push_slot;
  logic        [BufferIndexWidth-1:0] free_slot;
  logic                               free_found;
  logic        [BufferCountWidth-1:0] count;

  // Drain, picked one cycle ahead of its RAM write
  logic                               drain_pick;
  logic        [BufferIndexWidth-1:0] drain_pick_slot;
  logic                               draining_q;
  logic        [BufferIndexWidth-1:0] draining_slot_q;
  logic                               renewed_q;
  logic                               renewed_now;

  // RAM inputs, straight from registers
  logic                               ram_req_q;
  logic                               ram_we_q;
  logic                               ram_read_q;
  logic                               ram_fill_q;
  line_index_t                        ram_addr_q;
  map_entry_t                         ram_wdata_q;
  map_entry_t                         ram_rdata;

  // Address matches
  always_comb begin
    for (int i = 0; i < BankBufferDepth; i++) begin
      push_match[i] = valid_q[i] && (addr_q[i] == push_addr_i);
      read_match[i] = valid_q[i] && (addr_q[i] == read_addr_q);
      fill_match[i] = valid_q[i] && (addr_q[i] == ram_addr_q);
    end
  end

  // Free and drain picks
  always_comb begin
    push_hit        = |push_match;
    push_slot       = '0;
    free_slot       = '0;
    free_found      = 1'b0;
    drain_pick      = 1'b0;
    drain_pick_slot = '0;
    count           = '0;
    for (int i = BankBufferDepth - 1; i >= 0; i--) begin
      if (push_match[i]) begin
        push_slot = BufferIndexWidth'(i);
      end
      if (!valid_q[i]) begin
        free_slot  = BufferIndexWidth'(i);
        free_found = 1'b1;
      end
      if (valid_q[i] && !(draining_q && (draining_slot_q == BufferIndexWidth'(i))) &&
          !(ram_fill_q && fill_match[i])) begin
        drain_pick      = !read_i && !fill_i;
        drain_pick_slot = BufferIndexWidth'(i);
      end
      count = count + BufferCountWidth'(valid_q[i]);
    end
    if (!push_hit) begin
      push_slot = free_slot;
    end
  end

  // Counts a possible write of this cycle, because the arbiter decides the
  // next cycle's issue from it
  assign high_o = (count + BufferCountWidth'(push_maybe_i)) >= BufferCountWidth'(BankBufferHigh);

  // RAM port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q  <= 1'b0;
      ram_we_q   <= 1'b0;
      ram_read_q <= 1'b0;
      ram_fill_q <= 1'b0;
    end else begin
      ram_req_q  <= read_i || fill_i || drain_pick;
      ram_we_q   <= !read_i;
      ram_read_q <= read_i;
      ram_fill_q <= fill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_addr_q  <= (read_i || fill_i) ? addr_i : addr_q[drain_pick_slot];
    ram_wdata_q <= fill_i ? fill_data_i : data_q[drain_pick_slot];
  end

  aqf_ram_1p #(
      .Depth(CacheLines),
      .Width(MapEntryWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
    end else if (ram_read_q) begin
      read_addr_q <= ram_addr_q;
    end
  end

  // Forwarding
  always_comb begin
    read_data_o = ram_rdata;
    for (int i = 0; i < BankBufferDepth; i++) begin
      if (read_match[i]) begin
        read_data_o = data_q[i];
      end
    end
  end

  // Buffer entries. A drained entry leaves at the end of its RAM write
  // unless a newer write of the same line has landed in it since the pick.
  // A fill drops every buffered write of its line, which can only belong to
  // the line it replaces.
  assign renewed_now = push_i && (push_slot == draining_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      draining_q      <= 1'b0;
      draining_slot_q <= '0;
      renewed_q       <= 1'b0;
    end else if (clear_i) begin
      valid_q    <= '0;
      draining_q <= 1'b0;
      renewed_q  <= 1'b0;
    end else begin
      draining_q <= drain_pick;
      if (drain_pick) begin
        draining_slot_q <= drain_pick_slot;
      end
      renewed_q <= drain_pick && push_i && (push_slot == drain_pick_slot);
      if (draining_q && !renewed_q && !renewed_now) begin
        valid_q[draining_slot_q] <= 1'b0;
      end
      if (ram_fill_q) begin
        valid_q <= valid_q & ~fill_match;
      end
      if (push_i) begin
        valid_q[push_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      addr_q[push_slot] <= push_addr_i;
      data_q[push_slot] <= push_data_i;
    end
  end

  `AQF_ASSERT(bank_push_expected, !push_i || push_maybe_i, clk_i, rst_ni)
  `AQF_ASSERT(bank_push_room, !push_i || push_hit || free_found, clk_i, rst_ni)
  `AQF_ASSERT(bank_one_access, !(read_i && fill_i), clk_i, rst_ni)
  `AQF_ASSERT(bank_push_not_filled, !(push_i && ram_fill_q && (push_addr_i == ram_addr_q)), clk_i,
              rst_ni)
  `AQF_ASSERT(bank_unique_addr, $onehot0(push_match), clk_i, rst_ni)
  `AQF_ASSERT(bank_drain_alone, !draining_q || !(ram_read_q || ram_fill_q), clk_i, rst_ni)

endmodule
