# Program-fail recovery, durability, owned-handle and pacing tests, NAME:SEED:PLUSARGS
# rec_paced_owned runs with 1,024 handles, so host writes can hold every
# write handle while the owned pool stays at its default size.

REC_TESTS_SMALL := \
  rec_paced_owned:1:+max_cycles=6000000,+quiet,+handles=1024,+tprog=600,+tbers=2000 \
  rec_second_fail:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=2000 \
  rec_fail_after_summary:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=2000 \
  rec_fail_queued:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=2000 \
  rec_reissue_durable:1:+max_cycles=1000000,+quiet,+tprog=4000,+tbers=2000 \
  rec_no_victim:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  rec_fail_read_sweep:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  rec_fail_filling:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=2000

# Two power cycles with a rebuild from the spares after each
REC_TESTS_SMALL += rec_rebuild_seq_next:1:+max_cycles=2000000,+quiet

# The error handler's limits, run by make test as runs of this list
-include dv/tests/tests_err2.mk
REC_TESTS_SMALL += $(ERR2_TESTS_SMALL)

.PHONY: test-top-recovery

test-top-recovery: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(REC_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-recovery
ALL_TESTS += $(foreach t,$(REC_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t)))
