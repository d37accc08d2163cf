// Failed-block retirement, fatal-error completion and quiesced-state tests,
// called from run_test

task automatic run_settle_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "err_summary_behind_fail": test_err_summary_behind_fail();
    "err_summary_fails_itself": test_err_summary_fails_itself();
`ifndef AQF_VARIANT_C
    "edge_axi_fatal_full": test_edge_axi_fatal_full();
    "edge_axi_fatal_fail": test_edge_axi_fatal_fail();
    "edge_axi_fatal_flush_lost": test_edge_axi_fatal_flush_lost();
    "edge_axi_fatal_many_fails": test_edge_axi_fatal_many_fails();
    "quiesce_map_window": test_quiesce_map_window();
`else
    "mapc_quiesce_fail": test_mapc_quiesce_fail();
    "mapc_quiesce_failed_block": test_mapc_quiesce_failed_block();
`endif
    default: found = 1'b0;
  endcase
endtask
