// GC pacing tests, called from run_test

task automatic run_pace_test(string name, output bit found);
  found = 1'b1;
  case (name)
`ifndef AQF_VARIANT_C
    "pace_quiesce_held": test_pace_quiesce_held();
    "pace_reserve_band": test_pace_reserve_band();
    "pace_credit_bounds": test_pace_credit_bounds();
    "pace_wear_pair": test_pace_wear_pair();
`endif
    default: found = 1'b0;
  endcase
endtask
