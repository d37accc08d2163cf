// Top-level tests, compiled inside tb_top

`include "aqf_test_lib.svh"
`include "aqf_tests_host.svh"
`include "aqf_tests_system.svh"
`ifndef AQF_VARIANT_C
`include "aqf_tests_perf.svh"
`endif
`include "aqf_tests_gc.svh"
`include "aqf_tests_wear.svh"
`include "aqf_tests_enqueue.svh"
`include "dispatch_gc.svh"
`ifndef AQF_VARIANT_C
`include "aqf_tests_regs.svh"
`include "dispatch_regs.svh"
`endif
`include "aqf_tests_err.svh"
`include "dispatch_err.svh"
`ifndef AQF_VARIANT_C
`include "aqf_tests_edge.svh"
`include "dispatch_edge.svh"
`include "aqf_tests_recovery.svh"
`include "dispatch_recovery.svh"
`include "aqf_tests_err2.svh"
`include "dispatch_err2.svh"
`include "aqf_tests_axi.svh"
`include "dispatch_axi.svh"
`include "aqf_tests_fail.svh"
`include "dispatch_fail.svh"
`else
`include "aqf_tests_mapc.svh"
`include "dispatch_mapc.svh"
`endif
`include "aqf_tests_settle.svh"
`include "aqf_tests_fatal.svh"
`include "dispatch_settle.svh"
`include "aqf_tests_rules.svh"
`ifndef AQF_VARIANT_C
`include "aqf_tests_pace.svh"
`endif
`include "dispatch_rules.svh"
`include "aqf_tests_pace_limits.svh"
`include "dispatch_pace.svh"
