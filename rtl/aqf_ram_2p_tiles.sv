// Register-file tiling of the two-port RAM wrappers. With InputReg set, the
// row enables are decoded before a register in front of every bank, so
// every macro pin is driven straight from a flop and read data arrives one
// cycle later. MaxMacroPins, when not 0, splits the rows into groups whose
// address registers are kept apart, so no address flop drives more macro
// pins than that.

module aqf_ram_2p_tiles #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit InputReg = 1'b0,
    parameter int unsigned MaxMacroPins = 0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    // Only the input register is reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  localparam int unsigned Kind = aqf_ram_macro_pkg::best_2p(Depth, Width);
  localparam int unsigned MacroDepth = aqf_ram_macro_pkg::depth_2p(Kind);
  localparam int unsigned MacroWidth = aqf_ram_macro_pkg::width_2p(Kind);
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned GroupRowsLimit = (MaxMacroPins >= Cols) ? MaxMacroPins / Cols : 1;
  localparam int unsigned GroupRows =
      (!InputReg || (MaxMacroPins == 0) || (GroupRowsLimit >= Rows)) ? Rows : GroupRowsLimit;
  localparam int unsigned Groups = (Rows + GroupRows - 1) / GroupRows;

  logic [       RowWidth-1:0] wr_row;
  logic [       RowWidth-1:0] rd_row;
  logic [           Rows-1:0] wr_rows;
  logic [           Rows-1:0] rd_rows;
  logic [           Rows-1:0] bank_wr_en;
  logic [           Rows-1:0] bank_rd_en;
  logic [ MacroAddrWidth-1:0] bank_wr_addr [Groups];
  logic [ MacroAddrWidth-1:0] bank_rd_addr [Groups];
  logic [Cols*MacroWidth-1:0] bank_wr_data;
  logic                       bank_rd_take;
  logic [       RowWidth-1:0] bank_rd_row;
  logic [       RowWidth-1:0] rd_row_out_q;
  logic [Cols*MacroWidth-1:0] rd_data_rows [  Rows];

  // Row decode
  if (Rows > 1) begin : g_row
    assign wr_row = RowWidth'(wr_addr_i >> MacroAddrWidth);
    assign rd_row = RowWidth'(rd_addr_i >> MacroAddrWidth);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row_enables
    assign wr_rows[r] = wr_en_i && (wr_row == RowWidth'(r));
    assign rd_rows[r] = rd_en_i && (rd_row == RowWidth'(r));
  end

  // Bank inputs
  if (InputReg) begin : g_input_reg
    logic [           Rows-1:0] wr_en_q;
    logic [           Rows-1:0] rd_en_q;
    logic [Cols*MacroWidth-1:0] wr_data_q;
    logic [       RowWidth-1:0] rd_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_en_q <= '0;
        rd_en_q <= '0;
      end else begin
        wr_en_q <= wr_rows;
        rd_en_q <= rd_rows;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        wr_data_q <= (Cols * MacroWidth)'(wr_data_i);
      end
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    // Address registers, one set per row group. A group loads only when its
    // own rows are addressed, which also keeps synthesis from merging the
    // copies back into one.
    for (genvar g = 0; g < Groups; g++) begin : g_groups
      localparam int unsigned First = g * GroupRows;
      localparam int unsigned Count = (First + GroupRows > Rows) ? Rows - First : GroupRows;

      logic                      group_wr;
      logic                      group_rd;
      logic [MacroAddrWidth-1:0] wr_addr_q;
      logic [MacroAddrWidth-1:0] rd_addr_q;

      if (Groups > 1) begin : g_split
        assign group_wr = |wr_rows[First+:Count];
        assign group_rd = |rd_rows[First+:Count];
      end else begin : g_whole
        assign group_wr = wr_en_i;
        assign group_rd = rd_en_i;
      end

      always_ff @(posedge clk_i) begin
        if (group_wr) begin
          wr_addr_q <= MacroAddrWidth'(wr_addr_i);
        end
        if (group_rd) begin
          rd_addr_q <= MacroAddrWidth'(rd_addr_i);
        end
      end

      assign bank_wr_addr[g] = wr_addr_q;
      assign bank_rd_addr[g] = rd_addr_q;
    end

    assign bank_wr_en   = wr_en_q;
    assign bank_rd_en   = rd_en_q;
    assign bank_wr_data = wr_data_q;
    assign bank_rd_take = rd_en_q != '0;
    assign bank_rd_row  = rd_row_q;

  end else begin : g_direct
    assign bank_wr_en      = wr_rows;
    assign bank_rd_en      = rd_rows;
    assign bank_wr_addr[0] = MacroAddrWidth'(wr_addr_i);
    assign bank_rd_addr[0] = MacroAddrWidth'(rd_addr_i);
    assign bank_wr_data    = (Cols * MacroWidth)'(wr_data_i);
    assign bank_rd_take    = rd_en_i;
    assign bank_rd_row     = rd_row;
  end

  // Macros
  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Cols; c++) begin : g_cols
      aqf_regfile_macro #(
          .Kind(Kind)
      ) u_macro (
          .clk_i    (clk_i),
          .wr_en_i  (bank_wr_en[r]),
          .wr_addr_i(bank_wr_addr[r/GroupRows]),
          .wr_data_i(bank_wr_data[c*MacroWidth+:MacroWidth]),
          .rd_en_i  (bank_rd_en[r]),
          .rd_addr_i(bank_rd_addr[r/GroupRows]),
          .rd_data_o(rd_data_rows[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // Row of the last read picks the output
  always_ff @(posedge clk_i) begin
    if (bank_rd_take) begin
      rd_row_out_q <= bank_rd_row;
    end
  end

  assign rd_data_o = Width'(rd_data_rows[rd_row_out_q]);

endmodule
