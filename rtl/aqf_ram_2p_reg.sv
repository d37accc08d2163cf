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
    logic [    Width-1:0] mem_q     [Depth];
    logic [    Width-1:0] rd_data_q;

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
    always_ff @(posedge clk_i) begin
      if (wr_en_q) begin
        mem_q[wr_addr_q] <= wr_data_q;
      end
      if (rd_en_q) begin
        rd_data_q <= mem_q[rd_addr_q];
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

    logic [       RowWidth-1:0] wr_row;
    logic [       RowWidth-1:0] rd_row;
    logic [           Rows-1:0] wr_en_q;
    logic [           Rows-1:0] rd_en_q;
    logic [ MacroAddrWidth-1:0] wr_addr_q;
    logic [ MacroAddrWidth-1:0] rd_addr_q;
    logic [Cols*MacroWidth-1:0] wr_data_q;
    logic [       RowWidth-1:0] rd_row_q;
    logic [       RowWidth-1:0] rd_row_out_q;
    logic [Cols*MacroWidth-1:0] rd_data_rows [Rows];

    if (Rows > 1) begin : g_row
      assign wr_row = RowWidth'(wr_addr_i >> MacroAddrWidth);
      assign rd_row = RowWidth'(rd_addr_i >> MacroAddrWidth);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Input register, one enable per row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_en_q <= '0;
        rd_en_q <= '0;
      end else begin
        for (int unsigned r = 0; r < Rows; r++) begin
          wr_en_q[r] <= wr_en_i && (wr_row == RowWidth'(r));
          rd_en_q[r] <= rd_en_i && (rd_row == RowWidth'(r));
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        wr_addr_q <= MacroAddrWidth'(wr_addr_i);
        wr_data_q <= (Cols * MacroWidth)'(wr_data_i);
      end
      if (rd_en_i) begin
        rd_addr_q <= MacroAddrWidth'(rd_addr_i);
        rd_row_q  <= rd_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        aqf_regfile_macro #(
            .Kind(Kind)
        ) u_macro (
            .clk_i    (clk_i),
            .wr_en_i  (wr_en_q[r]),
            .wr_addr_i(wr_addr_q),
            .wr_data_i(wr_data_q[c*MacroWidth+:MacroWidth]),
            .rd_en_i  (rd_en_q[r]),
            .rd_addr_i(rd_addr_q),
            .rd_data_o(rd_data_rows[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Row of the last read picks the output
    always_ff @(posedge clk_i) begin
      if (rd_en_q != '0) begin
        rd_row_out_q <= rd_row_q;
      end
    end

    assign rd_data_o = Width'(rd_data_rows[rd_row_out_q]);
  end

endmodule
