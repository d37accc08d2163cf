// Unit and event counters of the registers, with the write-amplification
// figure taken from a snapshot of the host and NAND unit counts

`include "aqf_assert.svh"

module aqf_regs_count
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Events
    input logic                 host_unit_placed_i,
    input logic   [Streams-1:0] stream_unit_placed_i,
    input count_t               nand_units_programmed_i,
    input logic                 erase_refused_i,
    input logic                 gc_lost_i,

    // Counts
    output logic [63:0] host_units_o,
    output logic [63:0] nand_units_o,
    output logic [31:0] erase_refused_o,
    output logic [31:0] gc_lost_o,
    output logic [31:0] stream_units_o [Streams],

    // Write amplification
    input  logic        wa_start_i,
    output logic        wa_busy_o,
    output logic        wa_valid_o,
    output logic        wa_saturated_o,
    output logic [31:0] wa_quotient_o
);

  logic [63:0] host_units_q;
  logic [63:0] nand_units_q;
  logic [31:0] erase_refused_q;
  logic [31:0] gc_lost_q;
  logic [31:0] stream_units_q  [Streams];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_units_q    <= '0;
      nand_units_q    <= '0;
      erase_refused_q <= '0;
      gc_lost_q       <= '0;
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        stream_units_q[stream] <= '0;
      end
    end else begin
      if (host_unit_placed_i) begin
        host_units_q <= host_units_q + 64'd1;
      end
      nand_units_q <= nand_units_q + 64'(nand_units_programmed_i);
      if (erase_refused_i) begin
        erase_refused_q <= erase_refused_q + 32'd1;
      end
      if (gc_lost_i) begin
        gc_lost_q <= gc_lost_q + 32'd1;
      end
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        if (stream_unit_placed_i[stream]) begin
          stream_units_q[stream] <= stream_units_q[stream] + 32'd1;
        end
      end
    end
  end

  assign host_units_o    = host_units_q;
  assign nand_units_o    = nand_units_q;
  assign erase_refused_o = erase_refused_q;
  assign gc_lost_o       = gc_lost_q;
  assign stream_units_o  = stream_units_q;

  // Write amplification, NAND units * 2^16 / host units
  aqf_regs_wa u_wa (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (wa_start_i),
      .host_units_i(host_units_q),
      .nand_units_i(nand_units_q),
      .busy_o      (wa_busy_o),
      .valid_o     (wa_valid_o),
      .saturated_o (wa_saturated_o),
      .quotient_o  (wa_quotient_o)
  );

  `AQF_ASSERT_KNOWN(regs_count_wa_known, {wa_busy_o, wa_valid_o}, clk_i, rst_ni)

endmodule
