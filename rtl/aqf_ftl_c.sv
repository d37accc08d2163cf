// Aqueduct-FTL/C: the map lives in NAND translation pages, with no DRAM

module aqf_ftl_c
  import aqf_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,

    // Host command and completion
    input  logic                    host_cmd_valid_i,
    output logic                    host_cmd_ready_o,
    input  host_cmd_t               host_cmd_i,
    output logic                    host_cpl_valid_o,
    input  logic                    host_cpl_ready_i,
    output host_cpl_t               host_cpl_o,

    // Buffer write handles, owned handles, command and response
    input  logic                    buf_whandle_valid_i,
    output logic                    buf_whandle_ready_o,
    input  handle_t                 buf_whandle_i,
    input  logic                    buf_alloc_valid_i,
    output logic                    buf_alloc_ready_o,
    input  handle_t                 buf_alloc_handle_i,
    output logic                    buf_cmd_valid_o,
    input  logic                    buf_cmd_ready_i,
    output buf_cmd_t                buf_cmd_o,
    input  logic                    buf_rsp_valid_i,
    output logic                    buf_rsp_ready_o,
    input  buf_rsp_t                buf_rsp_i,

    // Flash channels
    output logic [Channels-1:0]     fcmd_valid_o,
    input  logic [Channels-1:0]     fcmd_ready_i,
    output flash_beat_t             fcmd_o        [Channels],
    input  logic [Channels-1:0]     fcpl_valid_i,
    output logic [Channels-1:0]     fcpl_ready_o,
    input  flash_cpl_t              fcpl_i        [Channels],
    input  logic [Channels-1:0]     fch_idle_i,
    output logic                    flash_halt_o,

    // APB4 registers and interrupt
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [3:0]              pstrb_i,
    input  logic [2:0]              pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    irq_o
);

  // The core keeps its AXI port for /D, where it reaches the map DRAM. In
  // /C the engine that drives it is not built, so its inputs are tied off.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      axi_awvalid;
  logic [AxiIdWidth-1:0]     axi_awid;
  logic [AxiAddrWidth-1:0]   axi_awaddr;
  logic [7:0]                axi_awlen;
  logic [2:0]                axi_awsize;
  logic [1:0]                axi_awburst;
  logic                      axi_wvalid;
  logic [AxiDataWidth-1:0]   axi_wdata;
  logic [AxiDataWidth/8-1:0] axi_wstrb;
  logic                      axi_wlast;
  logic                      axi_bready;
  logic                      axi_arvalid;
  logic [AxiIdWidth-1:0]     axi_arid;
  logic [AxiAddrWidth-1:0]   axi_araddr;
  logic [7:0]                axi_arlen;
  logic [2:0]                axi_arsize;
  logic [1:0]                axi_arburst;
  logic                      axi_rready;
  /* verilator lint_on UNUSEDSIGNAL */

  aqf_ftl_core u_core (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .host_cmd_valid_i      (host_cmd_valid_i),
      .host_cmd_ready_o      (host_cmd_ready_o),
      .host_cmd_i            (host_cmd_i),
      .host_cpl_valid_o      (host_cpl_valid_o),
      .host_cpl_ready_i      (host_cpl_ready_i),
      .host_cpl_o            (host_cpl_o),
      .buf_whandle_valid_i   (buf_whandle_valid_i),
      .buf_whandle_ready_o   (buf_whandle_ready_o),
      .buf_whandle_i         (buf_whandle_i),
      .buf_alloc_valid_i     (buf_alloc_valid_i),
      .buf_alloc_ready_o     (buf_alloc_ready_o),
      .buf_alloc_handle_i    (buf_alloc_handle_i),
      .buf_cmd_valid_o       (buf_cmd_valid_o),
      .buf_cmd_ready_i       (buf_cmd_ready_i),
      .buf_cmd_o             (buf_cmd_o),
      .buf_rsp_valid_i       (buf_rsp_valid_i),
      .buf_rsp_ready_o       (buf_rsp_ready_o),
      .buf_rsp_i             (buf_rsp_i),
      .fcmd_valid_o          (fcmd_valid_o),
      .fcmd_ready_i          (fcmd_ready_i),
      .fcmd_o                (fcmd_o),
      .fcpl_valid_i          (fcpl_valid_i),
      .fcpl_ready_o          (fcpl_ready_o),
      .fcpl_i                (fcpl_i),
      .fch_idle_i            (fch_idle_i),
      .flash_halt_o          (flash_halt_o),
      .m_axi_awvalid_o       (axi_awvalid),
      .m_axi_awready_i       (1'b0),
      .m_axi_awid_o          (axi_awid),
      .m_axi_awaddr_o        (axi_awaddr),
      .m_axi_awlen_o         (axi_awlen),
      .m_axi_awsize_o        (axi_awsize),
      .m_axi_awburst_o       (axi_awburst),
      .m_axi_wvalid_o        (axi_wvalid),
      .m_axi_wready_i        (1'b0),
      .m_axi_wdata_o         (axi_wdata),
      .m_axi_wstrb_o         (axi_wstrb),
      .m_axi_wlast_o         (axi_wlast),
      .m_axi_bvalid_i        (1'b0),
      .m_axi_bready_o        (axi_bready),
      .m_axi_bid_i           ('0),
      .m_axi_bresp_i         ('0),
      .m_axi_arvalid_o       (axi_arvalid),
      .m_axi_arready_i       (1'b0),
      .m_axi_arid_o          (axi_arid),
      .m_axi_araddr_o        (axi_araddr),
      .m_axi_arlen_o         (axi_arlen),
      .m_axi_arsize_o        (axi_arsize),
      .m_axi_arburst_o       (axi_arburst),
      .m_axi_rvalid_i        (1'b0),
      .m_axi_rready_o        (axi_rready),
      .m_axi_rid_i           ('0),
      .m_axi_rdata_i         ('0),
      .m_axi_rresp_i         ('0),
      .m_axi_rlast_i         (1'b0),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .pready_o              (pready_o),
      .prdata_o              (prdata_o),
      .pslverr_o             (pslverr_o),
      .irq_o                 (irq_o)
  );

endmodule
