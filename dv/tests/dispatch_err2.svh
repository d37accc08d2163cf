// Error-handler limit test selection, called from run_test

task automatic run_err2_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "err_fail_collected": test_err_fail_collected();
    "err_six_blocks": test_err_six_blocks();
    "err_pool_full": test_err_pool_full();
    "err_gc_program_fail": test_err_gc_program_fail();
    "err_fail_during_takeover": test_err_fail_during_takeover();
    default: found = 1'b0;
  endcase
endtask
