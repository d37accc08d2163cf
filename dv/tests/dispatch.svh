// Test selection by +test=NAME

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "rw_random": test_rw_random();
    "overlap": test_overlap();
    "buffer_hit": test_buffer_hit();
    "pad_timeout": test_pad_timeout();
    "flush": test_flush();
    "trim": test_trim();
    "unmapped": test_unmapped();
    "aborted": test_aborted();
    "uncorrectable": test_uncorrectable();
`ifndef AQF_VARIANT_C
    "axi_latency": test_axi_latency();
`endif
    "reset_mid_traffic": test_reset_mid_traffic();
    "reset_sequencer": test_reset_sequencer();
`ifndef AQF_VARIANT_C
    "latency_hit": test_latency_hit();
    "latency_miss": test_latency_miss();
    "read_rate": test_read_rate();
`endif
    default: begin
      bit found;
      run_gc_test(name, found);
`ifndef AQF_VARIANT_C
      if (!found) run_regs_test(name, found);
`endif
      if (!found) run_err_test(name, found);
`ifndef AQF_VARIANT_C
      if (!found) run_edge_test(name, found);
      if (!found) run_recovery_test(name, found);
      if (!found) run_err2_test(name, found);
      if (!found) run_axi_test(name, found);
      if (!found) run_fail_test(name, found);
`else
      if (!found) run_mapc_test(name, found);
`endif
      if (!found) run_settle_test(name, found);
      if (!found) run_rules_test(name, found);
      if (!found) run_pace_test(name, found);
      if (!found) error($sformatf("unknown test '%s'", name));
    end
  endcase
endtask
