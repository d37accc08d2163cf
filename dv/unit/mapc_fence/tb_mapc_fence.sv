// Read fence of the /C segment loads against a queue of epoch-tagged loads

module tb_mapc_fence;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MaxLoads = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start;
  logic finish;
  logic flip;
  logic drained;

  always #5 clk = ~clk;

  aqf_mapc_fence u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .start_i  (start),
      .end_i    (finish),
      .flip_i   (flip),
      .drained_o(drained)
  );

  int epoch = 0;
  int loads[$];
  int errors = 0;
  int flips = 0;
  int waits = 0;

  function automatic bit old_left();
    foreach (loads[index]) begin
      if (loads[index] < epoch) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    start  = 1'b0;
    finish = 1'b0;
    flip   = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Loads leave in the order they read the directory
      @(negedge clk);
      start  = (loads.size() < MaxLoads) && ($urandom_range(99) < 30);
      finish = (loads.size() != 0) && ($urandom_range(99) < 25);
      flip   = ($urandom_range(99) < 4);
      @(posedge clk);
      if (finish) void'(loads.pop_front());
      if (start) loads.push_back(epoch);
      if (flip) begin
        epoch++;
        flips++;
      end
      #1;
      if (drained == old_left()) begin
        errors++;
        $display("ERROR at cycle %0d: drained %0d with %0d loads in flight", cycle, drained,
                 loads.size());
      end
      if (!drained) waits++;
    end
    $display("%0d flips, %0d cycles not drained", flips, waits);
    if (flips == 0 || waits == 0) begin
      errors++;
      $display("ERROR: the fence was never exercised");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
