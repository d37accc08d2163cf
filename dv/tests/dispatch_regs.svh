// Register test selection, called from run_test

task automatic run_regs_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "regs_reset_values": test_regs_reset_values();
    "regs_rw": test_regs_rw();
    "regs_counters": test_regs_counters();
    "regs_irq": test_regs_irq();
    "regs_errlog": test_regs_errlog();
    "regs_indirect": test_regs_indirect();
    "regs_reset": test_regs_reset();
    "regs_header": test_regs_header();
    default: found = 1'b0;
  endcase
endtask
