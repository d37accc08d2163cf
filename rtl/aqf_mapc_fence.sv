// Read fence of the /C segment loads. A load that has read the directory
// may still aim at a translation page that a write-back has since moved, so
// it counts against the read fence until its NAND read is in the die queue
// or it turns out to need none. Loads leave in the order they read the
// directory, so a leaving load is always taken from the older epoch first.

`include "aqf_assert.svh"

module aqf_mapc_fence #(
    parameter int unsigned CountWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic start_i,
    input  logic end_i,
    input  logic flip_i,
    output logic drained_o
);

  typedef logic [CountWidth-1:0] count_t;

  count_t old_q;
  count_t new_q;
  count_t total;

  assign total = old_q + new_q + count_t'(start_i) - count_t'(end_i);

  // A load that reads the directory in the flip cycle joins the old epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q <= '0;
      new_q <= '0;
    end else if (flip_i) begin
      old_q <= total;
      new_q <= '0;
    end else begin
      if (end_i && (old_q != '0)) begin
        old_q <= old_q - 1'b1;
        new_q <= new_q + count_t'(start_i);
      end else begin
        new_q <= new_q + count_t'(start_i) - count_t'(end_i);
      end
    end
  end

  assign drained_o = (old_q == '0);

  `AQF_ASSERT(mapc_fence_no_underflow, end_i |-> ((old_q != '0) || (new_q != '0) || start_i),
              clk_i, rst_ni)
  `AQF_ASSERT(mapc_fence_no_overflow, !(&total && start_i && !end_i), clk_i, rst_ni)

endmodule
