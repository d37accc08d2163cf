// Segments of the no-way queue entries and the match stage of the /C tag
// pipeline. The operation in the match stage is compared against every
// waiting segment and the match vector is registered for the tag stage. A
// push or pop that the tag stage makes in the same cycle is forwarded into
// the registered vector, so the tag stage sees the queue as it is.

`include "aqf_assert.svh"

module aqf_mapc_match
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Match stage
    input segment_t match_segment_i,

    // Tag stage
    input  logic     tag_valid_i,
    input  segment_t tag_segment_i,
    input  logic     push_i,
    input  logic     pop_i,
    output logic     waiting_o
);

  localparam int unsigned ParkPtrWidth = $clog2(ParkDepth);

  logic     [   ParkDepth-1:0] wait_valid_q;
  segment_t                    wait_segment_q[ParkDepth];
  logic     [ParkPtrWidth-1:0] push_ptr_q;
  logic     [ParkPtrWidth-1:0] pop_ptr_q;
  logic     [   ParkDepth-1:0] match_d;
  logic     [   ParkDepth-1:0] match_q;

  function automatic logic [ParkPtrWidth-1:0] park_next(logic [ParkPtrWidth-1:0] ptr);
    return (ptr == ParkPtrWidth'(ParkDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Waiting segments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
      push_ptr_q   <= '0;
      pop_ptr_q    <= '0;
      for (int unsigned index = 0; index < ParkDepth; index++) begin
        wait_segment_q[index] <= '0;
      end
    end else begin
      if (push_i) begin
        wait_valid_q[push_ptr_q]   <= 1'b1;
        wait_segment_q[push_ptr_q] <= tag_segment_i;
        push_ptr_q                 <= park_next(push_ptr_q);
      end
      if (pop_i) begin
        wait_valid_q[pop_ptr_q] <= 1'b0;
        pop_ptr_q               <= park_next(pop_ptr_q);
      end
    end
  end

  // Match stage compare with the tag stage's push and pop forwarded
  always_comb begin
    for (int unsigned index = 0; index < ParkDepth; index++) begin
      match_d[index] = wait_valid_q[index] && (wait_segment_q[index] == match_segment_i) &&
                       !(pop_i && (pop_ptr_q == ParkPtrWidth'(index)));
      if (push_i && (push_ptr_q == ParkPtrWidth'(index)) && (tag_segment_i == match_segment_i)) begin
        match_d[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q <= match_d;
    end
  end

  assign waiting_o = |match_q;

`ifndef SYNTHESIS
  // The compare made a cycle late, for the check only
  logic [ParkDepth-1:0] match_now;

  always_comb begin
    for (int unsigned index = 0; index < ParkDepth; index++) begin
      match_now[index] = wait_valid_q[index] && (wait_segment_q[index] == tag_segment_i);
    end
  end

  `AQF_ASSERT(match_still_valid, !tag_valid_i || (match_q == match_now), clk_i, rst_ni)
  `AQF_ASSERT(match_only_valid, (match_q & ~wait_valid_q) == '0, clk_i, rst_ni)
`endif
  `AQF_ASSERT(pop_only_valid, !pop_i || wait_valid_q[pop_ptr_q], clk_i, rst_ni)
  `AQF_ASSERT(push_only_free,
              !push_i || !wait_valid_q[push_ptr_q] || pop_i && (pop_ptr_q == push_ptr_q), clk_i,
              rst_ni)

endmodule
