// Handshake assertions on the ports of aqf_ftl_d

`define AQF_TB_HOLD(label, valid, ready, payload) \
  label``_hold : assert property (@(negedge clk_i) disable iff (!rst_ni) \
      (valid) && !(ready) |=> (valid) && $stable(payload)) \
  else aqf_tb_pkg::tb_error(`"port: label valid dropped or data changed before ready`");

`define AQF_TB_KNOWN(label, signal) \
  label``_known : assert property (@(negedge clk_i) disable iff (!rst_ni) \
      !$isunknown(signal)) \
  else aqf_tb_pkg::tb_error(`"port: label is X after reset`");

// Properties are sampled on the falling edge, where every port has settled,
// because Verilator sampled some model outputs after their rising-edge update
// and reported holds that did not happen.
module aqf_port_checks
  import aqf_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      host_cmd_valid,
    input logic                      host_cmd_ready,
    input host_cmd_t                 host_cmd,
    input logic                      host_cpl_valid,
    input logic                      host_cpl_ready,
    input host_cpl_t                 host_cpl,
    input logic                      whandle_valid,
    input logic                      whandle_ready,
    input handle_t                   whandle,
    input logic                      alloc_valid,
    input logic                      alloc_ready,
    input handle_t                   alloc_handle,
    input logic                      buf_cmd_valid,
    input logic                      buf_cmd_ready,
    input buf_cmd_t                  buf_cmd,
    input logic                      buf_rsp_valid,
    input logic                      buf_rsp_ready,
    input buf_rsp_t                  buf_rsp,
    input logic [Channels-1:0]       fcmd_valid,
    input logic [Channels-1:0]       fcmd_ready,
    input flash_beat_t               fcmd         [Channels],
    input logic [Channels-1:0]       fcpl_valid,
    input logic [Channels-1:0]       fcpl_ready,
    input flash_cpl_t                fcpl         [Channels],
    input logic                      flash_halt,
    input logic                      awvalid,
    input logic                      awready,
    input logic [AxiIdWidth-1:0]     awid,
    input logic [AxiAddrWidth-1:0]   awaddr,
    input logic                      wvalid,
    input logic                      wready,
    input logic [AxiDataWidth-1:0]   wdata,
    input logic                      wlast,
    input logic                      bvalid,
    input logic                      bready,
    input logic [AxiIdWidth-1:0]     bid,
    input logic                      arvalid,
    input logic                      arready,
    input logic [AxiIdWidth-1:0]     arid,
    input logic [AxiAddrWidth-1:0]   araddr,
    input logic                      rvalid,
    input logic                      rready,
    input logic [AxiIdWidth-1:0]     rid,
    input logic [AxiDataWidth-1:0]   rdata,
    input logic                      psel,
    input logic                      penable,
    input logic                      pready,
    input logic [ApbDataWidth-1:0]   prdata,
    input logic                      pslverr,
    input logic                      irq
);

  // Block outputs
  `AQF_TB_HOLD(host_cpl, host_cpl_valid, host_cpl_ready, host_cpl)
  `AQF_TB_HOLD(buf_cmd, buf_cmd_valid, buf_cmd_ready, buf_cmd)
  `AQF_TB_HOLD(axi_aw, awvalid, awready, {awid, awaddr})
  `AQF_TB_HOLD(axi_w, wvalid, wready, {wdata, wlast})
  `AQF_TB_HOLD(axi_ar, arvalid, arready, {arid, araddr})

  `AQF_TB_KNOWN(host_cmd_ready, host_cmd_ready)
  `AQF_TB_KNOWN(host_cpl_valid, host_cpl_valid)
  `AQF_TB_KNOWN(whandle_ready, whandle_ready)
  `AQF_TB_KNOWN(alloc_ready, alloc_ready)
  `AQF_TB_KNOWN(buf_cmd_valid, buf_cmd_valid)
  `AQF_TB_KNOWN(buf_rsp_ready, buf_rsp_ready)
  `AQF_TB_KNOWN(fcmd_valid, fcmd_valid)
  `AQF_TB_KNOWN(fcpl_ready, fcpl_ready)
  `AQF_TB_KNOWN(flash_halt, flash_halt)
  `AQF_TB_KNOWN(axi_valids, {awvalid, wvalid, arvalid})
  `AQF_TB_KNOWN(axi_readies, {bready, rready})
  `AQF_TB_KNOWN(apb, {pready, pslverr, irq})

  // Testbench outputs, so a model fault is not blamed on the block
  `AQF_TB_HOLD(host_cmd, host_cmd_valid, host_cmd_ready, host_cmd)
  `AQF_TB_HOLD(whandle, whandle_valid, whandle_ready, whandle)
  `AQF_TB_HOLD(alloc, alloc_valid, alloc_ready, alloc_handle)
  `AQF_TB_HOLD(buf_rsp, buf_rsp_valid, buf_rsp_ready, buf_rsp)
  `AQF_TB_HOLD(axi_b, bvalid, bready, bid)
  `AQF_TB_HOLD(axi_r, rvalid, rready, {rid, rdata})

  // APB completes in the first access cycle once the block is out of reset.
  // The synchronizer releases at the second rising edge after rst_ni rises,
  // and a transfer that waited is decoded at the third, so pready is low
  // until then and may rise only after it.
  localparam int unsigned ApbReadyEdge = 3;
  int unsigned edges_since_reset;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_since_reset <= 0;
    else if (edges_since_reset < ApbReadyEdge) edges_since_reset <= edges_since_reset + 1;
  end

  apb_no_wait : assert property (@(negedge clk_i) disable iff (!rst_ni)
      psel && penable && (edges_since_reset >= ApbReadyEdge) |-> pready)
  else aqf_tb_pkg::tb_error("port: APB wait state");

  apb_ready_in_reset : assert property (@(negedge clk_i)
      !rst_ni || (edges_since_reset < ApbReadyEdge) |-> !pready)
  else aqf_tb_pkg::tb_error("port: APB ready in reset or before the synchronizer released");

  // Flash channels: handshakes, and a header then exactly count unit beats
  for (genvar c = 0; c < Channels; c++) begin : g_channel
    int unsigned beats_left;
    flash_beat_t beat;
    flash_cpl_t cpl;

    logic beat_valid;
    logic beat_ready;
    logic cpl_valid;
    logic cpl_ready;

    // Copies, because Verilator cannot take $stable of an unpacked array element
    assign beat = fcmd[c];
    assign cpl = fcpl[c];
    assign beat_valid = fcmd_valid[c];
    assign beat_ready = fcmd_ready[c];
    assign cpl_valid = fcpl_valid[c];
    assign cpl_ready = fcpl_ready[c];

    flash_beat_t beat_q;
    flash_cpl_t cpl_q;
    logic beat_held_q;
    logic cpl_held_q;

    // In Verilator 5.052 the sampled values of $stable and |=> get mixed up
    // between iterations of this generate loop (channel 1 failed with the
    // values of channel 0). The offer is therefore registered by hand and
    // the properties below look at one cycle only.
    always_ff @(posedge clk_i) begin
      beat_q <= beat;
      cpl_q <= cpl;
      beat_held_q <= rst_ni && beat_valid && !beat_ready;
      cpl_held_q <= rst_ni && cpl_valid && !cpl_ready;
      if (fcmd_valid[c] && fcmd_ready[c]) begin
        if (fcmd[c].header) beats_left <= int'(fcmd[c].hdr.count);
        else if (beats_left != 0) beats_left <= beats_left - 1;
      end
      if (!rst_ni) beats_left <= 0;
    end

    fcmd_hold : assert property (@(negedge clk_i) disable iff (!rst_ni)
        beat_held_q |-> beat_valid && (beat == beat_q))
    else aqf_tb_pkg::tb_error($sformatf("port: fcmd[%0d] %s before ready, %p then %p", c,
                                        beat_valid ? "beat changed" : "valid dropped",
                                        beat_q, beat));

    fcpl_hold : assert property (@(negedge clk_i) disable iff (!rst_ni)
        cpl_held_q |-> cpl_valid && (cpl == cpl_q))
    else aqf_tb_pkg::tb_error($sformatf("port: fcpl[%0d] %s before ready, %p then %p", c,
                                        cpl_valid ? "completion changed" : "valid dropped",
                                        cpl_q, cpl));

    fcmd_framing : assert property (@(negedge clk_i) disable iff (!rst_ni)
        fcmd_valid[c] |-> fcmd[c].header == (beats_left == 0))
    else aqf_tb_pkg::tb_error($sformatf("port: fcmd[%0d] beat out of framing", c));

    fcmd_halted : assert property (@(negedge clk_i) disable iff (!rst_ni)
        flash_halt |-> !fcmd_valid[c])
    else aqf_tb_pkg::tb_error($sformatf("port: fcmd[%0d] valid while halted", c));
  end

endmodule

`undef AQF_TB_HOLD
`undef AQF_TB_KNOWN
