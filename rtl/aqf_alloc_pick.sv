// Stream pick of the placement stage. A stream may place when its
// superblock is open, it has a unit or a pad or summary beat to place, and
// its die has a free slot, store room and summary handles. One eligible
// stream is picked round-robin each cycle. We also pick the next stream to
// ask for a superblock, and search each stream's next good die a cycle ahead.

`include "aqf_assert.svh"

module aqf_alloc_pick
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Stream state
    input  logic        open_i     [Streams],
    input  logic        empty_i    [Streams],
    input  block_mask_t good_i     [Streams],
    input  die_t        die_i      [Streams],
    input  logic        filling_i  [Streams],
    input  logic        summary_i  [Streams],
    input  logic        pad_i      [Streams],
    output die_t        first_die_o[Streams],
    output die_t        next_die_o [Streams],
    output logic        next_wrap_o[Streams],

    // Unit sources
    input logic host_valid_i,
    input logic host_cold_i,
    input logic host_pace_ok_i,
    input logic host_sb_ok_i,
    input logic gc_sb_ok_i,
    input logic gc_valid_i,
    input logic reunit_valid_i,
    input logic map_valid_i,

    // Conditions of each stream
    input logic                  push_room_i,
    input logic                  credit_ok_i,
    input logic    [Streams-1:0] walk_waiting_i,
    input logic                  walk_active_i,
    input stream_t               walk_stream_i,
    input die_t                  walk_die_i,
    input logic                  start_ok_i    [Streams],
    input logic                  room_i        [Streams],
    input logic                  table_busy_i,
    input logic    [Streams-1:0] clear_hold_i,
    input logic    [Streams-1:0] clear_pad_i,
    input logic    [Streams-1:0] close_busy_i,
    input logic                  request_busy_i,

    output logic    fire_o,
    output stream_t pick_o,
    output logic    req_start_o,
    output stream_t req_pick_o
);

  function automatic plane_mask_t die_planes(block_mask_t mask, die_t die);
    return mask[int'(die)*Planes+:Planes];
  endfunction

  // Die search, registered one cycle ahead of use
  for (genvar s = 0; s < Streams; s++) begin : g_search
    die_t next_die_d;
    logic next_wrap_d;

    always_comb begin
      first_die_o[s] = '0;
      for (int d = Dies - 1; d >= 0; d--) begin
        if (die_planes(good_i[s], die_t'(d)) != '0) begin
          first_die_o[s] = die_t'(d);
        end
      end
    end

    always_comb begin
      next_die_d  = first_die_o[s];
      next_wrap_d = 1'b1;
      for (int d = Dies - 1; d >= 0; d--) begin
        if ((d > int'(die_i[s])) && (die_planes(good_i[s], die_t'(d)) != '0)) begin
          next_die_d  = die_t'(d);
          next_wrap_d = 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_die_o[s]  <= '0;
        next_wrap_o[s] <= 1'b1;
      end else begin
        next_die_o[s]  <= next_die_d;
        next_wrap_o[s] <= next_wrap_d;
      end
    end
  end

  // Eligible streams
  logic [Streams-1:0] eligible;
  logic [Streams-1:0] has_data;

  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      logic handles_ok;
      logic slot_ok;
      case (stream_e'(s))
        StreamHot:  has_data[s] = host_valid_i && !host_cold_i && host_pace_ok_i;
        StreamCold: has_data[s] = host_valid_i && host_cold_i && host_pace_ok_i;
        StreamGc:   has_data[s] = gc_valid_i || reunit_valid_i;
        StreamMap:  has_data[s] = map_valid_i;
        default:    has_data[s] = 1'b0;
      endcase
      handles_ok = !walk_waiting_i[s] ||
                   (walk_active_i && (walk_stream_i == stream_t'(s)) && (walk_die_i > die_i[s]));
      // A cursor on a die without a good plane waits for its skip
      slot_ok = filling_i[s] || (start_ok_i[s] && (die_planes(good_i[s], die_i[s]) != '0));
      eligible[s] = enable_i && ((stream_e'(s) == StreamMap) ? push_room_i : credit_ok_i) &&
                    open_i[s] && handles_ok && slot_ok && room_i[s] && !table_busy_i &&
                    !clear_hold_i[s] && !(clear_pad_i[s] && !pad_i[s] && !summary_i[s]) &&
                    (summary_i[s] || pad_i[s] || has_data[s]);
    end
  end

  // Round-robin pick
  stream_t last_q;

  always_comb begin
    logic found;
    found  = 1'b0;
    pick_o = '0;
    for (int unsigned offset = 1; offset <= Streams; offset++) begin
      int unsigned candidate;
      candidate = int'(last_q) + offset;
      if (candidate >= Streams) begin
        candidate = candidate - Streams;
      end
      if (!found && eligible[candidate]) begin
        found  = 1'b1;
        pick_o = stream_t'(candidate);
      end
    end
    fire_o = found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= stream_t'(Streams - 1);
    end else if (fire_o) begin
      last_q <= pick_o;
    end
  end

  // Next stream to ask for a superblock, the GC stream first
  always_comb begin
    logic found;
    found      = 1'b0;
    req_pick_o = '0;
    for (int s = Streams - 1; s >= 0; s--) begin
      if (empty_i[s] && has_data[s] && !close_busy_i[s] &&
          (((s == int'(StreamGc)) && gc_sb_ok_i) || (s == int'(StreamMap)) ||
           ((s != int'(StreamGc)) && host_sb_ok_i))) begin
        found      = 1'b1;
        req_pick_o = stream_t'(s);
      end
    end
    if (gc_valid_i && empty_i[StreamGc] && !close_busy_i[StreamGc] && gc_sb_ok_i) begin
      req_pick_o = stream_t'(StreamGc);
    end
    req_start_o = enable_i && found && !request_busy_i;
  end

endmodule
