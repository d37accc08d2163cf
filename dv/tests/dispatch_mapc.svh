// /C map engine test selection, called from run_test

task automatic run_mapc_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "mapc_writeback_races": test_mapc_writeback_races();
    "mapc_reserve_floor": test_mapc_reserve_floor();
    "mapc_dir_window": test_mapc_dir_window();
    "mapc_latency_hit": test_mapc_latency_hit();
    "mapc_pace_steady": test_mapc_pace_steady();
    default: found = 1'b0;
  endcase
endtask
