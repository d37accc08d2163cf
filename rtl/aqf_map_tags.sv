// Tag array of the map cache, one one-port RAM per way, with a small write
// buffer. Each RAM's address, write enable and data, and the enable of each
// of its macro rows, come straight from its own registers, loaded in the
// cycle before the access: a read for the operation being issued, else the
// drain of one buffered tag write.
// Stage 2 sees buffered writes by forwarding. The tags are never cleared,
// because a tag only counts where its valid bit in the set state is set.

`include "aqf_assert.svh"

module aqf_map_tags
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read of the operation being issued, done in stage 1
    input logic read_next_i,
    input set_t read_set_next_i,

    // Tags as of stage 2
    input  set_t      s2_set_i,
    output line_tag_t tags_o  [MapWays],

    // Tag write of stage 2
    input logic      push_i,
    input way_t      push_way_i,
    input line_tag_t push_tag_i,

    output logic high_o
);

  localparam int unsigned BufferIndexWidth = $clog2(TagBufferDepth);
  localparam int unsigned BufferCountWidth = $clog2(TagBufferDepth + 1);

  // Macro rows of one way, each a RAM of its own
  localparam int unsigned MacroThreshold = 4096;
  localparam int unsigned TagKind = aqf_ram_macro_pkg::best_1p(MapSets, LineTagWidth);
  localparam int unsigned TagMacroDepth = aqf_ram_macro_pkg::depth_1p(TagKind);
  localparam int unsigned RowDepth =
      ((MapSets * LineTagWidth <= MacroThreshold) || (MapSets <= TagMacroDepth)) ? MapSets :
      TagMacroDepth;
  localparam int unsigned Rows = MapSets / RowDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowAddrWidth = $clog2(RowDepth);

  // Write buffer
  logic      [  TagBufferDepth-1:0] valid_q;
  set_t                             set_q           [TagBufferDepth];
  way_t                             way_q           [TagBufferDepth];
  line_tag_t                        tag_q           [TagBufferDepth];
  logic      [  TagBufferDepth-1:0] push_match;
  logic      [BufferIndexWidth-1:0] push_slot;
  logic                             push_room;
  logic      [BufferCountWidth-1:0] count;

  // Drain, picked one cycle ahead of its RAM write
  logic                             drain_pick;
  logic      [BufferIndexWidth-1:0] drain_pick_slot;
  logic                             draining_q;
  logic      [BufferIndexWidth-1:0] draining_slot_q;
  logic                             renewed_q;
  logic                             renewed_now;

  // RAM inputs, one register set per way and an enable per macro row
  logic      [            Rows-1:0] ram_req_q       [       MapWays];
  logic      [         MapWays-1:0] ram_we_q;
  set_t                             ram_addr_q      [       MapWays];
  line_tag_t                        ram_wdata_q     [       MapWays];
  line_tag_t                        ram_rdata       [       MapWays];

  // Buffer slots
  always_comb begin
    push_slot = '0;
    push_room = 1'b0;
    count     = '0;
    for (int i = TagBufferDepth - 1; i >= 0; i--) begin
      push_match[i] = valid_q[i] && (set_q[i] == s2_set_i) && (way_q[i] == push_way_i);
      if (!valid_q[i]) begin
        push_slot = BufferIndexWidth'(i);
        push_room = 1'b1;
      end
      count = count + BufferCountWidth'(valid_q[i]);
    end
    for (int i = 0; i < TagBufferDepth; i++) begin
      if (push_match[i]) begin
        push_slot = BufferIndexWidth'(i);
      end
    end
  end

  // Counts the write of this cycle, because the arbiter decides the next
  // cycle's issue from it
  assign high_o = (count + BufferCountWidth'(push_i)) >= BufferCountWidth'(TagBufferHigh);

  // An entry is written to its RAM in the cycle after the pick and leaves
  // the buffer at the end of that cycle, unless a newer tag for the same way
  // and set has landed in it meanwhile
  always_comb begin
    drain_pick      = 1'b0;
    drain_pick_slot = '0;
    for (int i = TagBufferDepth - 1; i >= 0; i--) begin
      if (valid_q[i] && !(draining_q && (draining_slot_q == BufferIndexWidth'(i)))) begin
        drain_pick      = !read_next_i;
        drain_pick_slot = BufferIndexWidth'(i);
      end
    end
  end

  assign renewed_now = push_i && (push_slot == draining_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      draining_q      <= 1'b0;
      draining_slot_q <= '0;
      renewed_q       <= 1'b0;
    end else begin
      draining_q <= drain_pick;
      if (drain_pick) begin
        draining_slot_q <= drain_pick_slot;
      end
      renewed_q <= drain_pick && push_i && (push_slot == drain_pick_slot);
      if (draining_q && !renewed_q && !renewed_now) begin
        valid_q[draining_slot_q] <= 1'b0;
      end
      if (push_i) begin
        valid_q[push_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      set_q[push_slot] <= s2_set_i;
      way_q[push_slot] <= push_way_i;
      tag_q[push_slot] <= push_tag_i;
    end
  end

  // RAMs
  for (genvar w = 0; w < MapWays; w++) begin : g_ways
    logic                    drain_here;
    logic                    access;
    set_t                    access_set;
    logic [    RowWidth-1:0] access_row;
    logic [    RowWidth-1:0] out_row_q;
    line_tag_t               row_rdata  [Rows];

    assign drain_here = drain_pick && (way_q[drain_pick_slot] == way_t'(w));
    assign access     = read_next_i || drain_here;
    assign access_set = read_next_i ? read_set_next_i : set_q[drain_pick_slot];

    if (Rows > 1) begin : g_row
      assign access_row = RowWidth'(access_set >> RowAddrWidth);
    end else begin : g_one_row
      assign access_row = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_req_q[w] <= '0;
        ram_we_q[w]  <= 1'b0;
      end else begin
        for (int r = 0; r < Rows; r++) begin
          ram_req_q[w][r] <= access && (access_row == RowWidth'(r));
        end
        ram_we_q[w] <= !read_next_i;
      end
    end

    always_ff @(posedge clk_i) begin
      ram_addr_q[w]  <= access_set;
      ram_wdata_q[w] <= tag_q[drain_pick_slot];
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      aqf_ram_1p #(
          .Depth(RowDepth),
          .Width(LineTagWidth)
      ) u_tag (
          .clk_i  (clk_i),
          .req_i  (ram_req_q[w][r]),
          .we_i   (ram_we_q[w]),
          .addr_i (RowAddrWidth'(ram_addr_q[w])),
          .wdata_i(ram_wdata_q[w]),
          .rdata_o(row_rdata[r])
      );
    end

    // Row of the last read picks the output
    if (Rows > 1) begin : g_out_row
      always_ff @(posedge clk_i) begin
        if ((ram_req_q[w] != '0) && !ram_we_q[w]) begin
          out_row_q <= RowWidth'(ram_addr_q[w] >> RowAddrWidth);
        end
      end
    end else begin : g_one_out_row
      assign out_row_q = '0;
    end

    assign ram_rdata[w] = row_rdata[out_row_q];
  end

  // Forwarding of buffered writes to stage 2
  always_comb begin
    for (int w = 0; w < MapWays; w++) begin
      tags_o[w] = ram_rdata[w];
      for (int i = 0; i < TagBufferDepth; i++) begin
        if (valid_q[i] && (set_q[i] == s2_set_i) && (way_q[i] == way_t'(w))) begin
          tags_o[w] = tag_q[i];
        end
      end
    end
  end

  `AQF_ASSERT(tags_push_room, !push_i || push_room || (|push_match), clk_i, rst_ni)
  `AQF_ASSERT(tags_unique, $onehot0(push_match), clk_i, rst_ni)
  `AQF_ASSERT(tags_drain_valid, !draining_q || valid_q[draining_slot_q], clk_i, rst_ni)

endmodule
