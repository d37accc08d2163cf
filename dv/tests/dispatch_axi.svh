// AXI error test selection, called from run_test

task automatic run_axi_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "edge_axi_transient": test_edge_axi_transient();
    "edge_axi_error_rewrite": test_edge_axi_error_rewrite();
    "edge_axi_fatal": test_edge_axi_fatal();
    default: found = 1'b0;
  endcase
endtask
