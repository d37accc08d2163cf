// Write amplification divider of the registers: NAND units * 2^16 / host
// units, restoring, one quotient bit every two cycles. It runs on a snapshot
// of the two counters taken at the start.

`include "aqf_assert.svh"

module aqf_regs_wa (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic [63:0] host_units_i,
    input  logic [63:0] nand_units_i,
    output logic        busy_o,
    output logic        valid_o,
    output logic        saturated_o,
    output logic [31:0] quotient_o
);

  // 16 fraction bits
  localparam int unsigned WaFractionBits = 16;
  localparam int unsigned WaSteps = 64 + WaFractionBits;
  localparam int unsigned WaStepWidth = $clog2(WaSteps + 1);

  logic                   wa_busy_q;
  logic                   wa_valid_q;
  logic                   wa_saturated_q;
  logic                   wa_phase_q;
  logic [WaStepWidth-1:0] wa_step_q;
  logic [           63:0] wa_divisor_q;
  logic [           63:0] wa_dividend_q;
  logic [           63:0] wa_remainder_q;
  logic [           31:0] wa_quotient_q;
  logic [           31:0] wa_low_q;
  logic                   wa_borrow_q;
  logic [           64:0] wa_shifted;
  logic [           32:0] wa_low_diff;
  logic [           33:0] wa_high_diff;
  logic                   wa_fits;

  // Each quotient bit takes two cycles because the 64-bit trial subtract is
  // split at bit 32 to fit the 3.0 ns clock. A quotient past 32 bits, which
  // includes a host count of 0, saturates.
  assign wa_shifted   = {wa_remainder_q, wa_dividend_q[63]};
  assign wa_low_diff  = {1'b0, wa_shifted[31:0]} - {1'b0, wa_divisor_q[31:0]};
  assign wa_high_diff = {1'b0, wa_shifted[64:32]} - {2'b0, wa_divisor_q[63:32]} - 34'(wa_borrow_q);
  assign wa_fits      = !wa_high_diff[33];

  // Only the low 64 bits of a difference that fits are kept, because the
  // remainder stays below the divisor
  /* verilator lint_off UNUSEDSIGNAL */
  logic wa_high_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign wa_high_unused = wa_high_diff[32];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wa_busy_q      <= 1'b0;
      wa_valid_q     <= 1'b0;
      wa_saturated_q <= 1'b0;
      wa_phase_q     <= 1'b0;
      wa_step_q      <= '0;
      wa_divisor_q   <= '0;
      wa_dividend_q  <= '0;
      wa_remainder_q <= '0;
      wa_quotient_q  <= '0;
      wa_low_q       <= '0;
      wa_borrow_q    <= 1'b0;
    end else if (start_i) begin
      wa_busy_q      <= 1'b1;
      wa_valid_q     <= 1'b0;
      wa_saturated_q <= 1'b0;
      wa_phase_q     <= 1'b0;
      wa_step_q      <= '0;
      wa_divisor_q   <= host_units_i;
      wa_dividend_q  <= nand_units_i;
      wa_remainder_q <= '0;
      wa_quotient_q  <= '0;
    end else if (wa_busy_q) begin
      wa_phase_q <= !wa_phase_q;
      if (!wa_phase_q) begin
        wa_low_q    <= wa_low_diff[31:0];
        wa_borrow_q <= wa_low_diff[32];
      end else begin
        wa_remainder_q <= wa_fits ? {wa_high_diff[31:0], wa_low_q} : wa_shifted[63:0];
        wa_dividend_q  <= {wa_dividend_q[62:0], 1'b0};
        wa_quotient_q  <= {wa_quotient_q[30:0], wa_fits};
        wa_step_q      <= wa_step_q + 1'b1;
        if (wa_quotient_q[31]) begin
          wa_saturated_q <= 1'b1;
        end
        if (wa_step_q == WaStepWidth'(WaSteps - 1)) begin
          wa_busy_q  <= 1'b0;
          wa_valid_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o      = wa_busy_q;
  assign valid_o     = wa_valid_q;
  assign saturated_o = wa_saturated_q;
  assign quotient_o  = wa_quotient_q;

  `AQF_ASSERT(wa_step_bound, wa_step_q <= WaStepWidth'(WaSteps), clk_i, rst_ni)
  `AQF_ASSERT(wa_valid_idle, !(wa_busy_q && wa_valid_q), clk_i, rst_ni)

endmodule
