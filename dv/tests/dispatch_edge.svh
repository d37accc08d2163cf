// Edge test selection, called from run_test

task automatic run_edge_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "edge_axi_error_single": test_edge_axi_error_single();
    "edge_axi_error_repeat": test_edge_axi_error_repeat();
    "edge_apb_reset": test_edge_apb_reset();
    "edge_txfer_reads": test_edge_txfer_reads();
    "edge_no_gc_before_format": test_edge_no_gc_before_format();
    "edge_reset_offers": test_edge_reset_offers();
    default: found = 1'b0;
  endcase
endtask
