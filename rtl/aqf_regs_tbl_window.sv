// Indirect window of the registers onto the block manager's tables. Setting
// TBL_CTRL.GO sends one request, and the window stays busy until its answer,
// which a read leaves in TBL_DATA.

`include "aqf_assert.svh"

module aqf_regs_tbl_window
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
    output logic [ 1:0] table_o,
    output logic [ 2:0] word_o,
    output logic        write_o,
    output logic        busy_o,
    output logic [31:0] index_o,
    output logic [31:0] data_o,

    // Block manager tables
    output logic     tbl_req_valid_o,
    input  logic     tbl_req_ready_i,
    output tbl_req_t tbl_req_o,
    input  logic     tbl_rsp_valid_i,
    input  tbl_rsp_t tbl_rsp_i
);

  logic [ 1:0] tbl_table_q;
  logic [ 2:0] tbl_word_q;
  logic        tbl_write_q;
  logic        tbl_busy_q;
  logic        tbl_issued_q;
  logic [31:0] tbl_index_q;
  logic [31:0] tbl_data_q;

  assign tbl_req_valid_o    = tbl_busy_q && !tbl_issued_q;
  assign tbl_req_o.table_id = table_e'(tbl_table_q);
  assign tbl_req_o.index    = superblock_t'(tbl_index_q);
  assign tbl_req_o.word     = tbl_word_q;
  assign tbl_req_o.write    = tbl_write_q;
  assign tbl_req_o.wdata    = tbl_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_table_q  <= '0;
      tbl_word_q   <= '0;
      tbl_write_q  <= 1'b0;
      tbl_busy_q   <= 1'b0;
      tbl_issued_q <= 1'b0;
      tbl_index_q  <= '0;
      tbl_data_q   <= '0;
    end else begin
      if (tbl_busy_q) begin
        if (tbl_req_valid_o && tbl_req_ready_i) begin
          tbl_issued_q <= 1'b1;
        end
        if (tbl_rsp_valid_i && (tbl_issued_q || tbl_req_ready_i)) begin
          tbl_busy_q   <= 1'b0;
          tbl_issued_q <= 1'b0;
          if (!tbl_write_q) begin
            tbl_data_q <= tbl_rsp_i.rdata;
          end
        end
      end else if (ctrl_write_i) begin
        tbl_table_q <= wdata_i[1:0];
        tbl_word_q  <= wdata_i[4:2];
        tbl_write_q <= wdata_i[8];
        tbl_busy_q  <= wdata_i[31];
      end else if (index_write_i) begin
        tbl_index_q <= wdata_i;
      end else if (data_write_i) begin
        tbl_data_q <= wdata_i;
      end
    end
  end

  assign table_o = tbl_table_q;
  assign word_o  = tbl_word_q;
  assign write_o = tbl_write_q;
  assign busy_o  = tbl_busy_q;
  assign index_o = tbl_index_q;
  assign data_o  = tbl_data_q;

  `AQF_ASSERT_HANDSHAKE(regs_tbl_req, tbl_req_valid_o, tbl_req_ready_i, tbl_req_o, clk_i, rst_ni)
  `AQF_ASSERT(regs_tbl_rsp_expected, tbl_rsp_valid_i |-> tbl_busy_q, clk_i, rst_ni)
  `AQF_ASSERT(regs_tbl_one_write, $onehot0({ctrl_write_i, index_write_i, data_write_i}), clk_i,
              rst_ni)

endmodule
