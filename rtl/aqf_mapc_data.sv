// Segment RAM of the map engine /C, one row per 32-byte word of a line. The
// requests are registered in front of the macros, so read data arrives two
// cycles after the read request. A read sees the writes requested at least
// one cycle before it.

`include "aqf_assert.svh"

module aqf_mapc_data
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reads, the entry access first
    input  logic       exec_rd_en_i,
    input  data_addr_t exec_rd_addr_i,
    input  logic       copy_rd_valid_i,
    output logic       copy_rd_ready_o,
    input  data_addr_t copy_rd_addr_i,
    output data_word_t rd_data_o,

    // Writes, the entry access first
    input  logic       exec_wr_en_i,
    input  data_addr_t exec_wr_addr_i,
    input  data_word_t exec_wr_data_i,
    input  logic       load_wr_valid_i,
    output logic       load_wr_ready_o,
    input  data_addr_t load_wr_addr_i,
    input  data_word_t load_wr_data_i
);

  logic       rd_en;
  data_addr_t rd_addr;
  logic       wr_en;
  data_addr_t wr_addr;
  data_word_t wr_data;

  assign copy_rd_ready_o = !exec_rd_en_i;
  assign rd_en           = exec_rd_en_i || copy_rd_valid_i;
  assign rd_addr         = exec_rd_en_i ? exec_rd_addr_i : copy_rd_addr_i;

  assign load_wr_ready_o = !exec_wr_en_i;
  assign wr_en           = exec_wr_en_i || load_wr_valid_i;
  assign wr_addr         = exec_wr_en_i ? exec_wr_addr_i : load_wr_addr_i;
  assign wr_data         = exec_wr_en_i ? exec_wr_data_i : load_wr_data_i;

  // No address flop drives more than 64 macro pins
  aqf_ram_2p_tiles #(
      .Depth       (DataDepth),
      .Width       (BufDataWidth),
      .InputReg    (1'b1),
      .MaxMacroPins(64)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data_o)
  );

  `AQF_ASSERT_KNOWN(data_rd_en_known, rd_en, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(data_wr_en_known, wr_en, clk_i, rst_ni)

endmodule
