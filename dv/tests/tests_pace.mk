# GC pacing against a quiesce, a workload that loses space, the balance
# bounds and a wear-leveling victim, NAME:SEED:PLUSARGS. The quiesce test
# runs at the testbench's tPROG of 1,500 cycles, so that writes wait under
# pacing, and two seeds.

PACE_TESTS_SMALL := \
  pace_quiesce_held:1:+max_cycles=4000000,+quiet,+tprog=1500 \
  pace_quiesce_held:2:+max_cycles=4000000,+quiet,+tprog=1500 \
  pace_reserve_band:1:+max_cycles=8000000,+quiet \
  pace_credit_bounds:1:+max_cycles=6000000,+quiet,+tprog=600,+tbers=2000 \
  pace_wear_pair:1:+max_cycles=12000000,+quiet \
  pace_wear_pair:2:+max_cycles=12000000,+quiet

.PHONY: test-top-pace

test-top-pace: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(PACE_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-pace
ALL_TESTS += $(foreach t,$(PACE_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t)))
