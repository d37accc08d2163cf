// One entry bank of the map cache data array. Updates land in a small write
// buffer that drains into the one-port RAM whenever the pipeline leaves the
// bank idle, and reads see the buffer through forwarding. A fill writes the
// RAM directly and drops any buffered write to the same line, which can only
// belong to the line it replaces.

`include "aqf_assert.svh"

module aqf_map_bank
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Read or fill, pipeline stage 3
    input logic        read_i,
    input logic        fill_i,
    input line_index_t addr_i,
    input map_entry_t  fill_data_i,

    // Read data of the previous cycle, stage 4
    output map_entry_t read_data_o,

    // Update write, stage 4
    input logic        push_i,
    input line_index_t push_addr_i,
    input map_entry_t  push_data_i,

    output logic high_o
);

  localparam int unsigned BufferIndexWidth = $clog2(BankBufferDepth);
  localparam int unsigned BufferCountWidth = $clog2(BankBufferDepth + 1);

  logic        [ BankBufferDepth-1:0] valid_q;
  line_index_t                        addr_q      [BankBufferDepth];
  map_entry_t                         data_q      [BankBufferDepth];
  line_index_t                        read_addr_q;

  logic        [ BankBufferDepth-1:0] push_match;
  logic        [ BankBufferDepth-1:0] read_match;
  logic        [ BankBufferDepth-1:0] fill_match;
  logic                               push_hit;
  logic        [BufferIndexWidth-1:0] push_slot;
  logic        [BufferIndexWidth-1:0] free_slot;
  logic                               free_found;
  logic                               drain;
  logic        [BufferIndexWidth-1:0] drain_slot;
  logic        [BufferCountWidth-1:0] count;

  logic                               ram_req;
  logic                               ram_we;
  line_index_t                        ram_addr;
  map_entry_t                         ram_wdata;
  map_entry_t                         ram_rdata;

  // Address matches
  always_comb begin
    for (int i = 0; i < BankBufferDepth; i++) begin
      push_match[i] = valid_q[i] && (addr_q[i] == push_addr_i);
      read_match[i] = valid_q[i] && (addr_q[i] == read_addr_q);
      fill_match[i] = valid_q[i] && (addr_q[i] == addr_i);
    end
  end

  // Free and drain picks
  always_comb begin
    push_hit   = |push_match;
    push_slot  = '0;
    free_slot  = '0;
    free_found = 1'b0;
    drain_slot = '0;
    count      = '0;
    for (int i = BankBufferDepth - 1; i >= 0; i--) begin
      if (push_match[i]) begin
        push_slot = BufferIndexWidth'(i);
      end
      if (!valid_q[i]) begin
        free_slot  = BufferIndexWidth'(i);
        free_found = 1'b1;
      end
      if (valid_q[i]) begin
        drain_slot = BufferIndexWidth'(i);
      end
      count = count + BufferCountWidth'(valid_q[i]);
    end
    if (!push_hit) begin
      push_slot = free_slot;
    end
  end

  assign drain  = !read_i && !fill_i && (|valid_q);
  assign high_o = count >= BufferCountWidth'(BankBufferHigh);

  // RAM port
  assign ram_req   = read_i || fill_i || drain;
  assign ram_we    = fill_i || drain;
  assign ram_addr  = (read_i || fill_i) ? addr_i : addr_q[drain_slot];
  assign ram_wdata = fill_i ? fill_data_i : data_q[drain_slot];

  aqf_ram_1p #(
      .Depth(CacheLines),
      .Width(MapEntryWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
    end else if (read_i) begin
      read_addr_q <= addr_i;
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

  // Buffer entries. A push to the entry being drained keeps it, with the
  // newer data, so the drained value is overwritten later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      if (drain) begin
        valid_q[drain_slot] <= 1'b0;
      end
      if (fill_i) begin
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

  `AQF_ASSERT(bank_push_room, !push_i || push_hit || free_found, clk_i, rst_ni)
  `AQF_ASSERT(bank_one_access, !(read_i && fill_i), clk_i, rst_ni)
  `AQF_ASSERT(bank_push_not_filled, !(push_i && fill_i && (push_addr_i == addr_i)), clk_i, rst_ni)
  `AQF_ASSERT(bank_unique_addr, $onehot0(push_match), clk_i, rst_ni)

endmodule
