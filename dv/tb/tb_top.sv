// Top-level testbench of aqf_ftl_d, or of aqf_ftl_c when built with AQF_VARIANT_C

module tb_top;
  import aqf_pkg::*;
  import aqf_tb_pkg::*;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // Host ports
  logic host_cmd_valid;
  logic host_cmd_ready;
  host_cmd_t host_cmd;
  logic host_cpl_valid;
  logic host_cpl_ready;
  host_cpl_t host_cpl;

  // Buffer ports
  logic whandle_valid;
  logic whandle_ready;
  handle_t whandle;
  logic alloc_valid;
  logic alloc_ready;
  handle_t alloc_handle;
  logic buf_cmd_valid;
  logic buf_cmd_ready;
  buf_cmd_t buf_cmd;
  logic buf_rsp_valid;
  logic buf_rsp_ready;
  buf_rsp_t buf_rsp;

  // Flash ports
  logic [Channels-1:0] fcmd_valid;
  logic [Channels-1:0] fcmd_ready;
  flash_beat_t fcmd[Channels];
  logic [Channels-1:0] fcpl_valid;
  logic [Channels-1:0] fcpl_ready;
  flash_cpl_t fcpl[Channels];
  logic [Channels-1:0] fch_idle;
  logic flash_halt;

  // AXI
  logic awvalid;
  logic awready;
  logic [AxiIdWidth-1:0] awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiDataWidth/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AxiIdWidth-1:0] arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  logic irq;

  // Ports of both tops, connected once
`define AQF_TB_DUT_PORTS \
    .clk_i              (clk), \
    .rst_ni             (rst_n), \
    .host_cmd_valid_i   (host_cmd_valid), \
    .host_cmd_ready_o   (host_cmd_ready), \
    .host_cmd_i         (host_cmd), \
    .host_cpl_valid_o   (host_cpl_valid), \
    .host_cpl_ready_i   (host_cpl_ready), \
    .host_cpl_o         (host_cpl), \
    .buf_whandle_valid_i(whandle_valid), \
    .buf_whandle_ready_o(whandle_ready), \
    .buf_whandle_i      (whandle), \
    .buf_alloc_valid_i  (alloc_valid), \
    .buf_alloc_ready_o  (alloc_ready), \
    .buf_alloc_handle_i (alloc_handle), \
    .buf_cmd_valid_o    (buf_cmd_valid), \
    .buf_cmd_ready_i    (buf_cmd_ready), \
    .buf_cmd_o          (buf_cmd), \
    .buf_rsp_valid_i    (buf_rsp_valid), \
    .buf_rsp_ready_o    (buf_rsp_ready), \
    .buf_rsp_i          (buf_rsp), \
    .fcmd_valid_o       (fcmd_valid), \
    .fcmd_ready_i       (fcmd_ready), \
    .fcmd_o             (fcmd), \
    .fcpl_valid_i       (fcpl_valid), \
    .fcpl_ready_o       (fcpl_ready), \
    .fcpl_i             (fcpl), \
    .fch_idle_i         (fch_idle), \
    .flash_halt_o       (flash_halt), \
    .psel_i             (psel), \
    .penable_i          (penable), \
    .pwrite_i           (pwrite), \
    .paddr_i            (paddr), \
    .pwdata_i           (pwdata), \
    .pstrb_i            (pstrb), \
    .pprot_i            (pprot), \
    .pready_o           (pready), \
    .prdata_o           (prdata), \
    .pslverr_o          (pslverr), \
    .irq_o              (irq)

`ifdef AQF_VARIANT_C
  aqf_ftl_c dut (
      `AQF_TB_DUT_PORTS
  );

  // No DRAM in /C. The AXI nets stay idle for the port checks.
  assign {awready, wready, bvalid, arready, rvalid} = '0;
  assign {bid, bresp, rid, rdata, rresp, rlast} = '0;
  assign {awvalid, awid, awaddr, awlen, awsize, awburst} = '0;
  assign {wvalid, wdata, wstrb, wlast, bready, arvalid, arid, araddr} = '0;
  assign {arlen, arsize, arburst, rready} = '0;
`else
  aqf_ftl_d dut (
      `AQF_TB_DUT_PORTS,
      .m_axi_awvalid_o    (awvalid),
      .m_axi_awready_i    (awready),
      .m_axi_awid_o       (awid),
      .m_axi_awaddr_o     (awaddr),
      .m_axi_awlen_o      (awlen),
      .m_axi_awsize_o     (awsize),
      .m_axi_awburst_o    (awburst),
      .m_axi_wvalid_o     (wvalid),
      .m_axi_wready_i     (wready),
      .m_axi_wdata_o      (wdata),
      .m_axi_wstrb_o      (wstrb),
      .m_axi_wlast_o      (wlast),
      .m_axi_bvalid_i     (bvalid),
      .m_axi_bready_o     (bready),
      .m_axi_bid_i        (bid),
      .m_axi_bresp_i      (bresp),
      .m_axi_arvalid_o    (arvalid),
      .m_axi_arready_i    (arready),
      .m_axi_arid_o       (arid),
      .m_axi_araddr_o     (araddr),
      .m_axi_arlen_o      (arlen),
      .m_axi_arsize_o     (arsize),
      .m_axi_arburst_o    (arburst),
      .m_axi_rvalid_i     (rvalid),
      .m_axi_rready_o     (rready),
      .m_axi_rid_i        (rid),
      .m_axi_rdata_i      (rdata),
      .m_axi_rresp_i      (rresp),
      .m_axi_rlast_i      (rlast)
  );
`endif
`undef AQF_TB_DUT_PORTS

  aqf_host_driver host (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_valid_o    (host_cmd_valid),
      .cmd_ready_i    (host_cmd_ready),
      .cmd_o          (host_cmd),
      .cpl_valid_i    (host_cpl_valid),
      .cpl_ready_o    (host_cpl_ready),
      .cpl_i          (host_cpl),
      .whandle_valid_o(whandle_valid),
      .whandle_ready_i(whandle_ready),
      .whandle_o      (whandle)
  );

  aqf_buffer_model buffer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_valid_o (alloc_valid),
      .alloc_ready_i (alloc_ready),
      .alloc_handle_o(alloc_handle),
      .cmd_valid_i   (buf_cmd_valid),
      .cmd_ready_o   (buf_cmd_ready),
      .cmd_i         (buf_cmd),
      .rsp_valid_o   (buf_rsp_valid),
      .rsp_ready_i   (buf_rsp_ready),
      .rsp_o         (buf_rsp)
  );

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    aqf_nand_channel #(
        .Channel(c)
    ) sequencer (
        .clk_i       (clk),
        .halt_i      (flash_halt),
        .fcmd_valid_i(fcmd_valid[c]),
        .fcmd_ready_o(fcmd_ready[c]),
        .fcmd_i      (fcmd[c]),
        .fcpl_valid_o(fcpl_valid[c]),
        .fcpl_ready_i(fcpl_ready[c]),
        .fcpl_o      (fcpl[c]),
        .idle_o      (fch_idle[c])
    );
  end

`ifndef AQF_VARIANT_C
  aqf_axi_dram dram (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );
`endif

  aqf_apb_driver apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  aqf_port_checks checks (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .host_cmd_valid(host_cmd_valid),
      .host_cmd_ready(host_cmd_ready),
      .host_cmd      (host_cmd),
      .host_cpl_valid(host_cpl_valid),
      .host_cpl_ready(host_cpl_ready),
      .host_cpl      (host_cpl),
      .whandle_valid (whandle_valid),
      .whandle_ready (whandle_ready),
      .whandle       (whandle),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_handle  (alloc_handle),
      .buf_cmd_valid (buf_cmd_valid),
      .buf_cmd_ready (buf_cmd_ready),
      .buf_cmd       (buf_cmd),
      .buf_rsp_valid (buf_rsp_valid),
      .buf_rsp_ready (buf_rsp_ready),
      .buf_rsp       (buf_rsp),
      .fcmd_valid    (fcmd_valid),
      .fcmd_ready    (fcmd_ready),
      .fcmd          (fcmd),
      .fcpl_valid    (fcpl_valid),
      .fcpl_ready    (fcpl_ready),
      .fcpl          (fcpl),
      .flash_halt    (flash_halt),
      .awvalid       (awvalid),
      .awready       (awready),
      .awid          (awid),
      .awaddr        (awaddr),
      .wvalid        (wvalid),
      .wready        (wready),
      .wdata         (wdata),
      .wlast         (wlast),
      .bvalid        (bvalid),
      .bready        (bready),
      .bid           (bid),
      .arvalid       (arvalid),
      .arready       (arready),
      .arid          (arid),
      .araddr        (araddr),
      .rvalid        (rvalid),
      .rready        (rready),
      .rid           (rid),
      .rdata         (rdata),
      .psel          (psel),
      .penable       (penable),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq)
  );

`ifndef AQF_TB_NO_PROBES
  aqf_probes probes (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .host_cmd_valid_i(host_cmd_valid),
      .host_cmd_ready_i(host_cmd_ready),
      .host_cmd_i      (host_cmd)
  );
`endif

  // Errors and watchdog
  int errors;
  longint max_cycles = 2_000_000;
  int seed = 1;
  string test_name;

  function automatic void error(string msg);
    tb_error(msg);
    errors = aqf_tb_pkg::errors;
  endfunction

  function automatic void add_observer(aqf_observer observer);
    observers.push_back(observer);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    errors = aqf_tb_pkg::errors;
    if (cycle >= max_cycles) begin
      tb_error($sformatf("watchdog: test %s still running after %0d cycles", test_name,
                         max_cycles));
      finish_test();
    end
  end

  function automatic void finish_test();
    errors = aqf_tb_pkg::errors;
    $display("cycles: %0d, errors: %0d", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Firmware steps
  task automatic reg_poll(logic [ApbAddrWidth-1:0] addr, int bit_index, bit value);
    logic [ApbDataWidth-1:0] data;
    bit slverr;
    forever begin
      apb.apb_read(addr, data, slverr);
      if (slverr) error($sformatf("pslverr reading 0x%03h", addr));
      if (data[bit_index] == value) break;
      wait_cycles(16);
    end
  endtask

  task automatic bring_up(bit erase);
    int pad;
    int hold;
    reg_poll(RegStatus, StatusReady, 1'b1);
`ifndef AQF_VARIANT_C
    dram.fill(0, longint'(LogicalUnits), 32'hFFFF_FFFF);
    apb.apb_write(RegMapBaseLo, 32'h0);
    apb.apb_write(RegMapBaseHi, 32'h0);
`else
    if ($value$plusargs("map_footprint=%d", hold)) apb.apb_write(RegMapFootprint, 32'(hold));
`endif
    pad = buffer.reserve_pad();
    if (pad < 0) error("bring_up: no handle left for the pad handle");
    apb.apb_write(RegPadHandle, 32'(pad));

    // Suspend holds other than the reset values, for measurements only
    if ($value$plusargs("suspend_hold=%d", hold)) apb.apb_write(RegSuspendHold, 32'(hold));
    if ($value$plusargs("suspend_hold_last=%d", hold)) begin
      apb.apb_write(RegSuspendHoldLast, 32'(hold));
    end
    apb.apb_write(RegCmd, (32'd1 << CmdFormat) | (32'(erase) << CmdErase));
    reg_poll(RegStatus, StatusFormatBusy, 1'b0);
    apb.apb_write(RegCtrl, 32'd1 << CtrlEnable);
  endtask

  task automatic quiesce();
    host.wait_done();
    apb.apb_write(RegCmd, 32'd1 << CmdQuiesce);
    reg_poll(RegStatus, StatusQuiesced, 1'b1);
  endtask

  // The NAND models are not reset, because an operation in flight cannot be
  // abandoned. The other models drop their state on the first reset cycle.
  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    notify_reset();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tests
`include "tests.svh"
`include "dispatch.svh"

  initial begin
    int value;
    if ($value$plusargs("seed=%d", value)) seed = value;
    process::self().srandom(seed);
    if ($value$plusargs("max_cycles=%d", max_cycles)) begin
    end
    quiet = $test$plusargs("quiet");
    if (!$value$plusargs("handles=%d", value)) value = 4096;
    buffers.configure(value);
    if ($value$plusargs("tr=%d", value)) flash.t_read = value;
    if ($value$plusargs("tprog=%d", value)) flash.t_program = value;
    if ($value$plusargs("tbers=%d", value)) flash.t_erase = value;
    if ($value$plusargs("tsusp=%d", value)) flash.t_suspend = value;
    if ($value$plusargs("txfer=%d", value)) flash.t_transfer = value;
    if ($value$plusargs("fcmd_stall=%d", value)) flash.stall_percent = value;
    if ($value$plusargs("host_idle=%d", value)) host.idle_percent = value;
    if ($value$plusargs("cpl_stall=%d", value)) host.cpl_stall_percent = value;
    if ($value$plusargs("buf_stall=%d", value)) buffer.stall_percent = value;
`ifndef AQF_VARIANT_C
    if ($value$plusargs("axi_stall=%d", value)) dram.stall_percent = value;
`endif
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    $display("test %s, seed %0d, geometry %0dx%0d dies, %0d planes, %0d pages, %0d superblocks",
             test_name, seed, Channels, DiesPerChannel, Planes, PagesPerBlock, Superblocks);
`ifdef AQF_VARIANT_C
    $display("variant C: %0d translation pages, segment cache of %0d sets x %0d ways",
             TranslationPages, SegmentSets, SegmentWays);
`endif

    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "") error("no +test=NAME given");
    else run_test(test_name);
    finish_test();
  end

endmodule
