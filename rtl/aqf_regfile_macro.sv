// One ASAP7 register file, picked by kind

module aqf_regfile_macro #(
    parameter int unsigned Kind = 0,
    localparam int unsigned MacroDepth = aqf_ram_macro_pkg::depth_2p(Kind),
    localparam int unsigned MacroWidth = aqf_ram_macro_pkg::width_2p(Kind),
    localparam int unsigned AddrWidth = $clog2(MacroDepth)
) (
    input  logic                  clk_i,
    input  logic                  wr_en_i,
    input  logic [AddrWidth-1:0]  wr_addr_i,
    input  logic [MacroWidth-1:0] wr_data_i,
    input  logic                  rd_en_i,
    input  logic [AddrWidth-1:0]  rd_addr_i,
    output logic [MacroWidth-1:0] rd_data_o
);

  case (Kind)
    0: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
    1: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
    default: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
  endcase

endmodule
