// Translation page directory of the map engine /C, one entry per 16 KiB
// translation page in a one-port RAM shared by a sweep, the write-back, the
// segment loads and the registers. The RAM is split into banks of one macro
// each, and every bank input comes from a register.

`include "aqf_assert.svh"

module aqf_mapc_dir
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sweep to unmapped after reset and on invalidate
    input  logic sweep_start_i,
    output logic sweep_busy_o,

    // Write-back result
    input  logic       wb_write_valid_i,
    output logic       wb_write_ready_o,
    input  tpage_t     wb_write_page_i,
    input  map_entry_t wb_write_entry_i,

    // Reads, data one cycle after the grant
    input  logic       miss_read_valid_i,
    output logic       miss_read_ready_o,
    input  tpage_t     miss_read_page_i,
    input  logic       wb_read_valid_i,
    output logic       wb_read_ready_o,
    input  tpage_t     wb_read_page_i,
    output map_entry_t read_data_o,

    // Registers
    input  logic       dir_req_valid_i,
    output logic       dir_req_ready_o,
    input  dir_req_t   dir_req_i,
    output logic       dir_rsp_valid_o,
    input  logic       dir_rsp_ready_i,
    output map_entry_t dir_rsp_o
);

  // One fakeram7_2048x39 per bank
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned BankDepth = (DirDepth > MacroDepth) ? MacroDepth : DirDepth;
  localparam int unsigned Banks = DirDepth / BankDepth;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);

  typedef enum logic [1:0] {
    ReadNone = 2'd0,
    ReadMiss = 2'd1,
    ReadWb   = 2'd2
  } read_source_e;

  logic                             sweeping_q;
  tpage_t                           sweep_page_q;
  logic                             access;
  logic                             access_we;
  tpage_t                           access_addr;
  map_entry_t                       access_wdata;
  logic         [    BankWidth-1:0] access_bank;
  logic                             miss_waiting;
  logic                             wb_waiting;
  read_source_e                     read_pick;
  read_source_e                     read_q;
  tpage_t                           read_page_q;
  logic                             fw_grant;
  logic                             fw_read_q;
  logic                             fw_data_q;
  logic                             rsp_valid_q;
  map_entry_t                       rsp_q;

  // RAM input registers
  logic         [        Banks-1:0] bank_req_q;
  logic                             bank_we_q;
  logic         [BankAddrWidth-1:0] bank_addr_q;
  map_entry_t                       bank_wdata_q;
  logic         [    BankWidth-1:0] bank_q;
  logic         [    BankWidth-1:0] out_bank_q;
  map_entry_t                       bank_rdata   [Banks];

  // Sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q   <= 1'b1;
      sweep_page_q <= '0;
    end else if (sweeping_q) begin
      sweep_page_q <= sweep_page_q + 1'b1;
      if (sweep_page_q == tpage_t'(DirDepth - 1)) begin
        sweeping_q <= 1'b0;
      end
    end else if (sweep_start_i) begin
      sweeping_q   <= 1'b1;
      sweep_page_q <= '0;
    end
  end

  assign sweep_busy_o = sweeping_q;

  // Every access is registered in front of the RAM and reaches it a cycle
  // later. Writes are granted when they are registered. A load or
  // write-back read is registered first and granted in the next cycle,
  // when the RAM reads it, so its data still comes one cycle after the
  // grant. Both readers hold their request until it is granted, and the
  // reader being granted is not picked again in the same cycle.
  // Port order: sweep, write-back, loads, write-back reads, registers
  assign miss_waiting = miss_read_valid_i && (read_q != ReadMiss);
  assign wb_waiting   = wb_read_valid_i && (read_q != ReadWb);

  always_comb begin
    read_pick = ReadNone;
    if (!sweeping_q && !sweep_start_i && !wb_write_valid_i) begin
      if (miss_waiting) begin
        read_pick = ReadMiss;
      end else if (wb_waiting) begin
        read_pick = ReadWb;
      end
    end
  end

  assign wb_write_ready_o = !sweeping_q;
  assign miss_read_ready_o = (read_q == ReadMiss);
  assign wb_read_ready_o = (read_q == ReadWb);
  assign fw_grant = !sweeping_q && !wb_write_valid_i && !miss_waiting && !wb_waiting &&
                    dir_req_valid_i && !rsp_valid_q && !fw_read_q && !fw_data_q;
  assign dir_req_ready_o = fw_grant;

  always_comb begin
    access       = 1'b1;
    access_we    = 1'b0;
    access_addr  = '0;
    access_wdata = MapUnmapped;
    if (sweeping_q) begin
      access_we   = 1'b1;
      access_addr = sweep_page_q;
    end else if (wb_write_valid_i) begin
      access_we    = 1'b1;
      access_addr  = wb_write_page_i;
      access_wdata = wb_write_entry_i;
    end else if (read_pick == ReadMiss) begin
      access_addr = miss_read_page_i;
    end else if (read_pick == ReadWb) begin
      access_addr = wb_read_page_i;
    end else if (fw_grant) begin
      access_we    = dir_req_i.write;
      access_addr  = dir_req_i.index;
      access_wdata = dir_req_i.wdata;
    end else begin
      access = 1'b0;
    end
  end

  if (Banks > 1) begin : g_banks_select
    assign access_bank = BankWidth'(access_addr >> BankAddrWidth);
  end else begin : g_one_bank
    assign access_bank = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_req_q  <= '0;
      bank_we_q   <= 1'b0;
      read_q      <= ReadNone;
      read_page_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Banks; index++) begin
        bank_req_q[index] <= access && (access_bank == BankWidth'(index));
      end
      bank_we_q <= access && access_we;
      read_q    <= read_pick;
      if (read_pick != ReadNone) begin
        read_page_q <= access_addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access) begin
      bank_addr_q <= BankAddrWidth'(access_addr);
      bank_q      <= access_bank;
    end
    if (access && access_we) begin
      bank_wdata_q <= access_wdata;
    end
  end

  for (genvar index = 0; index < Banks; index++) begin : g_banks
    aqf_ram_1p #(
        .Depth(BankDepth),
        .Width(MapEntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req_q[index]),
        .we_i   (bank_we_q),
        .addr_i (bank_addr_q),
        .wdata_i(bank_wdata_q),
        .rdata_o(bank_rdata[index])
    );
  end

  // Bank of the last read picks the output
  always_ff @(posedge clk_i) begin
    if ((bank_req_q != '0) && !bank_we_q) begin
      out_bank_q <= bank_q;
    end
  end

  assign read_data_o = bank_rdata[out_bank_q];

  // Register answers: the entry read, or the entry written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_read_q   <= 1'b0;
      fw_data_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      fw_read_q <= fw_grant && !dir_req_i.write;
      fw_data_q <= fw_read_q;
      if (fw_grant && dir_req_i.write) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= dir_req_i.wdata;
      end else if (fw_data_q) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= read_data_o;
      end else if (dir_rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  assign dir_rsp_valid_o = rsp_valid_q;
  assign dir_rsp_o       = rsp_q;

  `AQF_ASSERT_HANDSHAKE(dir_rsp, dir_rsp_valid_o, dir_rsp_ready_i, dir_rsp_o, clk_i, rst_ni)
  `AQF_ASSERT(dir_read_pending_no_rsp, !((fw_read_q || fw_data_q) && rsp_valid_q), clk_i, rst_ni)
  `AQF_ASSERT(dir_miss_read_held,
              !(read_q == ReadMiss) || (miss_read_valid_i && (miss_read_page_i == read_page_q)),
              clk_i, rst_ni)
  `AQF_ASSERT(dir_wb_read_held,
              !(read_q == ReadWb) || (wb_read_valid_i && (wb_read_page_i == read_page_q)), clk_i,
              rst_ni)
  `AQF_ASSERT_KNOWN(dir_req_ready_known, dir_req_ready_o, clk_i, rst_ni)

endmodule
