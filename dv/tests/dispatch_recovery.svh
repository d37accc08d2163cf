// Recovery, durability and owned-handle test selection, called from run_test

task automatic run_recovery_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rec_paced_owned": test_rec_paced_owned();
    "rec_second_fail": test_rec_second_fail();
    "rec_fail_after_summary": test_rec_fail_after_summary();
    "rec_fail_queued": test_rec_fail_queued();
    "rec_reissue_durable": test_rec_reissue_durable();
    "rec_no_victim": test_rec_no_victim();
    "rec_rebuild_seq_next": test_rec_rebuild_seq_next();
    "rec_fail_read_sweep": test_rec_fail_read_sweep();
    "rec_fail_filling": test_rec_fail_filling();
    default: found = 1'b0;
  endcase
endtask
