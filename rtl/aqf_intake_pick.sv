// Round-robin pick of one request among many, with a prefix-OR tree

`include "aqf_assert.svh"

module aqf_intake_pick #(
    parameter int unsigned Width = 256,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] request_i,
    input  logic                  advance_i,
    output logic                  valid_o,
    output logic [     Width-1:0] grant_o,
    output logic [IndexWidth-1:0] index_o
);

  logic [IndexWidth-1:0] last_q;
  logic [     Width-1:0] above_last;
  logic [     Width-1:0] upper;
  logic [     Width-1:0] lower_grant;
  logic [     Width-1:0] upper_grant;

  // Lowest set bit of a vector as a one-hot, log depth
  function automatic logic [Width-1:0] lowest(logic [Width-1:0] vector);
    logic [Width-1:0] prefix;
    prefix = vector;
    for (int unsigned shift = 1; shift < Width; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return vector & ~(prefix << 1);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      above_last[i] = (IndexWidth'(i) > last_q);
    end
  end

  // Requests above the last grant first, then wrap
  assign upper       = request_i & above_last;
  assign upper_grant = lowest(upper);
  assign lower_grant = lowest(request_i);
  assign grant_o     = (upper != '0) ? upper_grant : lower_grant;
  assign valid_o     = (request_i != '0);

  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (grant_o[i]) begin
        index_o = index_o | IndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IndexWidth'(Width - 1);
    end else if (valid_o && advance_i) begin
      last_q <= index_o;
    end
  end

  `AQF_ASSERT(pick_onehot, $onehot0(grant_o), clk_i, rst_ni)
  `AQF_ASSERT(pick_in_request, (grant_o & ~request_i) == '0, clk_i, rst_ni)
  `AQF_ASSERT(pick_when_valid, valid_o == (grant_o != '0), clk_i, rst_ni)

endmodule
