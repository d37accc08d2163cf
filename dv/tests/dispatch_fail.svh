// Program-fail tests against power loss, busy slots, the map sweep and the
// retirement state, called from run_test

task automatic run_fail_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rec_gc_fail_power_loss": test_rec_gc_fail_power_loss();
    "rec_scrub_slots_busy": test_rec_scrub_slots_busy();
    "rec_scrub_map_sweep": test_rec_scrub_map_sweep();
    "err_fail_retire_state": test_err_fail_retire_state();
    default: found = 1'b0;
  endcase
endtask
