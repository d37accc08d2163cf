// APB4 requester for the register port

module aqf_apb_driver
  import aqf_pkg::*;
  import aqf_tb_pkg::*;
(
    input  logic                    clk_i,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [ApbAddrWidth-1:0] paddr_o,
    output logic [ApbDataWidth-1:0] pwdata_o,
    output logic [3:0]              pstrb_o,
    output logic [2:0]              pprot_o,
    input  logic                    pready_i,
    input  logic [ApbDataWidth-1:0] prdata_i,
    input  logic                    pslverr_i
);

  bit busy;
  bit last_slverr;
  longint transfers;

  // Timing of the last transfer, in testbench cycles
  longint last_setup_cycle;
  longint last_done_cycle;
  int last_wait_states;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  task automatic transfer(bit write, logic [ApbAddrWidth-1:0] addr,
                          logic [ApbDataWidth-1:0] wdata,
                          output logic [ApbDataWidth-1:0] rdata, output bit slverr);
    while (busy) @(posedge clk_i);
    busy = 1;

    // Setup
    @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : '0;
    pstrb_o <= write ? 4'hF : 4'h0;
    pprot_o <= 3'b000;

    // Access until pready
    @(posedge clk_i);
    last_setup_cycle = cycle;
    last_wait_states = 0;
    penable_o <= 1'b1;
    @(posedge clk_i);
    while (!pready_i) begin
      last_wait_states++;
      @(posedge clk_i);
    end
    last_done_cycle = cycle;
    rdata = prdata_i;
    slverr = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    transfers++;
    busy = 0;
  endtask

  task automatic apb_write(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    bit slverr;
    transfer(1'b1, addr, data, unused, slverr);
    last_slverr = slverr;
  endtask

  task automatic apb_read(logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data,
                          output bit slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

endmodule
