// RAM with one read and one write port, flops up to 4,096 bits and ASAP7
// register files above. A read of the address written in the same cycle
// returns the old data.

module aqf_ram_2p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [Width-1:0]     wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [Width-1:0]     rd_data_o
);

  localparam int unsigned MacroThreshold = 4096;

  if (Depth * Width <= MacroThreshold) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros
    localparam int unsigned Kind = aqf_ram_macro_pkg::best_2p(Depth, Width);
    localparam int unsigned MacroDepth = aqf_ram_macro_pkg::depth_2p(Kind);
    localparam int unsigned MacroWidth = aqf_ram_macro_pkg::width_2p(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0] wr_data_wide;
    logic [Cols*MacroWidth-1:0] rd_data_rows[Rows];
    logic [RowWidth-1:0]        wr_row;
    logic [RowWidth-1:0]        rd_row;
    logic [RowWidth-1:0]        rd_row_q;

    assign wr_data_wide = (Cols * MacroWidth)'(wr_data_i);

    if (Rows > 1) begin : g_row
      assign wr_row = RowWidth'(wr_addr_i >> MacroAddrWidth);
      assign rd_row = RowWidth'(rd_addr_i >> MacroAddrWidth);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        aqf_regfile_macro #(
            .Kind(Kind)
        ) u_macro (
            .clk_i    (clk_i),
            .wr_en_i  (wr_en_i && (wr_row == RowWidth'(r))),
            .wr_addr_i(MacroAddrWidth'(wr_addr_i)),
            .wr_data_i(wr_data_wide[c*MacroWidth+:MacroWidth]),
            .rd_en_i  (rd_en_i && (rd_row == RowWidth'(r))),
            .rd_addr_i(MacroAddrWidth'(rd_addr_i)),
            .rd_data_o(rd_data_rows[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = Width'(rd_data_rows[rd_row_q]);
  end

endmodule
