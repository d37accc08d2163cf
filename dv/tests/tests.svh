// Top-level tests, compiled inside tb_top

`include "aqf_test_lib.svh"
`include "aqf_tests_host.svh"
`include "aqf_tests_system.svh"
`include "aqf_tests_perf.svh"
