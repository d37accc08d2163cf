// Retired-block bitmap in one-port RAM banks with a register in front. The
// bank enables are decoded before that register, so every macro pin is driven
// straight from a flop. Read data arrives two cycles after the request, and a
// read sees every write requested before it.

module aqf_blkmgr_retired
  import aqf_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_i,
    input  logic        we_i,
    input  superblock_t addr_i,
    input  block_mask_t wdata_i,
    output block_mask_t rdata_o
);

  // One bank per macro row, using the RAM wrapper's flop threshold and tiling
  localparam int unsigned MacroThreshold = 4096;
  localparam int unsigned Kind = aqf_ram_macro_pkg::best_1p(Superblocks, BlocksPerSuperblock);
  localparam int unsigned KindDepth = aqf_ram_macro_pkg::depth_1p(Kind);
  localparam int unsigned BankDepth =
      ((Superblocks * BlocksPerSuperblock > MacroThreshold) && (KindDepth < Superblocks)) ?
      KindDepth : Superblocks;
  localparam int unsigned Banks = Superblocks / BankDepth;
  localparam int unsigned BankAddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

  logic        [    BankWidth-1:0] bank;
  logic        [        Banks-1:0] req_q;
  logic                            we_q;
  logic        [BankAddrWidth-1:0] addr_q;
  block_mask_t                     wdata_q;
  logic        [    BankWidth-1:0] bank_q;
  logic        [    BankWidth-1:0] out_bank_q;
  block_mask_t                     rdata_banks[Banks];

  if (Banks > 1) begin : g_bank
    assign bank = BankWidth'(addr_i >> BankAddrWidth);
  end else begin : g_one_bank
    assign bank = '0;
  end

  // Input register, one enable per bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      we_q  <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < Banks; index++) begin
        req_q[index] <= req_i && (bank == BankWidth'(index));
      end
      we_q <= req_i && we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      addr_q <= BankAddrWidth'(addr_i);
      bank_q <= bank;
    end
    if (req_i && we_i) begin
      wdata_q <= wdata_i;
    end
  end

  for (genvar index = 0; index < Banks; index++) begin : g_banks
    aqf_ram_1p #(
        .Depth(BankDepth),
        .Width(BlocksPerSuperblock)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_q[index]),
        .we_i   (we_q),
        .addr_i (addr_q),
        .wdata_i(wdata_q),
        .rdata_o(rdata_banks[index])
    );
  end

  // Bank of the last read picks the output
  always_ff @(posedge clk_i) begin
    if ((req_q != '0) && !we_q) begin
      out_bank_q <= bank_q;
    end
  end

  assign rdata_o = rdata_banks[out_bank_q];

endmodule
