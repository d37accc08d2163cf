// One-port RAM, flops up to 4,096 bits and ASAP7 macros above

module aqf_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [Width-1:0]     wdata_i,
    output logic [Width-1:0]     rdata_o
);

  localparam int unsigned MacroThreshold = 4096;

  if (Depth * Width <= MacroThreshold) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned Kind = aqf_ram_macro_pkg::best_1p(Depth, Width);
    localparam int unsigned MacroDepth = aqf_ram_macro_pkg::depth_1p(Kind);
    localparam int unsigned MacroWidth = aqf_ram_macro_pkg::width_1p(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_rows[Rows];
    logic [MacroAddrWidth-1:0]  macro_addr;
    logic [RowWidth-1:0]        row;
    logic [RowWidth-1:0]        row_q;

    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);
    assign macro_addr = MacroAddrWidth'(addr_i);

    if (Rows > 1) begin : g_row
      assign row = RowWidth'(addr_i >> MacroAddrWidth);
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        aqf_ram_macro #(
            .Kind(Kind)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (req_i && (row == RowWidth'(r))),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_wide[c*MacroWidth+:MacroWidth]),
            .rdata_o(rdata_rows[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Row of the last access picks the output
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = Width'(rdata_rows[row_q]);
  end

endmodule
