# Program-fail tests at the error handler's limits, NAME:SEED:PLUSARGS
# err_fail_collected runs with the fail on the last word line, the die's
# summary queued behind it, and on word line 2, the next word line queued
# and the one after filling, and once more on the last word line with GC
# busy on another victim when the fail completes.

ERR2_TESTS_SMALL := \
  err_fail_collected:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000,+fail_wordline=4 \
  err_fail_collected:2:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000,+fail_wordline=2 \
  err_fail_collected:3:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000,+fail_wordline=4,+busy_victim=1 \
  err_six_blocks:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  err_six_blocks:2:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000,+fail_wordline=2 \
  err_pool_full:1:+max_cycles=2000000,+quiet,+tprog=600,+tbers=2000 \
  err_gc_program_fail:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  err_fail_during_takeover:1:+max_cycles=1000000,+quiet,+tprog=600,+tbers=2000

.PHONY: test-top-err2

test-top-err2: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(ERR2_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true
