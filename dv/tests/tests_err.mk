# NAND error handling tests, NAME:SEED:PLUSARGS

ERR_TESTS_SMALL := \
  err_program_fail_stripe:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_program_fail_overwrite:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  err_summary_fail:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_erase_fail:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=2000 \
  err_host_uncorrectable:1:+max_cycles=1000000,+quiet \
  err_gc_lost:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_mixed:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  err_mixed:2:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000,+cpl_stall=20,+buf_stall=20

# The error tests are compiled through run_err_test from dispatch_err.svh.
# Until dispatch.svh and tests.svh call and include them, the build below
# uses copies with the hook added.
ERR_HOOK_DIR := $(TB_BUILD)/err_hook

$(ERR_HOOK_DIR)/dispatch.svh: dv/tests/dispatch.svh dv/tests/tests.svh
	mkdir -p $(ERR_HOOK_DIR)
	cp dv/tests/tests.svh $(ERR_HOOK_DIR)/tests.svh
	cp dv/tests/dispatch.svh $(ERR_HOOK_DIR)/dispatch.svh
	grep -q aqf_tests_err.svh dv/tests/tests.svh || \
	  printf '`include "aqf_tests_err.svh"\n`include "dispatch_err.svh"\n' >> $(ERR_HOOK_DIR)/tests.svh
	grep -q run_err_test dv/tests/dispatch.svh || { \
	  sed -i 's/task automatic run_test(/task automatic run_main_test(/' $(ERR_HOOK_DIR)/dispatch.svh && \
	  printf '\ntask automatic run_test(string name);\n  bit found;\n  run_err_test(name, found);\n  if (!found) run_main_test(name);\nendtask\n' \
	    >> $(ERR_HOOK_DIR)/dispatch.svh; }
	grep -q run_err_test $(ERR_HOOK_DIR)/dispatch.svh

$(TB_BUILD)/err_small/Vtb_top: $(TB_DEPS) $(ERR_HOOK_DIR)/dispatch.svh
	$(VSIM) $(SMALL_GEOMETRY) -I$(ERR_HOOK_DIR) $(TB_FLAGS) -Mdir $(TB_BUILD)/err_small \
	  -f $(RTL_D_F) $(MACRO_SIM) $(TB_SOURCES)

.PHONY: test-top-err

test-top-err: $(TB_BUILD)/err_small/Vtb_top
	$(foreach t,$(ERR_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_BUILD)/err_small/Vtb_top)) true

TOP_TARGETS += test-top-err
ALL_TESTS += $(foreach t,$(ERR_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t)))
