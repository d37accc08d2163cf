# NAND error handling tests, NAME:SEED:PLUSARGS

ERR_TESTS_SMALL := \
  err_program_fail_stripe:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_program_fail_overwrite:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  err_summary_fail:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_erase_fail:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=2000 \
  err_host_uncorrectable:1:+max_cycles=1000000,+quiet \
  err_gc_lost:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_summary_unit_lost:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_mixed:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  err_mixed:2:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000,+cpl_stall=20,+buf_stall=20

.PHONY: test-top-err

test-top-err: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(ERR_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-err
ALL_TESTS += $(foreach t,$(ERR_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t)))
