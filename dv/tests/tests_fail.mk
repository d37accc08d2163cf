# Program fails against power loss, busy GC slots, the map sweep and the
# retirement of a block with an unreadable summary, NAME:SEED:PLUSARGS

FAIL_TESTS_SMALL := \
  rec_gc_fail_power_loss:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  rec_scrub_slots_busy:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  rec_scrub_map_sweep:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  err_fail_retire_state:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000

.PHONY: test-top-fail

test-top-fail: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(FAIL_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-fail
ALL_TESTS += $(foreach t,$(FAIL_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t)))
