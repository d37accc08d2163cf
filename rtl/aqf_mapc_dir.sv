// Translation page directory of the map engine /C, one entry per 16 KiB
// translation page in a one-port RAM shared by a sweep, the write-back, the
// segment loads and the registers.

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

  logic       sweeping_q;
  tpage_t     sweep_page_q;
  logic       ram_req;
  logic       ram_we;
  tpage_t     ram_addr;
  map_entry_t ram_wdata;
  map_entry_t ram_rdata;
  logic       fw_grant;
  logic       fw_read_q;
  logic       rsp_valid_q;
  map_entry_t rsp_q;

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

  // Port order: sweep, write-back, loads, write-back reads, registers
  assign wb_write_ready_o = !sweeping_q;
  assign miss_read_ready_o = !sweeping_q && !wb_write_valid_i;
  assign wb_read_ready_o = !sweeping_q && !wb_write_valid_i && !miss_read_valid_i;
  assign fw_grant = !sweeping_q && !wb_write_valid_i && !miss_read_valid_i &&
                    !wb_read_valid_i && dir_req_valid_i && !rsp_valid_q && !fw_read_q;
  assign dir_req_ready_o = fw_grant;

  always_comb begin
    ram_req   = 1'b1;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = MapUnmapped;
    if (sweeping_q) begin
      ram_we   = 1'b1;
      ram_addr = sweep_page_q;
    end else if (wb_write_valid_i) begin
      ram_we    = 1'b1;
      ram_addr  = wb_write_page_i;
      ram_wdata = wb_write_entry_i;
    end else if (miss_read_valid_i) begin
      ram_addr = miss_read_page_i;
    end else if (wb_read_valid_i) begin
      ram_addr = wb_read_page_i;
    end else if (fw_grant) begin
      ram_we    = dir_req_i.write;
      ram_addr  = dir_req_i.index;
      ram_wdata = dir_req_i.wdata;
    end else begin
      ram_req = 1'b0;
    end
  end

  aqf_ram_1p #(
      .Depth(DirDepth),
      .Width(MapEntryWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign read_data_o = ram_rdata;

  // Register answers: the entry read, or the entry written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_read_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      fw_read_q <= fw_grant && !dir_req_i.write;
      if (fw_grant && dir_req_i.write) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= dir_req_i.wdata;
      end else if (fw_read_q) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= ram_rdata;
      end else if (dir_rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  assign dir_rsp_valid_o = rsp_valid_q;
  assign dir_rsp_o       = rsp_q;

  `AQF_ASSERT_HANDSHAKE(dir_rsp, dir_rsp_valid_o, dir_rsp_ready_i, dir_rsp_o, clk_i, rst_ni)
  `AQF_ASSERT(dir_read_pending_no_rsp, !(fw_read_q && rsp_valid_q), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(dir_req_ready_known, dir_req_ready_o, clk_i, rst_ni)

endmodule
