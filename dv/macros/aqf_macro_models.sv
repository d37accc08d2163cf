// Simulation models of the ASAP7 RAM macros. A one-port macro reads or
// writes once a cycle and holds its output between reads. A register file
// reads and writes in one cycle, and a read of the address being written
// returns the old data. They are written in Verilog-2005, so that Icarus
// reads them with the gate-level netlists and no SystemVerilog option.

`define AQF_FAKERAM(name, depth, width) \
module name ( \
    input  wire                        clk, \
    input  wire                        ce_in, \
    input  wire                        we_in, \
    input  wire  [$clog2(depth)-1:0]   addr_in, \
    input  wire  [width-1:0]           wd_in, \
    output reg   [width-1:0]           rd_out \
); \
  reg [width-1:0] mem[0:depth-1]; \
  always @(posedge clk) begin \
    if (ce_in) begin \
      if (we_in) mem[addr_in] <= wd_in; \
      else rd_out <= mem[addr_in]; \
    end \
  end \
endmodule

`define AQF_FAKEREGFILE(name, depth, width) \
module name ( \
    input  wire                        rclk, \
    input  wire                        wclk, \
    input  wire                        ren_in, \
    input  wire  [$clog2(depth)-1:0]   raddr_in, \
    output reg   [width-1:0]           rdata_out, \
    input  wire                        wen_in, \
    input  wire  [$clog2(depth)-1:0]   waddr_in, \
    input  wire  [width-1:0]           wdata_in, \
    input  wire  [width-1:0]           wmask_in \
); \
  reg [width-1:0] mem[0:depth-1]; \
  always @(posedge wclk) begin \
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in); \
  end \
  always @(posedge rclk) begin \
    if (ren_in) rdata_out <= mem[raddr_in]; \
  end \
endmodule

`AQF_FAKERAM(fakeram7_2048x39, 2048, 39)
`AQF_FAKERAM(fakeram7_256x256, 256, 256)
`AQF_FAKERAM(fakeram7_64x256, 64, 256)
`AQF_FAKERAM(fakeram7_256x32, 256, 32)
`AQF_FAKERAM(fakeram7_256x34, 256, 34)
`AQF_FAKERAM(fakeram7_128x64, 128, 64)
`AQF_FAKERAM(fakeram7_64x21, 64, 21)
`AQF_FAKERAM(fakeram7_64x25, 64, 25)
`AQF_FAKERAM(fakeram7_64x28, 64, 28)
`AQF_FAKERAM(fakeram_256x128, 256, 128)
`AQF_FAKERAM(fakeram_256x64, 256, 64)
`AQF_FAKERAM(fakeram_512x8, 512, 8)
`AQF_FAKERAM(fakeram_64x20, 64, 20)
`AQF_FAKERAM(fakeram_64x22, 64, 22)
`AQF_FAKERAM(fakeram_32x46, 32, 46)
`AQF_FAKEREGFILE(fakeregfile_128x64, 128, 64)
`AQF_FAKEREGFILE(fakeregfile_64x64, 64, 64)
`AQF_FAKEREGFILE(fakeregfile_32x46, 32, 46)
