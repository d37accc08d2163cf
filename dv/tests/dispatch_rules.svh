// Scrub range, error record, format, logical space and pacing tests, called
// from run_test

task automatic run_rules_test(string name, output bit found);
  found = 1'b1;
  case (name)
`ifndef AQF_VARIANT_C
    "scrub_map_range": test_scrub_map_range();
    "fill_logical_space": test_fill_logical_space();
    "pacing_floor": test_pacing_floor();
    "credit_whole_read": test_credit_whole_read();
    "pace_hold_above_start": test_pace_hold_above_start();
    "pace_idle_catch_up": test_pace_idle_catch_up();
`endif
    "errlog_read_location": test_errlog_read_location();
    "format_then_serve": test_format_then_serve();
    default: found = 1'b0;
  endcase
endtask
