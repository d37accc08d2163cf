// RAM with one read and one write port and a register in front of every
// bank. The row enables are decoded before that register, so every macro pin
// is driven straight from a flop. Read data arrives two cycles after the read
// request. A read sees the writes requested at least one cycle before it,
// and a read and a write requested in the same cycle get the old data.

module aqf_ram_2p_reg #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  localparam int unsigned MacroThreshold = 4096;

  if (Depth * Width <= MacroThreshold) begin : g_flops
    logic                 wr_en_q;
    logic [AddrWidth-1:0] wr_addr_q;
    logic [    Width-1:0] wr_data_q;
    logic                 rd_en_q;
    logic [AddrWidth-1:0] rd_addr_q;

    // Input register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_en_q <= 1'b0;
        rd_en_q <= 1'b0;
      end else begin
        wr_en_q <= wr_en_i;
        rd_en_q <= rd_en_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        wr_addr_q <= wr_addr_i;
        wr_data_q <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_addr_q <= rd_addr_i;
      end
    end

    // Array
    aqf_ram_2p #(
        .Depth(Depth),
        .Width(Width)
    ) u_array (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_q),
        .wr_addr_i(wr_addr_q),
        .wr_data_i(wr_data_q),
        .rd_en_i  (rd_en_q),
        .rd_addr_i(rd_addr_q),
        .rd_data_o(rd_data_o)
    );

  end else begin : g_macros
    aqf_ram_2p_tiles #(
        .Depth   (Depth),
        .Width   (Width),
        .InputReg(1'b1)
    ) u_tiles (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
  end

endmodule
