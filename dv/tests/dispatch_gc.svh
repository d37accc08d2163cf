// GC test selection, called from run_test

task automatic run_gc_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "gc_overwrite_relocating": test_gc_overwrite_relocating();
    "gc_episodes": test_gc_episodes();
    "gc_reserve_floor": test_gc_reserve_floor();
    "gc_slow_reads": test_gc_slow_reads();
    "wear_level": test_wear_level();
    "wear_unbroken": test_wear_unbroken();
    "read_meets_fourth_suspend": test_read_meets_fourth_suspend();
    "read_wait": test_read_wait();
    "pace_write_rate": test_pace_write_rate();
`ifndef AQF_VARIANT_C
    "latency_gc": test_latency_gc();
    "read_enqueue_gc": test_read_enqueue_gc();
`endif
    "wa_steady": test_wa_steady();
    "wa_small": test_wa_small();
    "gc_erase_after_program": test_gc_erase_after_program();
    "seq_next_rebuild": test_seq_next_rebuild();
    default: found = 1'b0;
  endcase
endtask
