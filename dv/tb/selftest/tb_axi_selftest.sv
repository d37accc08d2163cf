// Directed checks of the AXI DRAM slave model

module tb_axi_selftest;
  import aqf_pkg::*;
  import aqf_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic awvalid = 1'b0;
  logic awready;
  logic [AxiIdWidth-1:0] awid = '0;
  logic [AxiAddrWidth-1:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [AxiDataWidth-1:0] wdata = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [AxiIdWidth-1:0] arid = '0;
  logic [AxiAddrWidth-1:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  aqf_axi_dram dram (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (8'd0),
      .awsize_i (3'd5),
      .awburst_i(2'b01),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  ('1),
      .wlast_i  (1'b1),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (8'd0),
      .arsize_i (3'd5),
      .arburst_i(2'b01),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );

  int failures;
  int b_ids[$];
  longint b_cycles[$];
  int r_ids[$];
  logic [AxiDataWidth-1:0] r_data[$];

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failures++;
      $display("SELFTEST FAIL: [%0d] %s", cycle, what);
    end
  endfunction

  function automatic logic [AxiDataWidth-1:0] pattern(int line);
    return {8{32'hA5000000 | 32'(line)}};
  endfunction

  always @(posedge clk) begin
    if (bvalid && bready) b_ids.push_back(int'(bid));
    if (rvalid && rready) begin
      r_ids.push_back(int'(rid));
      r_data.push_back(rdata);
    end
    bready <= $urandom_range(3) != 0;
    rready <= $urandom_range(3) != 0;
  end

  task automatic write_line(int id, int line);
    @(negedge clk);
    awvalid = 1'b1;
    awid = AxiIdWidth'(id);
    awaddr = AxiAddrWidth'(line * 32);
    wvalid = 1'b1;
    wdata = pattern(line);
    forever begin
      @(posedge clk);
      if (awready) awvalid <= 1'b0;
      if (wready) wvalid <= 1'b0;
      @(negedge clk);
      if (!awvalid && !wvalid) break;
    end
  endtask

  task automatic read_line(int id, int line);
    @(negedge clk);
    arvalid = 1'b1;
    arid = AxiIdWidth'(id);
    araddr = AxiAddrWidth'(line * 32);
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  initial begin
    int baseline;
    int position[int];

    process::self().srandom(3);
    dram.stall_percent = 30;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Back door
    dram.fill(0, 1024, 32'hFFFF_FFFF);
    dram.write_word(8, 32'h1234_5678);
    check(dram.read_word(4) == 32'hFFFF_FFFF && dram.read_word(8) == 32'h1234_5678 &&
          dram.read_word(4096) == 0, "back door and fill");

    // A fill over words already written replaces every one of them
    for (int w = 0; w < 16; w++) dram.write_word(64 + 4 * w, 32'h0BAD_0000 | w);
    dram.fill(64, 16, 32'hFFFF_FFFE);
    begin
      automatic bit all_filled = 1;
      for (int w = 0; w < 16; w++) all_filled &= (dram.read_word(64 + 4 * w) == 32'hFFFF_FFFE);
      check(all_filled, "fill over written words");
    end

    // Writes to 16 lines on 4 IDs
    for (int line = 0; line < 16; line++) write_line(line % 4, line);
    wait (b_ids.size() == 16);
    foreach (dram.write_rtt[i]) begin
      check(dram.write_rtt[i] >= 60 && dram.write_rtt[i] <= 320,
            $sformatf("write round trip %0d", dram.write_rtt[i]));
    end
    check(dram.read_word(5 * 32 + 4) == (32'hA5000000 | 5), "write landed");

    // Reads of the same lines on 8 IDs, two lines per ID
    for (int line = 0; line < 16; line++) read_line(line % 8, line);
    wait (r_ids.size() == 16);
    foreach (r_data[i]) begin
      automatic int line = int'(r_data[i][7:0]);
      position[line] = i;
      check(r_data[i] == pattern(line) && r_ids[i] == line % 8,
            $sformatf("read data of line %0d", line));
    end
    for (int line = 0; line < 8; line++) begin
      check(position[line] < position[line+8], $sformatf("ID %0d kept in order", line));
    end
    begin
      automatic bit reordered = 0;
      for (int line = 1; line < 8; line++) if (position[line] < position[line-1]) reordered = 1;
      check(reordered, "responses reordered across IDs");
    end
    foreach (dram.read_rtt[i]) begin
      check(dram.read_rtt[i] >= 60 && dram.read_rtt[i] <= 320,
            $sformatf("read round trip %0d", dram.read_rtt[i]));
    end

    // Two writes to one line, then a read of it, while the first is outstanding
    baseline = aqf_tb_pkg::errors;
    write_line(1, 40);
    write_line(2, 40);
    read_line(3, 40);
    check(aqf_tb_pkg::errors - baseline == 2,
          $sformatf("%0d errors for a write and a read over a write",
                    aqf_tb_pkg::errors - baseline));
    aqf_tb_pkg::errors = baseline;
    wait (b_ids.size() == 18 && r_ids.size() == 17);

    $display("selftest: %0d failures, %0d model errors", failures, aqf_tb_pkg::errors);
    if (failures == 0 && aqf_tb_pkg::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #2ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
