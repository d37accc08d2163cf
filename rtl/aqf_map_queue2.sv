// Flop FIFO with two push ports and one valid/ready output. In a cycle where
// both ports push, port 0 goes in ahead of port 1. The map engine uses it
// where an early fill result meets a pipeline result in one cycle, and its
// producers reserve the space, so a push never meets a full queue.

`include "aqf_assert.svh"

module aqf_map_queue2 #(
    parameter type T = logic,
    parameter int unsigned Depth = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic first_valid_i,
    input T     first_i,
    input logic second_valid_i,
    input T     second_i,

    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  T                      mem_q     [Depth];
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  pop;
  logic [  PtrWidth-1:0] second_ptr;
  logic [CountWidth-1:0] pushes;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign pop         = out_valid_o && out_ready_i;
  assign pushes      = CountWidth'(first_valid_i) + CountWidth'(second_valid_i);

  // Port 1 lands behind port 0 when both push
  assign second_ptr  = first_valid_i ? next_ptr(wr_ptr_q) : wr_ptr_q;

  always_ff @(posedge clk_i) begin
    if (first_valid_i) begin
      mem_q[wr_ptr_q] <= first_i;
    end
    if (second_valid_i) begin
      mem_q[second_ptr] <= second_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (second_valid_i) begin
        wr_ptr_q <= next_ptr(second_ptr);
      end else if (first_valid_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      count_q <= count_q + pushes - CountWidth'(pop);
    end
  end

  `AQF_ASSERT(queue2_room, 32'(count_q) + 32'(pushes) <= Depth, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(queue2_out, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(queue2_valid_known, out_valid_o, clk_i, rst_ni)

endmodule
