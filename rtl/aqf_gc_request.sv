// Victim request and latch of one GC victim context. A request stays up
// once raised, so a victim that arrives after GC has stopped asking is
// still collected.

`include "aqf_assert.svh"

module aqf_gc_request (
    input logic clk_i,
    input logic rst_ni,

    input logic want_i,
    input logic hold_i,

    output logic victim_req_valid_o,
    input  logic victim_req_ready_i,
    input  logic victim_valid_i,
    output logic victim_ready_o,

    input  logic done_i,
    output logic latch_o,
    output logic awaiting_o,
    output logic collecting_o
);

  logic asking_q;
  logic awaiting_q;
  logic collecting_q;
  logic latch;

  assign latch = victim_valid_i && victim_ready_o;
  assign victim_ready_o = awaiting_q && !hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asking_q     <= 1'b0;
      awaiting_q   <= 1'b0;
      collecting_q <= 1'b0;
    end else begin
      if (asking_q) begin
        if (victim_req_ready_i) begin
          asking_q   <= 1'b0;
          awaiting_q <= 1'b1;
        end
      end else if (want_i && !hold_i && !awaiting_q && !collecting_q) begin
        asking_q <= 1'b1;
      end
      if (latch) begin
        awaiting_q   <= 1'b0;
        collecting_q <= 1'b1;
      end else if (done_i) begin
        collecting_q <= 1'b0;
      end
    end
  end

  assign victim_req_valid_o = asking_q;
  assign latch_o            = latch;
  assign awaiting_o         = awaiting_q;
  assign collecting_o       = collecting_q;

  `AQF_ASSERT(gc_request_victim_awaited, victim_valid_i |-> (awaiting_q || collecting_q), clk_i,
              rst_ni)
  `AQF_ASSERT(gc_request_one_state, !(asking_q && (awaiting_q || collecting_q)), clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_request_req, victim_req_valid_o, victim_req_ready_i, 1'b0, clk_i, rst_ni)

endmodule
