// NAND error test selection, called from run_test

task automatic run_err_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "err_program_fail_stripe": test_err_program_fail_stripe();
    "err_program_fail_overwrite": test_err_program_fail_overwrite();
    "err_summary_fail": test_err_summary_fail();
    "err_erase_fail": test_err_erase_fail();
    "err_host_uncorrectable": test_err_host_uncorrectable();
    "err_gc_lost": test_err_gc_lost();
    "err_summary_unit_lost": test_err_summary_unit_lost();
    "err_mixed": test_err_mixed();
    default: found = 1'b0;
  endcase
endtask
