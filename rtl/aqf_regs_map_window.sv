// Indirect window of the registers onto the map engine: one lookup, update
// or compare-and-swap per MAP_CTRL.GO. The answer leaves the old entry in
// MAP_DATA and the applied flag in MAP_CTRL.

`include "aqf_assert.svh"

module aqf_regs_map_window
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register writes
    input logic        ctrl_write_i,
    input logic        lpn_write_i,
    input logic        data_write_i,
    input logic        expected_write_i,
    input logic [31:0] wdata_i,

    // Register contents
    output logic        write_o,
    output logic        cas_o,
    output logic        busy_o,
    output logic        applied_o,
    output logic [31:0] lpn_o,
    output logic [31:0] data_o,
    output logic [31:0] expected_o,

    // Map access
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    // Only the old entry and the applied flag come back to software
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t map_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic        map_write_q;
  logic        map_cas_q;
  logic        map_busy_q;
  logic        map_issued_q;
  logic        map_applied_q;
  logic [31:0] map_lpn_q;
  logic [31:0] map_data_q;
  logic [31:0] map_expected_q;

  assign map_req_valid_o     = map_busy_q && !map_issued_q;
  assign map_req_o.op        = map_cas_q ? MapCas : (map_write_q ? MapUpdate : MapLookup);
  assign map_req_o.lpn       = lpn_t'(map_lpn_q);
  assign map_req_o.new_entry = map_data_q;
  assign map_req_o.expected  = map_expected_q;
  assign map_req_o.ctx       = '0;
  assign map_rsp_ready_o     = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_write_q    <= 1'b0;
      map_cas_q      <= 1'b0;
      map_busy_q     <= 1'b0;
      map_issued_q   <= 1'b0;
      map_applied_q  <= 1'b0;
      map_lpn_q      <= '0;
      map_data_q     <= '0;
      map_expected_q <= '0;
    end else begin
      if (map_busy_q) begin
        if (map_req_valid_o && map_req_ready_i) begin
          map_issued_q <= 1'b1;
        end
        if (map_rsp_valid_i) begin
          map_busy_q    <= 1'b0;
          map_issued_q  <= 1'b0;
          map_data_q    <= map_rsp_i.old_entry;
          map_applied_q <= map_rsp_i.applied;
        end
      end else if (ctrl_write_i) begin
        map_write_q <= wdata_i[0];
        map_cas_q   <= wdata_i[1];
        map_busy_q  <= wdata_i[31];
      end else if (lpn_write_i) begin
        map_lpn_q <= wdata_i;
      end else if (data_write_i) begin
        map_data_q <= wdata_i;
      end else if (expected_write_i) begin
        map_expected_q <= wdata_i;
      end
    end
  end

  assign write_o    = map_write_q;
  assign cas_o      = map_cas_q;
  assign busy_o     = map_busy_q;
  assign applied_o  = map_applied_q;
  assign lpn_o      = map_lpn_q;
  assign data_o     = map_data_q;
  assign expected_o = map_expected_q;

  `AQF_ASSERT_HANDSHAKE(regs_map_req, map_req_valid_o, map_req_ready_i, map_req_o, clk_i, rst_ni)
  `AQF_ASSERT(regs_map_rsp_expected, map_rsp_valid_i |-> map_busy_q, clk_i, rst_ni)
  `AQF_ASSERT(regs_map_one_write, $onehot0({ctrl_write_i, lpn_write_i, data_write_i,
                                            expected_write_i}), clk_i, rst_ni)

endmodule
