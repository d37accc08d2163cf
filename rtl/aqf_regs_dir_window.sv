// Indirect window of the registers onto the /C translation-page directory.
// Setting DIR_CTRL.GO sends one read or write to the directory, and the
// window stays busy until the directory answers. A read leaves the entry in
// DIR_DATA, and a write leaves the written value.

`include "aqf_assert.svh"

module aqf_regs_dir_window
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register writes
    input logic        ctrl_write_i,
    input logic        index_write_i,
    input logic        data_write_i,
    input logic [31:0] wdata_i,

    // Register contents
    output logic        write_o,
    output logic        busy_o,
    output logic [31:0] index_o,
    output logic [31:0] data_o,

    // Directory
    output logic              dir_req_valid_o,
    input  logic              dir_req_ready_i,
    output logic              dir_req_write_o,
    output logic       [31:0] dir_req_index_o,
    output map_entry_t        dir_req_wdata_o,
    input  logic              dir_rsp_valid_i,
    output logic              dir_rsp_ready_o,
    input  map_entry_t        dir_rsp_i
);

  logic        dir_write_q;
  logic        dir_busy_q;
  logic        dir_issued_q;
  logic [31:0] dir_index_q;
  logic [31:0] dir_data_q;

  assign dir_req_valid_o = dir_busy_q && !dir_issued_q;
  assign dir_req_write_o = dir_write_q;
  assign dir_req_index_o = dir_index_q;
  assign dir_req_wdata_o = dir_data_q;
  assign dir_rsp_ready_o = 1'b1;

  // The directory answers at the earliest one cycle after it takes the
  // request, so the answer never meets the request handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_write_q  <= 1'b0;
      dir_busy_q   <= 1'b0;
      dir_issued_q <= 1'b0;
      dir_index_q  <= '0;
      dir_data_q   <= '0;
    end else begin
      if (dir_busy_q) begin
        if (dir_req_valid_o && dir_req_ready_i) begin
          dir_issued_q <= 1'b1;
        end
        if (dir_rsp_valid_i && dir_issued_q) begin
          dir_busy_q   <= 1'b0;
          dir_issued_q <= 1'b0;
          if (!dir_write_q) begin
            dir_data_q <= dir_rsp_i;
          end
        end
      end else if (ctrl_write_i) begin
        dir_write_q <= wdata_i[0];
        dir_busy_q  <= wdata_i[31];
      end else if (index_write_i) begin
        dir_index_q <= wdata_i;
      end else if (data_write_i) begin
        dir_data_q <= wdata_i;
      end
    end
  end

  assign write_o = dir_write_q;
  assign busy_o  = dir_busy_q;
  assign index_o = dir_index_q;
  assign data_o  = dir_data_q;

  `AQF_ASSERT_HANDSHAKE(regs_dir_req, dir_req_valid_o, dir_req_ready_i, {
                        dir_req_write_o, dir_req_index_o, dir_req_wdata_o}, clk_i, rst_ni)
  `AQF_ASSERT(regs_dir_rsp_expected, dir_rsp_valid_i |-> dir_issued_q, clk_i, rst_ni)
  `AQF_ASSERT(regs_dir_one_write, $onehot0({ctrl_write_i, index_write_i, data_write_i}), clk_i,
              rst_ni)

endmodule
