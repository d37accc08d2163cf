// Top-level tests, compiled inside tb_top

`include "aqf_test_lib.svh"
`include "aqf_tests_host.svh"
`include "aqf_tests_system.svh"
`include "aqf_tests_perf.svh"
`include "aqf_tests_gc.svh"
`include "dispatch_gc.svh"
`include "aqf_tests_regs.svh"
`include "dispatch_regs.svh"
`include "aqf_tests_err.svh"
`include "dispatch_err.svh"
`include "aqf_tests_recovery.svh"
`include "dispatch_recovery.svh"
