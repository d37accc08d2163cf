// Pending lookup of the read router. The first stage holds the request and
// sends its PUA to every channel slice, and the slice of its channel compares
// it with its headers, so a hit is known two cycles after acceptance. A hit
// queues a copy at the channel's unit store and waits in the stage for room
// there, and a miss never waits for it.

`include "aqf_assert.svh"

module aqf_alloc_lookup
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic            pend_lookup_valid_i,
    output logic            pend_lookup_ready_o,
    input  pending_lookup_t pend_lookup_i,
    output logic            pend_result_valid_o,
    input  logic            pend_result_ready_i,
    output pending_result_t pend_result_o,

    // Compare results of the channel slices
    output pua_t                look_pua_o,
    input  logic [Channels-1:0] match_i,

    // Copies to the channel stores
    output logic       [Channels-1:0] copy_valid_o,
    input  logic       [Channels-1:0] copy_room_i,
    output host_dest_t                copy_dest_o
);

  logic            look_valid_q;
  pending_lookup_t look_q;
  logic            result_valid_q;
  pending_result_t result_q;
  logic            result_free;
  logic            look_room;
  logic            look_advance;
  channel_t        look_channel;
  logic            match_any;

  // Stage control
  assign look_channel = die_channel(look_q.pua.die);
  assign look_room    = copy_room_i[look_channel];
  assign result_free  = !result_valid_q || pend_result_ready_i;
  assign look_advance = look_valid_q && result_free && (look_room || !match_any);

  // The ready leaves the compare out and asks for copy room whatever the
  // lookup in the stage is, to keep the slices' compare off the path to the
  // read router and the map result pop. A miss that leaves without room
  // therefore leaves the stage empty for one cycle.
  assign pend_lookup_ready_o = enable_i && (!look_valid_q || (result_free && look_room));

  // Each slice compares the PUA with its own headers
  assign look_pua_o = look_q.pua;
  assign match_any  = match_i[look_channel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q   <= 1'b0;
      look_q         <= '0;
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      if (pend_lookup_valid_i && pend_lookup_ready_o) begin
        look_valid_q <= 1'b1;
        look_q       <= pend_lookup_i;
      end else if (look_advance) begin
        look_valid_q <= 1'b0;
      end

      // The result is loaded whenever its register is free, so that only
      // its valid bit waits for the compare
      if (look_valid_q && result_free) begin
        result_q <= '{hit: match_any, pua: look_q.pua, dest: look_q.dest};
      end
      if (look_advance) begin
        result_valid_q <= 1'b1;
      end else if (pend_result_ready_i) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  assign pend_result_valid_o = result_valid_q;
  assign pend_result_o       = result_q;

  always_comb begin
    copy_valid_o = '0;
    copy_valid_o[look_channel] = look_advance && match_any;
  end
  assign copy_dest_o = look_q.dest;

  `AQF_ASSERT_HANDSHAKE(lookup_result, pend_result_valid_o, pend_result_ready_i, pend_result_o,
                        clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(lookup_result_valid_known, pend_result_valid_o, clk_i, rst_ni)

endmodule
